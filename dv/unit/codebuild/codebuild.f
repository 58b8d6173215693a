rtl/pkg/ksc_pkg.sv
rtl/pkg/ksc_tables_pkg.sv
rtl/if/ksc_job_if.sv
rtl/if/ksc_code_if.sv
-f dv/unit/common/common.f
-f rtl/front/code_build.f
rtl/chk/ksc_code_build_chk.sv
rtl/chk/ksc_code_build_pc_chk.sv
rtl/chk/ksc_code_build_done_chk.sv
dv/unit/codebuild/ksc_code_build_bind.sv
dv/unit/codebuild/tb_ksc_code_build.sv
