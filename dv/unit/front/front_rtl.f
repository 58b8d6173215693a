rtl/pkg/ksc_pkg.sv
rtl/pkg/ksc_tables_pkg.sv
rtl/if/ksc_axis_if.sv
rtl/if/ksc_ctx_if.sv
rtl/if/ksc_fill_if.sv
rtl/if/ksc_sbrd_if.sv
rtl/if/ksc_evt_if.sv
rtl/if/ksc_job_if.sv
rtl/if/ksc_chan_if.sv
-f rtl/front/front.f
rtl/chk/ksc_softbuf_chk.sv
rtl/chk/ksc_rate_recovery_chk.sv
rtl/chk/ksc_front_bind.sv
