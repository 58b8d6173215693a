// ----------------------------------------------------------------------------
// tb_sched_axi.svh : AXI4 read memory model and fetch monitors
// ----------------------------------------------------------------------------

// ==========================================================================
// Read slave
// ==========================================================================

typedef struct {
  int     id;
  longint addr;
  int     len;
  longint ready_at;
} burst_t;

burst_t bursts     [           $];
int     cur;
int     beat_n;
int     fetched    [NUM_CARRIERS];
int     returned   [NUM_CARRIERS];
int     err_beats;
int     split_page;
int     split_end;
int     lag_seen;
int     arrival_key[           $];

// Bursts of one ID return in order. A burst is sent whole once its latency has passed.
always @(posedge clk) begin
  if (!rst_n) begin
    axi.arready <= 1'b0;
    axi.rvalid  <= 1'b0;
    bursts.delete();
    cur    = -1;
    beat_n = 0;
  end else begin
    if (axi.arvalid && axi.arready) begin
      burst_t b;
      b.id       = axi.arid;
      b.addr     = axi.araddr;
      b.len      = axi.arlen + 1;
      b.ready_at = now + $urandom_range(lat_min, lat_max);
      bursts.push_back(b);
      check_ar(b);
    end
    axi.arready <= ($urandom_range(99) < p_arready);

    if (axi.rvalid && axi.rready) begin
      int c;
      c = bursts[cur].id;
      returned[c] <= returned[c] + 1;
      arrival_key.push_back(sb_key(c, int'(ring.cons[c])));
      beat_n++;
      if (beat_n == bursts[cur].len) begin
        bursts.delete(cur);
        cur    = -1;
        beat_n = 0;
      end
    end

    if (!(axi.rvalid && !axi.rready)) begin
      if (cur < 0) begin
        for (int i = 0; i < bursts.size(); i++) begin
          bit older_same;
          older_same = 1'b0;
          for (int j = 0; j < i; j++) if (bursts[j].id == bursts[i].id) older_same = 1'b1;
          if ((cur < 0) && !older_same && (bursts[i].ready_at <= now)) cur = i;
        end
      end
      if ((cur >= 0) && ($urandom_range(99) >= p_rgap)) begin
        longint a;
        a = (bursts[cur].addr >> 4) + beat_n;
        axi.rvalid <= 1'b1;
        axi.rid    <= AXI_ID_W'(bursts[cur].id);
        axi.rdata  <= mem.exists(a) ? mem[a] : '0;
        axi.rresp  <= errmap.exists(a) ? errmap[a] : AXI_RESP_OKAY;
        axi.rlast  <= beat_n == bursts[cur].len - 1;
        if (errmap.exists(a) && errmap[a][1]) err_beats++;
      end else begin
        axi.rvalid <= 1'b0;
      end
    end
  end
end

// ==========================================================================
// Fetch monitor
// ==========================================================================

// The model's own fetch pointer checks every burst against the ring rules
task automatic check_ar(input burst_t b);
  int     c;
  int     size;
  int     slot;
  longint expect_addr;
  c    = b.id;
  size = 1 << ring.size_log[c];
  slot = fetched[c] % size;
  expect_addr = ring.base[c] + 16 * slot;
  if ((c >= NUM_CARRIERS) || (b.len > DESC_BURST_MAX))
    fail($sformatf("bad burst id %0d len %0d", c, b.len));
  if (axi.arsize != AXI_SIZE_16B || axi.arburst != AXI_BURST_INCR) fail("bad ARSIZE or ARBURST");
  if (b.addr != expect_addr)
    fail($sformatf("ring %0d: ARADDR %h, expected %h", c, b.addr, expect_addr));
  if ((b.addr % 4096) + 16 * b.len > 4096) fail($sformatf("ring %0d: burst crosses 4 KB", c));
  if (slot + b.len > size) fail($sformatf("ring %0d: burst crosses the ring end", c));
  if (((ring.prod[c] - fetched[c]) & 16'hFFFF) < b.len)
    fail($sformatf("ring %0d: burst past the producer index", c));
  if ((b.addr + 16 * b.len) % 4096 == 0 && b.len < DESC_BURST_MAX) split_page++;
  if (slot + b.len == size && b.len < DESC_BURST_MAX) split_end++;
  fetched[c] += b.len;
  if (bursts.size() > DESC_BURSTS_OUT) fail("more than 4 bursts outstanding");
endtask

// ==========================================================================
// Carrier cap monitor
// ==========================================================================

// A burst is decided in the cycle before ARVALID rises, and ARVALID is low for at least one
// cycle between bursts. The rule holds the ring's descriptors of earlier bursts, less its records
// handed off before that cycle, plus the new burst, to the CARRIER_CAP of that cycle. A record
// handed off in the decision cycle still counts.
int cap_issued         [NUM_CARRIERS];
int cap_handed         [NUM_CARRIERS];
int cap_held_prev      [NUM_CARRIERS];
bit cap_freed_prev     [NUM_CARRIERS];
int cap_prev;
int cap_before_prev;
bit cap_arvalid_prev;
int cap_bursts;
int cap_full_bursts;
int cap_change_bursts;
int cap_free_bursts;

// First burst of each ring after the test clears its entry
longint cap_first_at [NUM_CARRIERS];
int     cap_first_len[NUM_CARRIERS];

always @(posedge clk) begin
  if (!rst_n) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cap_issued[c]     = 0;
      cap_handed[c]     = 0;
      cap_held_prev[c]  = 0;
      cap_freed_prev[c] = 1'b0;
      cap_first_at[c]   = 0;
      cap_first_len[c]  = 0;
    end
    cap_prev          = ring.carrier_cap;
    cap_before_prev   = ring.carrier_cap;
    cap_arvalid_prev  = 1'b0;
    cap_bursts        = 0;
    cap_full_bursts   = 0;
    cap_change_bursts = 0;
    cap_free_bursts   = 0;
  end else begin
    // Burst decided in the previous cycle
    if (axi.arvalid && !cap_arvalid_prev) begin
      int c;
      int len;
      c   = axi.arid;
      len = axi.arlen + 1;
      cap_bursts++;
      if (cap_held_prev[c] + len > cap_prev) begin
        fail($sformatf("ring %0d: burst of %0d decided with %0d held under a cap of %0d", c, len,
                       cap_held_prev[c], cap_prev));
      end
      if (cap_held_prev[c] + len == cap_prev) cap_full_bursts++;
      if (cap_prev != cap_before_prev) cap_change_bursts++;
      if (cap_freed_prev[c]) cap_free_bursts++;
      if (cap_first_at[c] < 0) begin
        cap_first_at[c]  = now - 1;
        cap_first_len[c] = len;
      end
      cap_issued[c] += len;
    end

    // Held entries of this cycle, then its hand-off
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cap_held_prev[c]  = cap_issued[c] - cap_handed[c];
      cap_freed_prev[c] = 1'b0;
    end
    if (rec.valid && rec.ready) begin
      cap_handed[rec.rec.carrier]++;
      cap_freed_prev[rec.rec.carrier] = 1'b1;
    end
    cap_before_prev  = cap_prev;
    cap_prev         = ring.carrier_cap;
    cap_arvalid_prev = axi.arvalid;
  end
end

// A ring with work and room for one more descriptor must be fetched. Called when nothing else
// moves, after a wait far longer than a fetch takes.
task automatic cap_settled(input int c, input string what);
  int held;
  int work;
  wait_cycles(32);
  held = cap_issued[c] - cap_handed[c];
  work = (ring.prod[c] - cap_issued[c]) & 16'hFFFF;
  if ((work != 0) && (held + 1 <= ring.carrier_cap)) begin
    fail($sformatf("%s: ring %0d holds %0d under a cap of %0d with %0d descriptors not fetched",
                   what, c, held, ring.carrier_cap, work));
  end
endtask

// RING_CONS counts returned beats only
always @(posedge clk) begin
  if (rst_n) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (ring.cons[c] != RING_IDX_W'(returned[c])) begin
        fail($sformatf("ring %0d: RING_CONS %0d, %0d beats returned", c, ring.cons[c], returned[c]
             ));
      end
      if (((ring.prod[c] - ring.cons[c]) & 16'hFFFF) > (1 << ring.size_log[c])) begin
        fail($sformatf("ring %0d: RING_CONS passed RING_PROD", c));
      end
      if (fetched[c] - returned[c] >= DESC_BURST_MAX) lag_seen++;
    end
  end
end
