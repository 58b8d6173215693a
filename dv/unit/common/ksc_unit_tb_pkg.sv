// ----------------------------------------------------------------------------
// ksc_unit_tb_pkg.sv : check counting and verdict of unit testbenches
// ----------------------------------------------------------------------------

`timescale 1ns / 1ps

package ksc_unit_tb_pkg;

  class ksc_unit_report;
    string name;
    int    errors;
    int    checks;
    int    max_prints;

    function new(string name, int max_prints = 30);
      this.name       = name;
      this.max_prints = max_prints;
    endfunction

    function void check(bit ok, string message, longint cycle);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= max_prints) $display("ERROR at cycle %0d: %s", cycle, message);
      end
    endfunction

    function void check_eq(logic [63:0] seen, logic [63:0] expected, string what, longint cycle);
      check(seen === expected, $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen),
            cycle);
    endfunction

    // A run without a single check proves nothing, so it fails as well
    function void finish();
      if (checks == 0) $fatal(1, "%s: no check was made", name);
      if (errors != 0) begin
        $display("TEST FAILED: %s, %0d errors in %0d checks", name, errors, checks);
        $fatal(1, "%s: %0d errors", name, errors);
      end
      $display("%s: %0d checks", name, checks);
      $display("TEST PASSED");
      $finish;
    endfunction
  endclass

endpackage
