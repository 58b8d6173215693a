dv/unit/common/ksc_unit_tb_pkg.sv
dv/unit/common/ksc_unit_clock.sv
