rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/ksc_ram_sp.sv
rtl/front/ksc_softbuf.sv
rtl/front/ksc_rate_recovery_pkg.sv
rtl/front/ksc_rate_recovery_stage.sv
rtl/front/ksc_rate_recovery_intake.sv
rtl/front/ksc_rate_recovery_bil.sv
rtl/front/ksc_rate_recovery_drain.sv
rtl/front/ksc_rate_recovery.sv
