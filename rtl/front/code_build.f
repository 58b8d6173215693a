rtl/front/ksc_code_build_beat.sv
rtl/front/ksc_code_build_frozen.sv
rtl/front/ksc_code_build_pc.sv
rtl/front/ksc_code_build_info.sv
rtl/front/ksc_code_build.sv
