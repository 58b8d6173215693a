-f dv/unit/front/front_rtl.f
-f dv/unit/common/common.f
rtl/if/ksc_apb_if.sv
rtl/if/ksc_ring_if.sv
rtl/if/ksc_res_if.sv
rtl/if/ksc_rec_if.sv
rtl/if/ksc_pay_if.sv
rtl/if/ksc_axi_wr_if.sv
dv/unit/common/ksc_unit_bus_pkg.sv
-f rtl/regs/regs.f
-f rtl/result/result.f
rtl/chk/ksc_regs_chk.sv
rtl/chk/ksc_result_writer_chk.sv
rtl/chk/ksc_regs_bind.sv
dv/unit/writer/tb_event_timing.sv
