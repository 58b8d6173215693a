# ----------------------------------------------------------------------------
# M16.eqy : info-stream done set by reset, no output change
# ----------------------------------------------------------------------------
# M16 is a deliberate test bug. The info stream's done comes out of reset high, but the
# sequencer reads it only in the streaming state, which starts with start_q high, and start
# clears done. A UCI job never starts the info stream, and the sequencer then ignores its done.
# The gate is the row's tree in mutant/. The wrapper resets the design in the first cycle and
# offers no UCI job. The done flags, the sequencer state, start and the UCI flag (with the
# parameter word that carries it) stay unmatched, so the partitions that read them hold that
# state. k-induction leaves those partitions unknown, since the state where done differs in the
# streaming state is unreachable but not excluded by any bounded run, so property-directed
# reachability proves them.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/if/ksc_job_if.sv rtl/if/ksc_code_if.sv rtl/front/ksc_code_build_beat.sv rtl/front/ksc_code_build_frozen.sv rtl/front/ksc_code_build_pc.sv rtl/front/ksc_code_build_info.sv rtl/front/ksc_code_build.sv dv/mutants/equiv/ksc_code_build_equiv.sv --top ksc_code_build_equiv
prep -flatten -top ksc_code_build_equiv

[gate]
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/if/ksc_job_if.sv rtl/if/ksc_code_if.sv rtl/front/ksc_code_build_beat.sv rtl/front/ksc_code_build_frozen.sv rtl/front/ksc_code_build_pc.sv mutant/rtl/front/ksc_code_build_info.sv rtl/front/ksc_code_build.sv dv/mutants/equiv/ksc_code_build_equiv.sv --top ksc_code_build_equiv
prep -flatten -top ksc_code_build_equiv

# reset, done, sequencer state and UCI flag kept inside the partitions
[match *]
gold-nomatch boot_*
gate-nomatch boot_*
gold-nomatch u_code_build.*rst_n
gate-nomatch u_code_build.*rst_n
gold-nomatch u_code_build.*done
gate-nomatch u_code_build.*done
gold-nomatch u_code_build.*start*
gate-nomatch u_code_build.*start*
gold-nomatch u_code_build.state_*
gate-nomatch u_code_build.state_*
gold-nomatch u_code_build.uci_q
gate-nomatch u_code_build.uci_q
gold-nomatch u_code_build.param
gate-nomatch u_code_build.param

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
depth 8
timeout 300
engine abc pdr
