-f dv/unit/common/common.f
rtl/pkg/ksc_pkg.sv
rtl/if/ksc_apb_if.sv
rtl/if/ksc_ctx_if.sv
rtl/if/ksc_ring_if.sv
rtl/if/ksc_res_if.sv
rtl/if/ksc_evt_if.sv
rtl/if/ksc_rec_if.sv
rtl/if/ksc_pay_if.sv
rtl/if/ksc_axi_wr_if.sv
rtl/if/ksc_axis_if.sv
dv/unit/common/ksc_unit_bus_pkg.sv
-f rtl/regs/regs.f
-f rtl/result/result.f
rtl/chk/ksc_regs_chk.sv
rtl/chk/ksc_result_writer_chk.sv
rtl/chk/ksc_regs_bind.sv
dv/unit/regs/tb_regs.sv
