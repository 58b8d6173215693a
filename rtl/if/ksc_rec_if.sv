// ----------------------------------------------------------------------------
// ksc_rec_if.sv : record hand-off to the result writer
// ----------------------------------------------------------------------------

interface ksc_rec_if;
  import ksc_pkg::*;

  // The hand-off is the retire point of one candidate-table entry.
  logic valid;
  logic ready;
  rec_t rec;

  modport sched(output valid, rec, input ready);
  modport writer(input valid, rec, output ready);
endinterface
