rtl/result/ksc_result_payload.sv
rtl/result/ksc_result_writer.sv
