# ----------------------------------------------------------------------------
# M16.ys : info-stream done set by reset, no output change
# ----------------------------------------------------------------------------
# M16 is a deliberate test bug. The info stream's done comes out of reset high, but the sequencer
# reads it only in the streaming state of a DCI or PBCH job, and only after the stream's start,
# which clears done. A UCI job never starts the info stream, and the sequencer then reads the
# parity-check placement's done instead. The proof has two steps on the whole unit, with every job
# input free (UCI segments, carrier, CCE and cancels included). The checker bound into code
# construction counts each stream's start since reset, and induction proves on both trees that the
# sequencer is idle, in setup, in its start cycle or in a UCI job until the stream has started. The
# trees are then proved equal with those invariants taken as assumptions. The done flag and the
# sequencer's stream_done, which differs while the sequencer ignores it, stay unmatched
# (M16.unmatched), and the checker's copy of done, low until the stream has started, is matched in
# its place.

# invariants, unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/if/ksc_job_if.sv rtl/if/ksc_code_if.sv rtl/front/ksc_code_build_beat.sv rtl/front/ksc_code_build_frozen.sv rtl/front/ksc_code_build_pc.sv rtl/front/ksc_code_build_info.sv rtl/front/ksc_code_build.sv dv/mutants/equiv/ksc_code_build_start_chk.sv --allow-toplevel-iface-ports --top ksc_code_build
prep -flatten -top ksc_code_build
async2sync
cutpoint w:stream_done
opt_clean
sat -tempinduct -prove-asserts -set-at 1 rst_n 0 -seq 1 -maxsteps 4 -verify
design -reset

# invariants, the row's tree
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/if/ksc_job_if.sv rtl/if/ksc_code_if.sv rtl/front/ksc_code_build_beat.sv rtl/front/ksc_code_build_frozen.sv rtl/front/ksc_code_build_pc.sv mutant/rtl/front/ksc_code_build_info.sv rtl/front/ksc_code_build.sv dv/mutants/equiv/ksc_code_build_start_chk.sv --allow-toplevel-iface-ports --top ksc_code_build
prep -flatten -top ksc_code_build
async2sync
cutpoint w:stream_done
opt_clean
sat -tempinduct -prove-asserts -set-at 1 rst_n 0 -seq 1 -maxsteps 4 -verify
design -reset

# gold, the unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/if/ksc_job_if.sv rtl/if/ksc_code_if.sv rtl/front/ksc_code_build_beat.sv rtl/front/ksc_code_build_frozen.sv rtl/front/ksc_code_build_pc.sv rtl/front/ksc_code_build_info.sv rtl/front/ksc_code_build.sv dv/mutants/equiv/ksc_code_build_equiv.sv dv/mutants/equiv/ksc_code_build_start_chk.sv -D START_CHK_ASSUME --top ksc_code_build_equiv
prep -flatten -top ksc_code_build_equiv
setundef -undriven -undef
rename ksc_code_build_equiv gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/if/ksc_job_if.sv rtl/if/ksc_code_if.sv rtl/front/ksc_code_build_beat.sv rtl/front/ksc_code_build_frozen.sv rtl/front/ksc_code_build_pc.sv mutant/rtl/front/ksc_code_build_info.sv rtl/front/ksc_code_build.sv dv/mutants/equiv/ksc_code_build_equiv.sv dv/mutants/equiv/ksc_code_build_start_chk.sv -D START_CHK_ASSUME --top ksc_code_build_equiv
prep -flatten -top ksc_code_build_equiv
setundef -undriven -undef
rename ksc_code_build_equiv gate
read_rtlil -overwrite gold.il

# proof, by induction over all matches at once, because a match that equiv_simple proves is
# merged and no longer constrains the unmatched done flags
equiv_make -blacklist dv/mutants/equiv/M16.unmatched gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
opt_clean
equiv_induct -seq 2 -set-assumes
equiv_status -assert
