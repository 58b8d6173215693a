// ----------------------------------------------------------------------------
// ksc_unit_bus_pkg.sv : APB and stream drivers of unit testbenches
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

package ksc_unit_bus_pkg;
  import ksc_pkg::*;

  // APB master at rest
  function automatic void apb_idle(virtual ksc_apb_if apb);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '1;
    apb.pprot   = '0;
  endfunction

  // Stream source at rest
  function automatic void axis_idle(virtual ksc_axis_if axis);
    axis.tvalid = 1'b0;
    axis.tdata  = '0;
    axis.tkeep  = '0;
    axis.tlast  = 1'b0;
    axis.tuser  = '0;
  endfunction

  // One beat with every lane valid, held until the caller sees it taken
  function automatic void axis_beat(virtual ksc_axis_if axis, input bit first, input bit last,
                                    input int carrier, input int slot,
                                    input logic [AXIS_DATA_W-1:0] data);
    axis.tvalid                              = 1'b1;
    axis.tdata                               = data;
    axis.tkeep                               = '1;
    axis.tlast                               = last;
    axis.tuser                               = '0;
    axis.tuser[TUSER_FIRST_BIT]              = first;
    axis.tuser[TUSER_CARRIER_LSB+:CARRIER_W] = CARRIER_W'(carrier);
    axis.tuser[TUSER_SLOT_LSB+:SLOT_W]       = SLOT_W'(slot);
  endfunction

endpackage
