// ----------------------------------------------------------------------------
// ksc_rec_if.sv : record hand-off to the result writer
// ----------------------------------------------------------------------------

// The hand-off (valid and ready) is the retire point of one candidate-table entry.
interface ksc_rec_if;
  import ksc_pkg::*;

  logic valid;
  logic ready;
  rec_t rec;

  modport sched(output valid, rec, input ready);
  modport writer(input valid, rec, output ready);
endinterface
