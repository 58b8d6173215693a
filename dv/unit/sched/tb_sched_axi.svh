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
  if (fetched[c] - records_of[c] > ring.carrier_cap)
    fail($sformatf(
         "ring %0d: %0d descriptors held, cap %0d", c, fetched[c] - records_of[c], ring.carrier_cap
         ));
  if (bursts.size() > DESC_BURSTS_OUT) fail("more than 4 bursts outstanding");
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
