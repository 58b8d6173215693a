rtl/pkg/ksc_pkg.sv
dv/gls/ksc_gls_shell.sv
-f dv/unit/common/common.f
dv/gls/ksc_gls_reset_tb.sv
