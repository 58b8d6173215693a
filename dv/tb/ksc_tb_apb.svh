// ----------------------------------------------------------------------------
// ksc_tb_apb.svh : APB4 master with protocol checks
// ----------------------------------------------------------------------------

class ksc_tb_apb_listener;
  virtual function void on_access(longint unsigned cycle, bit write, bit [11:0] addr, bit [31:0] wdata,
                                  bit [31:0] rdata);
  endfunction
endclass

class ksc_tb_apb;
  ksc_tb_apb_listener   listener;
  virtual ksc_tb_apb_if vif;
  virtual ksc_tb_sys_if sys;
  bit                   busy;
  longint unsigned      last_access_cycle;
  int                   accesses;

  function new(virtual ksc_tb_apb_if vif, virtual ksc_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function void idle();
    vif.psel    = 0;
    vif.penable = 0;
    vif.pwrite  = 0;
    vif.paddr   = 0;
    vif.pwdata  = 0;
    vif.pstrb   = 0;
    vif.pprot   = 0;
  endfunction

  // One transfer. With now set, the setup phase starts in the current cycle, for an
  // access in the first cycle after reset; the caller must then be at a clock edge.
  task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata, output bit [31:0] rdata,
              output bit slverr, input bit now = 0);
    int waits = 0;
    while (busy) @(posedge vif.clk);
    busy = 1;
    if (!now) @(posedge vif.clk);
    vif.psel    <= 1;
    vif.penable <= 0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'($urandom);
    vif.pstrb   <= write ? 4'hF : 4'h0;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.clk);
    vif.penable <= 1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready) break;
      waits++;
      if (waits == 1) ksc_tb_log::error($sformatf("APB %s at %h took a wait state", write ? "write" : "read", addr));
      if (waits > 64) begin
        ksc_tb_log::error("APB access not completed in 64 cycles");
        break;
      end
    end
    rdata             = vif.prdata;
    slverr            = vif.pslverr;
    last_access_cycle = sys.cycle;
    accesses++;
    if (listener != null) listener.on_access(sys.cycle, write, addr, wdata, rdata);
    vif.psel    <= 0;
    vif.penable <= 0;
    busy = 0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit expect_err = 0);
    bit [31:0] rdata;
    bit        slverr;
    access(1, addr, data, rdata, slverr);
    if (slverr != expect_err) ksc_tb_log::error($sformatf("APB write %h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit slverr;
    access(0, addr, 0, data, slverr);
    if (slverr != expect_err) ksc_tb_log::error($sformatf("APB read %h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
    if (slverr && data != 0) ksc_tb_log::error($sformatf("APB read %h with PSLVERR returned %h, expected 0", addr, data));
  endtask
endclass
