// ----------------------------------------------------------------------------
// ksc_tb_mem.svh : AXI4 slave memory with latency and error injection
// ----------------------------------------------------------------------------

// Receives what the memory saw, for the scoreboard
virtual class ksc_tb_mem_listener;
  pure virtual function void on_ar(longint unsigned cycle, int id, bit [39:0] addr, int len);
  pure virtual function void on_read_beat(longint unsigned cycle, int id, bit [39:0] addr,
                                          bit [127:0] data, bit [1:0] resp);
  pure virtual function void on_write(longint unsigned aw_rise, longint unsigned aw_cycle,
                                      longint unsigned b_cycle, bit [39:0] addr, int len,
                                      const ref bit [127:0] beats[$], input bit [1:0] resp);
endclass

class ksc_tb_mem;

  // ==========================================================================
  // Storage and knobs
  // ==========================================================================

  virtual ksc_tb_axi_if vif;
  virtual ksc_tb_sys_if sys;
  ksc_tb_mem_listener   listener;

  bit [7:0] bytes[bit [39:0]];

  int ar_ready_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct  = 70;
  int r_gap_pct    = 10;
  int rd_lat_min   = 2;
  int rd_lat_max   = 30;
  int wr_lat_min   = 1;
  int wr_lat_max   = 20;
  longint unsigned b_not_before;
  longint unsigned r_not_before;
  bit interleave   = 0;

  typedef struct {
    int              id;
    bit [39:0]       addr;
    int              len;
    int              beat;
    longint unsigned ready_at;
  } rd_burst_t;

  typedef struct {
    bit [39:0]       lo;
    bit [39:0]       hi;
    bit [1:0]        resp;
    int              skip;
    int              count;
  } err_rule_t;

  typedef struct {
    bit [39:0]       addr;
    int              len;
    longint unsigned cycle;
    longint unsigned rise;
  } aw_t;

  typedef struct {
    bit [39:0]       addr;
    int              len;
    bit [127:0]      beats[$];
    bit [1:0]        resp;
    longint unsigned aw_cycle;
    longint unsigned aw_rise;
    longint unsigned ready_at;
  } b_t;

  // A record is 2 beats and a UCI payload up to 14
  localparam int WRITE_BEATS_MAX = 14;

  rd_burst_t  rd_q[16][$];
  err_rule_t  rd_err[$];
  err_rule_t  wr_err[$];
  aw_t        aw_q[$];
  bit [127:0] w_beats[$];
  bit [127:0] w_bursts[$][$];
  longint unsigned aw_rise = NEVER;
  b_t         b_q[$];
  int         rd_outstanding;
  int         wr_outstanding;
  int         lock_id = -1;

  // statistics
  int rd_bursts;
  int rd_beats;
  int rd_errors;
  int wr_bursts;
  int wr_errors;
  int max_rd_outstanding;
  int max_wr_outstanding;
  int ooo_bursts;
  int interleaved_beats;
  longint unsigned first_ar_cycle;
  longint unsigned last_b_cycle;

  function new(virtual ksc_tb_axi_if vif, virtual ksc_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  // ==========================================================================
  // Byte access for the host
  // ==========================================================================

  function void write_beat(bit [39:0] addr, bit [127:0] data);
    for (int i = 0; i < 16; i++) bytes[addr+i] = data[8*i+:8];
  endfunction

  function bit [127:0] read_beat(bit [39:0] addr);
    bit [127:0] data = '0;
    for (int i = 0; i < 16; i++) if (bytes.exists(addr + i)) data[8*i+:8] = bytes[addr+i];
    return data;
  endfunction

  function bit [255:0] read_record(bit [39:0] addr);
    return {read_beat(addr + 16), read_beat(addr)};
  endfunction

  // ==========================================================================
  // Error injection
  // ==========================================================================

  function void inject_read_error(bit [39:0] lo, bit [39:0] hi, bit [1:0] resp, int count = 1, int skip = 0);
    err_rule_t rule;
    rule.skip  = skip;
    rule.lo    = lo;
    rule.hi    = hi;
    rule.resp  = resp;
    rule.count = count;
    rd_err.push_back(rule);
  endfunction

  function void inject_write_error(bit [39:0] lo, bit [39:0] hi, bit [1:0] resp, int count = 1, int skip = 0);
    err_rule_t rule;
    rule.skip  = skip;
    rule.lo    = lo;
    rule.hi    = hi;
    rule.resp  = resp;
    rule.count = count;
    wr_err.push_back(rule);
  endfunction

  static function bit [1:0] match_error(ref err_rule_t rules[$], input bit [39:0] addr);
    foreach (rules[i]) begin
      if (rules[i].count > 0 && addr >= rules[i].lo && addr <= rules[i].hi) begin
        if (rules[i].skip > 0) begin
          rules[i].skip--;
          continue;
        end
        rules[i].count--;
        return rules[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function int pending_errors();
    int total = 0;
    foreach (rd_err[i]) total += rd_err[i].count;
    foreach (wr_err[i]) total += wr_err[i].count;
    return total;
  endfunction

  // ==========================================================================
  // Reset of the interconnect, shared with the block
  // ==========================================================================

  function void clear();
    foreach (rd_q[i]) rd_q[i].delete();
    aw_q.delete();
    w_beats.delete();
    w_bursts.delete();
    b_q.delete();
    aw_rise        = NEVER;
    rd_outstanding = 0;
    wr_outstanding = 0;
    lock_id        = -1;
  endfunction

  function bit idle();
    foreach (rd_q[i]) if (rd_q[i].size() != 0) return 0;
    return aw_q.size() == 0 && w_beats.size() == 0 && w_bursts.size() == 0 && b_q.size() == 0;
  endfunction

  task run();
    vif.arready = 0;
    vif.rvalid  = 0;
    vif.awready = 0;
    vif.wready  = 0;
    vif.bvalid  = 0;
    vif.rid     = 0;
    vif.rdata   = 0;
    vif.rresp   = 0;
    vif.rlast   = 0;
    vif.bid     = 0;
    vif.bresp   = 0;
    fork
      run_ar();
      run_r();
      run_aw();
      run_w();
      run_b();
    join_none
  endtask

  // ==========================================================================
  // Read address
  // ==========================================================================

  task run_ar();
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        clear();
        vif.arready <= chance(ar_ready_pct);
        continue;
      end
      if (vif.arvalid && vif.arready) accept_ar();
      vif.arready <= chance(ar_ready_pct);
    end
  endtask

  function void accept_ar();
    rd_burst_t burst;
    int        id   = int'(vif.arid);
    bit [39:0] addr = vif.araddr;
    int        len  = int'(vif.arlen);
    ksc_tb_log::check(vif.arsize == 3'd4, $sformatf("AR size %0d, expected 4 (16 bytes)", vif.arsize));
    ksc_tb_log::check(vif.arburst == 2'b01, $sformatf("AR burst %0d, expected INCR", vif.arburst));
    ksc_tb_log::check(len <= 7, $sformatf("AR len %0d above 7", len));
    ksc_tb_log::check(addr[3:0] == 0, $sformatf("AR address %h not 16-byte aligned", addr));
    ksc_tb_log::check(int'(addr[11:0]) + 16 * (len + 1) <= 4096,
                      $sformatf("AR burst at %h of %0d beats crosses 4 KB", addr, len + 1));
    ksc_tb_log::check(id < 8, $sformatf("ARID %0d is not a ring index", id));
    ksc_tb_log::check(rd_outstanding < 4,
                      $sformatf("AR with %0d bursts already outstanding", rd_outstanding));
    if (rd_bursts == 0) first_ar_cycle = sys.cycle;
    rd_bursts++;
    rd_outstanding++;
    if (rd_outstanding > max_rd_outstanding) max_rd_outstanding = rd_outstanding;
    burst.id       = id;
    burst.addr     = addr;
    burst.len      = len;
    burst.beat     = 0;
    burst.ready_at = sys.cycle + longint'(rand_range(rd_lat_min, rd_lat_max));
    rd_q[id].push_back(burst);
    if (listener != null) listener.on_ar(sys.cycle, id, addr, len);
  endfunction

  // ==========================================================================
  // Read data, in order within an ID
  // ==========================================================================

  function int pick_read();
    int ready[$];
    int oldest = -1;
    if (sys.cycle < r_not_before) return -1;
    if (!interleave && lock_id >= 0) return lock_id;
    for (int id = 0; id < 16; id++) begin
      if (rd_q[id].size() != 0 && rd_q[id][0].ready_at <= sys.cycle) ready.push_back(id);
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size() - 1, 0)];
  endfunction

  task run_r();
    bit active = 0;
    int id     = 0;
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        active = 0;
        vif.rvalid <= 0;
        continue;
      end
      if (active && vif.rvalid && vif.rready) begin
        finish_beat(id);
        active = 0;
      end
      if (!active) begin
        id = pick_read();
        if (id >= 0 && !chance(r_gap_pct)) begin
          bit [39:0] addr = rd_q[id][0].addr + 40'(16 * rd_q[id][0].beat);
          foreach (rd_q[other]) begin
            if (other != id && rd_q[other].size() != 0 && rd_q[other][0].beat > 0) begin
              interleaved_beats++;
              break;
            end
          end
          vif.rvalid <= 1;
          vif.rid    <= 4'(id);
          vif.rdata  <= read_beat(addr);
          vif.rresp  <= match_error(rd_err, addr);
          vif.rlast  <= (rd_q[id][0].beat == rd_q[id][0].len);
          active = 1;
          lock_id = id;
        end else begin
          vif.rvalid <= 0;
        end
      end
    end
  endtask

  function void finish_beat(int id);
    bit [39:0] addr = rd_q[id][0].addr + 40'(16 * rd_q[id][0].beat);
    rd_beats++;
    if (vif.rresp != 0) rd_errors++;
    if (listener != null) listener.on_read_beat(sys.cycle, id, addr, vif.rdata, vif.rresp);
    if (rd_q[id][0].beat == rd_q[id][0].len) begin
      void'(rd_q[id].pop_front());
      rd_outstanding--;
      lock_id = -1;
    end else begin
      rd_q[id][0].beat++;
    end
  endfunction

  // ==========================================================================
  // Write address and data
  // ==========================================================================

  task run_aw();
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        vif.awready <= chance(aw_ready_pct);
        continue;
      end
      if (vif.awvalid && aw_rise == NEVER) aw_rise = sys.cycle;
      if (vif.awvalid && vif.awready) begin
        aw_t aw;
        aw.addr  = vif.awaddr;
        aw.len   = int'(vif.awlen);
        aw.cycle = sys.cycle;
        aw.rise  = aw_rise;
        aw_rise  = NEVER;
        ksc_tb_log::check(vif.awlen >= 8'd1 && vif.awlen < 8'(WRITE_BEATS_MAX),
                          $sformatf("AW len %0d, expected 1 to %0d", vif.awlen, WRITE_BEATS_MAX - 1));
        ksc_tb_log::check(vif.awsize == 3'd4, $sformatf("AW size %0d, expected 4", vif.awsize));
        ksc_tb_log::check(vif.awburst == 2'b01, $sformatf("AW burst %0d, expected INCR", vif.awburst));
        ksc_tb_log::check(vif.awid == 4'd0, $sformatf("AWID %0d, expected 0", vif.awid));
        ksc_tb_log::check(vif.awaddr[3:0] == 0, $sformatf("AW address %h not 16-byte aligned", vif.awaddr));
        ksc_tb_log::check(int'(vif.awaddr[11:0]) + 16 * (aw.len + 1) <= 4096,
                          $sformatf("AW burst at %h of %0d beats crosses 4 KB", vif.awaddr, aw.len + 1));
        ksc_tb_log::check(wr_outstanding < 4,
                          $sformatf("AW with %0d record writes already outstanding", wr_outstanding));
        wr_outstanding++;
        if (wr_outstanding > max_wr_outstanding) max_wr_outstanding = wr_outstanding;
        aw_q.push_back(aw);
        pair_writes();
      end
      vif.awready <= chance(aw_ready_pct);
    end
  endtask

  task run_w();
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        vif.wready <= chance(w_ready_pct);
        continue;
      end
      if (vif.wvalid && vif.wready) begin
        ksc_tb_log::check(vif.wstrb == 16'hFFFF, $sformatf("W strobes %h, expected all ones", vif.wstrb));
        w_beats.push_back(vif.wdata);
        if (vif.wlast) begin
          w_bursts.push_back(w_beats);
          w_beats.delete();
          pair_writes();
        end else begin
          ksc_tb_log::check(w_beats.size() < WRITE_BEATS_MAX,
                            $sformatf("W burst runs past %0d beats without WLAST", WRITE_BEATS_MAX));
        end
      end
      vif.wready <= chance(w_ready_pct);
    end
  endtask

  function void pair_writes();
    while (aw_q.size() != 0 && w_bursts.size() != 0) begin
      aw_t aw = aw_q.pop_front();
      b_t  b;
      b.addr     = aw.addr;
      b.len      = aw.len;
      b.beats    = w_bursts.pop_front();
      ksc_tb_log::check(b.beats.size() == aw.len + 1,
                        $sformatf("W burst of %0d beats for AW len %0d at %h", b.beats.size(), aw.len, aw.addr));
      b.resp     = match_error(wr_err, aw.addr);
      b.aw_cycle = aw.cycle;
      b.aw_rise  = aw.rise;
      b.ready_at = sys.cycle + longint'(rand_range(wr_lat_min, wr_lat_max));
      b_q.push_back(b);
    end
  endfunction

  // ==========================================================================
  // Write response, in order
  // ==========================================================================

  task run_b();
    bit active = 0;
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        active = 0;
        vif.bvalid <= 0;
        continue;
      end
      if (active && vif.bvalid && vif.bready) begin
        b_t b = b_q.pop_front();
        wr_bursts++;
        wr_outstanding--;
        last_b_cycle = sys.cycle;
        if (b.resp != 0) wr_errors++;
        if (listener != null) listener.on_write(b.aw_rise, b.aw_cycle, sys.cycle, b.addr, b.len, b.beats, b.resp);
        active = 0;
      end
      if (!active && b_q.size() != 0 && b_q[0].ready_at <= sys.cycle && sys.cycle >= b_not_before) begin
        if (b_q[0].resp == 0) foreach (b_q[0].beats[i]) write_beat(b_q[0].addr + 40'(16 * i), b_q[0].beats[i]);
        vif.bvalid <= 1;
        vif.bid    <= 0;
        vif.bresp  <= b_q[0].resp;
        active = 1;
      end else if (!active) begin
        vif.bvalid <= 0;
      end
    end
  endtask

endclass
