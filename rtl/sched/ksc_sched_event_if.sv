// ----------------------------------------------------------------------------
// ksc_sched_event_if.sv : error and counter pulses inside the scheduler
// ----------------------------------------------------------------------------

interface ksc_sched_event_if;

  logic desc;
  logic desc_bus;
  logic desc_invalid;
  logic decode;
  logic early;
  logic gate;
  logic dci;
  logic errcode;

  modport check(output desc, desc_bus, desc_invalid);
  modport dispatch(output decode);
  modport retire(output early, gate, dci, errcode);
  modport user(input desc, desc_bus, desc_invalid, decode, early, gate, dci, errcode);
endinterface
