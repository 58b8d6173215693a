// ----------------------------------------------------------------------------
// ksc_pay_if.sv : UCI payload stream from a core to the writer
// ----------------------------------------------------------------------------

// One stream per UCI decode that ends with its CRC passed or failed, never for a cancelled one.
// Beat b carries the survivor's decided bits c_(128b) .. c_(128b + 127) of the segment in bits
// 0 .. 127, payload bits only (the CRC bits are not sent), zero past the last payload bit.
// There are ceil(P / 128) beats for P payload bits, and last marks the final one. data and last
// hold while valid is high and ready low.
interface ksc_pay_if;
  import ksc_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [AXI_DATA_W-1:0] data;
  logic                  last;

  modport core(output valid, data, last, input ready);
  modport writer(input valid, data, last, output ready);
  modport monitor(input valid, data, last, ready);
endinterface
