rtl/result/ksc_result_writer.sv
