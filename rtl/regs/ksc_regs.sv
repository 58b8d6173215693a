// ----------------------------------------------------------------------------
// ksc_regs.sv : APB4 register block and slot contexts
// ----------------------------------------------------------------------------

module ksc_regs
  import ksc_pkg::*;
#(
    parameter int NUM_CORES = 2,
    parameter bit PBCH_EN   = 1,
    parameter bit GATE_EN   = 1
) (
    input  logic            clk,
    input  logic            rst_n,
           ksc_apb_if.slave apb,
           ksc_ctx_if.regs  ctx,
           ksc_ring_if.regs ring,
           ksc_res_if.regs  res,
           ksc_evt_if.sink  evt_sched,
           ksc_evt_if.sink  evt_softbuf,
           ksc_evt_if.sink  evt_writer,
    output logic            irq
);

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_BUILD,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_ERR_STATUS,
    SEL_ERR_ADDR_LO,
    SEL_ERR_ADDR_HI,
    SEL_CARRIER_CAP,
    SEL_ABORT,
    SEL_SLOT_DONE,
    SEL_ABORT_DONE,
    SEL_PROD_OVF,
    SEL_RES_BASE_LO,
    SEL_RES_BASE_HI,
    SEL_RES_SIZE,
    SEL_RES_PROD,
    SEL_RES_CONS,
    SEL_COAL_COUNT,
    SEL_COAL_TIMER,
    SEL_PAY_BASE_LO,
    SEL_PAY_BASE_HI,
    SEL_RING_BASE_LO,
    SEL_RING_BASE_HI,
    SEL_RING_SIZE,
    SEL_RING_PROD,
    SEL_RING_CONS,
    SEL_SLOT_NUM,
    SEL_SLOT_CTRL
  } reg_sel_e;

  // Array registers, a second enum so that each fits five bits
  typedef enum logic [2:0] {
    ARR_NONE,
    ARR_COMMIT,
    ARR_CTX_STATUS,
    ARR_REGION,
    ARR_DEADLINE,
    ARR_RNTI,
    ARR_CNT,
    ARR_GATE_AL
  } reg_arr_e;

  localparam int REG_BYTES = APB_DATA_W / 8;
  localparam int WORD_LSB = $clog2(REG_BYTES);
  localparam int RING_STRIDE_LSB = $clog2(REG_RING_STRIDE);
  localparam int INDEX_W = $clog2(NUM_RNTI);
  localparam int CNT_INDEX_W = $clog2(NUM_CNT);

  typedef struct packed {
    reg_sel_e           sel;
    reg_arr_e           arr;
    logic [INDEX_W-1:0] index;
  } reg_hit_t;

  function automatic logic in_array(input logic [APB_ADDR_W-1:0] addr,
                                    input logic [APB_ADDR_W-1:0] base, input int count,
                                    input int stride);
    return (addr >= base) && (int'(addr) < int'(base) + count * stride);
  endfunction

  function automatic logic [INDEX_W-1:0] word_index(input logic [APB_ADDR_W-1:0] addr,
                                                    input logic [APB_ADDR_W-1:0] base);
    logic [APB_ADDR_W-1:0] offset;
    offset = addr - base;
    return INDEX_W'(offset >> WORD_LSB);
  endfunction

  function automatic reg_hit_t reg_decode(input logic [APB_ADDR_W-1:0] addr);
    reg_hit_t                  hit;
    logic     [APB_ADDR_W-1:0] ring_offset;
    hit.sel   = SEL_NONE;
    hit.arr   = ARR_NONE;
    hit.index = '0;

    if (addr[WORD_LSB-1:0] == '0) begin
      // single registers
      unique case (addr)
        REG_ID:          hit.sel = SEL_ID;
        REG_BUILD:       hit.sel = SEL_BUILD;
        REG_CTRL:        hit.sel = SEL_CTRL;
        REG_STATUS:      hit.sel = SEL_STATUS;
        REG_IRQ_STATUS:  hit.sel = SEL_IRQ_STATUS;
        REG_IRQ_ENABLE:  hit.sel = SEL_IRQ_ENABLE;
        REG_ERR_STATUS:  hit.sel = SEL_ERR_STATUS;
        REG_ERR_ADDR_LO: hit.sel = SEL_ERR_ADDR_LO;
        REG_ERR_ADDR_HI: hit.sel = SEL_ERR_ADDR_HI;
        REG_CARRIER_CAP: hit.sel = SEL_CARRIER_CAP;
        REG_ABORT:       hit.sel = SEL_ABORT;
        REG_SLOT_DONE:   hit.sel = SEL_SLOT_DONE;
        REG_ABORT_DONE:  hit.sel = SEL_ABORT_DONE;
        REG_PROD_OVF:    hit.sel = SEL_PROD_OVF;
        REG_RES_BASE_LO: hit.sel = SEL_RES_BASE_LO;
        REG_RES_BASE_HI: hit.sel = SEL_RES_BASE_HI;
        REG_RES_SIZE:    hit.sel = SEL_RES_SIZE;
        REG_RES_PROD:    hit.sel = SEL_RES_PROD;
        REG_RES_CONS:    hit.sel = SEL_RES_CONS;
        REG_COAL_COUNT:  hit.sel = SEL_COAL_COUNT;
        REG_COAL_TIMER:  hit.sel = SEL_COAL_TIMER;
        REG_PAY_BASE_LO: hit.sel = SEL_PAY_BASE_LO;
        REG_PAY_BASE_HI: hit.sel = SEL_PAY_BASE_HI;
        REG_SLOT_NUM:    hit.sel = SEL_SLOT_NUM;
        REG_SLOT_CTRL:   hit.sel = SEL_SLOT_CTRL;
        REG_COMMIT:      hit.arr = ARR_COMMIT;
        REG_CTX_STATUS:  hit.arr = ARR_CTX_STATUS;
        default:         ;
      endcase

      // descriptor rings
      if (in_array(addr, REG_RING_BASE, NUM_CARRIERS, REG_RING_STRIDE)) begin
        ring_offset = addr - REG_RING_BASE;
        hit.index   = INDEX_W'(ring_offset >> RING_STRIDE_LSB);
        unique case (APB_ADDR_W'(ring_offset[RING_STRIDE_LSB-1:0]))
          RING_BASE_LO: hit.sel = SEL_RING_BASE_LO;
          RING_BASE_HI: hit.sel = SEL_RING_BASE_HI;
          RING_SIZE:    hit.sel = SEL_RING_SIZE;
          RING_PROD:    hit.sel = SEL_RING_PROD;
          RING_CONS:    hit.sel = SEL_RING_CONS;
          default:      ;
        endcase
      end

      // per-carrier and per-entry arrays
      if (in_array(addr, REG_REGION, NUM_CARRIERS, REG_BYTES)) begin
        hit.arr   = ARR_REGION;
        hit.index = word_index(addr, REG_REGION);
      end
      if (in_array(addr, REG_DEADLINE, NUM_CARRIERS, REG_BYTES)) begin
        hit.arr   = ARR_DEADLINE;
        hit.index = word_index(addr, REG_DEADLINE);
      end
      if (in_array(addr, REG_RNTI, NUM_RNTI, REG_BYTES)) begin
        hit.arr   = ARR_RNTI;
        hit.index = word_index(addr, REG_RNTI);
      end
      if (in_array(addr, REG_CNT, NUM_CNT, REG_BYTES)) begin
        hit.arr   = ARR_CNT;
        hit.index = word_index(addr, REG_CNT);
      end
      if (in_array(addr, REG_GATE_AL, GATE_AL_NUM, REG_GATE_AL_STRIDE)) begin
        hit.arr   = ARR_GATE_AL;
        hit.index = word_index(addr, REG_GATE_AL);
      end
    end
    return hit;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  localparam int RES_BASE_LSB = 5;
  localparam int PAY_BASE_LSB = $clog2(PAY_SLOT_BYTES);
  localparam int RING_BASE_LSB = 4;
  localparam int ADDR_LO_W = 32;
  localparam int ADDR_HI_W = AXI_ADDR_W - ADDR_LO_W;
  localparam int RING_SPACE_W = RING_IDX_W + 1;

  // BUILD and CTX_STATUS fields
  localparam int BUILD_CORES_LSB = 0;
  localparam int BUILD_CORES_W = 2;
  localparam int BUILD_PBCH_BIT = 4;
  localparam int BUILD_GATE_BIT = 5;
  localparam int CTX_STATUS_SLOT_LSB = 8;
  localparam int COMMIT_BIT = 0;

  typedef logic [RING_SPACE_W-1:0] ring_space_t;
  typedef logic [AXI_ADDR_W-1:RING_BASE_LSB] ring_base_t;
  typedef logic [AXI_ADDR_W-1:RES_BASE_LSB] res_base_t;
  typedef logic [AXI_ADDR_W-1:PAY_BASE_LSB] pay_base_t;
  typedef logic [RING_LOG_W-1:0] size_log_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // control and status
  logic                           pready_q;
  logic                           enable_q;
  logic        [       IRQ_W-1:0] irq_status_q;
  logic        [       IRQ_W-1:0] irq_enable_q;
  logic                           irq_q;
  logic        [       ERR_W-1:0] err_status_q;
  axi_addr_t                      err_addr_q;
  logic        [       CAP_W-1:0] carrier_cap_q;
  logic        [     NUM_CTX-1:0] slot_done_q;
  logic        [NUM_CARRIERS-1:0] abort_done_q;
  logic        [NUM_CARRIERS-1:0] prod_ovf_q;
  logic        [NUM_CARRIERS-1:0] abort_req_q;

  // result ring
  res_base_t                      res_base_q;
  pay_base_t                      pay_base_q;
  size_log_t                      res_size_q;
  ring_idx_t                      res_cons_q;
  logic        [COAL_COUNT_W-1:0] coal_count_q;
  logic        [COAL_TIMER_W-1:0] coal_timer_q;
  logic                           res_ring_reset_q;

  // descriptor rings
  ring_base_t  [NUM_CARRIERS-1:0] ring_base_q;
  size_log_t   [NUM_CARRIERS-1:0] ring_size_q;
  ring_idx_t   [NUM_CARRIERS-1:0] ring_prod_q;
  ring_space_t [NUM_CARRIERS-1:0] ring_free_q;

  // shadow set and contexts
  ctx_cfg_t                       shadow_q;
  ctx_cfg_t    [     NUM_CTX-1:0] cfg_q;
  logic        [     NUM_CTX-1:0] ctx_valid_q;
  logic        [     NUM_CTX-1:0] ctx_open_q;

  // counters
  cnt_t        [     NUM_CNT-1:0] cnt_q;

  // setup-phase capture
  reg_hit_t                       hit_q;
  logic        [  APB_DATA_W-1:0] rdata_q;
  logic                           slverr_q;

  // ==========================================================================
  // APB phases
  // ==========================================================================

  // The setup-phase decode is registered to keep PADDR off the write paths.
  reg_hit_t                       setup_hit;
  reg_hit_t                       access_hit;
  logic                           capture;
  logic                           write_done;
  logic        [  APB_DATA_W-1:0] wdata;
  logic                           ready;

  always_comb begin
    setup_hit  = reg_decode(apb.paddr);
    access_hit = hit_q;
    ready      = pready_q && rst_n;
    capture    = apb.psel && !(apb.penable && ready);
    write_done = apb.psel && apb.penable && ready && apb.pwrite;
    wdata      = apb.pwdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_q <= '{sel: SEL_NONE, arr: ARR_NONE, index: '0};
    end else if (capture) begin
      hit_q <= setup_hit;
    end
  end

  function automatic logic wr_sel(input reg_sel_e sel);
    return write_done && (access_hit.sel == sel);
  endfunction

  function automatic logic wr_arr(input reg_arr_e arr);
    return write_done && (access_hit.arr == arr);
  endfunction

  // ==========================================================================
  // Write decode
  // ==========================================================================

  logic [NUM_CARRIERS-1:0] ring_sel;
  logic [    NUM_RNTI-1:0] entry_sel;

  always_comb begin
    ring_sel  = NUM_CARRIERS'(1) << access_hit.index[CARRIER_W-1:0];
    entry_sel = NUM_RNTI'(1) << access_hit.index;
  end

  // ==========================================================================
  // Gate settings per aggregation level
  // ==========================================================================

  // GATE_AL words, unused upper bits read 0
  localparam int GATE_AL_W = $bits(gate_al_cfg_t);
  localparam int GATE_AL_WORDS = REG_GATE_AL_STRIDE / REG_BYTES;
  localparam int GATE_AL_WORD_W = $clog2(GATE_AL_WORDS);

  typedef logic [GATE_AL_WORDS*APB_DATA_W-1:0] gate_al_bits_t;

  if (GATE_AL_W > GATE_AL_WORDS * APB_DATA_W) begin : g_gate_al_width
    $error("gate_al_cfg_t does not fit the GATE_AL register pair");
  end

  function automatic logic [APB_DATA_W-1:0] gate_al_read(input gate_al_cfg_t value,
                                                         input logic [GATE_AL_WORD_W-1:0] word);
    gate_al_bits_t bits;
    bits = gate_al_bits_t'(value);
    return bits[word*APB_DATA_W+:APB_DATA_W];
  endfunction

  function automatic gate_al_cfg_t gate_al_merge(input gate_al_cfg_t value,
                                                 input logic [GATE_AL_WORD_W-1:0] word,
                                                 input logic [APB_DATA_W-1:0] data);
    gate_al_cfg_t merged;
    merged = value;
    for (int i = 0; i < GATE_AL_W; i++) begin
      if (i / APB_DATA_W == int'(word)) merged[i] = data[i%APB_DATA_W];
    end
    return merged;
  endfunction

  logic [GATE_AL_WORD_W-1:0] gate_al_word;
  logic [GATE_AL_NUM-1:0] gate_al_sel;

  always_comb begin
    gate_al_word = access_hit.index[GATE_AL_WORD_W-1:0];
    gate_al_sel  = GATE_AL_NUM'(1) << (access_hit.index >> GATE_AL_WORD_W);
  end

  // Size writes up to RING_LOG_MAX
  logic size_value_ok;
  logic res_size_write;
  logic ring_size_write;

  always_comb begin
    size_value_ok   = (wdata[RING_LOG_W-1:0] <= RING_LOG_W'(RING_LOG_MAX));
    res_size_write  = wr_sel(SEL_RES_SIZE) && !enable_q && size_value_ok;
    ring_size_write = wr_sel(SEL_RING_SIZE) && !enable_q && size_value_ok;
  end

  // ==========================================================================
  // Producer index capacity check
  // ==========================================================================

  // The new and old index are registered in the setup phase and the step is formed in the access
  // phase, to keep PADDR and PWDATA off the subtract. A free space one cycle old is safe because
  // RING_CONS only rises. The ring comes straight from the address bits, since any address
  // outside the rings leaves the step unused.
  logic        [CARRIER_W-1:0] setup_ring;
  logic                        prod_write;
  logic                        prod_accept;
  ring_idx_t                   prod_new_q;
  ring_idx_t                   prod_old_q;
  ring_space_t                 prod_step;

  always_comb begin
    setup_ring  = apb.paddr[RING_STRIDE_LSB+:CARRIER_W];
    prod_write  = wr_sel(SEL_RING_PROD);
    prod_step   = RING_SPACE_W'(ring_idx_t'(prod_new_q - prod_old_q));
    prod_accept = prod_step <= ring_free_q[access_hit.index[CARRIER_W-1:0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_new_q <= '0;
      prod_old_q <= '0;
    end else if (capture) begin
      prod_new_q <= wdata[RING_IDX_W-1:0];
      prod_old_q <= ring_prod_q[setup_ring];
    end
  end

  // Ring capacity, none at size 0
  ring_space_t [NUM_CARRIERS-1:0] ring_capacity;
  ring_space_t [NUM_CARRIERS-1:0] ring_used;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      ring_capacity[c] = (ring_size_q[c] == '0) ? '0 : ring_space_t'(1) << ring_size_q[c];
      ring_used[c]     = RING_SPACE_W'(ring_idx_t'(ring_prod_q[c] - ring.cons[c]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_free_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (ring_used[c] > ring_capacity[c]) begin
          ring_free_q[c] <= '0;
        end else begin
          ring_free_q[c] <= ring_capacity[c] - ring_used[c];
        end
      end
    end
  end

  // ==========================================================================
  // Commit
  // ==========================================================================

  logic               commit_write;
  logic [NUM_CTX-1:0] ctx_free;
  logic [NUM_CTX-1:0] ctx_slot_match;
  logic               commit_reject;
  logic [NUM_CTX-1:0] commit_grant;

  always_comb begin
    commit_write = wr_arr(ARR_COMMIT) && wdata[COMMIT_BIT];
    for (int x = 0; x < NUM_CTX; x++) begin
      ctx_free[x]       = !ctx_valid_q[x] && !ctx_open_q[x];
      ctx_slot_match[x] = (ctx_valid_q[x] || ctx_open_q[x]) && (cfg_q[x].slot == shadow_q.slot);
    end
    commit_reject = commit_write && ((ctx_free == '0) || (ctx_slot_match != '0));

    // lowest free context
    commit_grant  = '0;
    for (int x = NUM_CTX - 1; x >= 0; x--) begin
      if (ctx_free[x]) commit_grant = NUM_CTX'(1) << x;
    end
    if (!commit_write || commit_reject) commit_grant = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_q <= '0;
      ctx_open_q  <= '0;
      cfg_q       <= '0;
    end else begin
      ctx_open_q  <= commit_grant;
      ctx_valid_q <= (ctx_valid_q | ctx_open_q) & ~ctx.close;
      for (int x = 0; x < NUM_CTX; x++) begin
        if (commit_grant[x]) begin
          cfg_q[x]         <= shadow_q;
          cfg_q[x].gate_en <= shadow_q.gate_en && GATE_EN;
        end
      end
    end
  end

  // ==========================================================================
  // Shadow slot set
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q         <= '0;
      shadow_q.et_en   <= 1'b1;
      shadow_q.gate_en <= 1'b1;
      shadow_q.gate_al <= GATE_AL_RESET;
    end else begin
      if (wr_sel(SEL_SLOT_NUM)) shadow_q.slot <= wdata[SLOT_W-1:0];
      if (wr_sel(SEL_SLOT_CTRL)) begin
        shadow_q.et_en   <= wdata[SLOT_CTRL_ET_BIT];
        shadow_q.gate_en <= wdata[SLOT_CTRL_GATE_BIT];
      end
      for (int a = 0; a < GATE_AL_NUM; a++) begin
        if (wr_arr(ARR_GATE_AL) && gate_al_sel[a]) begin
          shadow_q.gate_al[a] <= gate_al_merge(shadow_q.gate_al[a], gate_al_word, wdata);
        end
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (wr_arr(ARR_REGION) && ring_sel[c]) begin
          shadow_q.region_base[c] <= wdata[REGION_BASE_LSB+:REGION_BASE_W];
          shadow_q.region_size[c] <= wdata[REGION_SIZE_LSB+:CCE_CNT_W];
        end
        if (wr_arr(ARR_DEADLINE) && ring_sel[c]) begin
          shadow_q.deadline[c] <= wdata[DEADLINE_W-1:0];
        end
      end
      for (int i = 0; i < NUM_RNTI; i++) begin
        if (wr_arr(ARR_RNTI) && entry_sel[i]) shadow_q.rnti[i] <= wdata[RNTI_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Descriptor rings
  // ==========================================================================

  // Ring index field of the address, read by the producer step
  if (REG_RING_BASE[RING_STRIDE_LSB+:CARRIER_W] != '0) begin : g_ring_base_align
    $error("REG_RING_BASE must leave the ring index bits clear");
  end

  logic [NUM_CARRIERS-1:0] prod_reject;
  logic [NUM_CARRIERS-1:0] abort_start;
  logic [NUM_CARRIERS-1:0] abort_locked;
  logic [NUM_CARRIERS-1:0] size_locked;
  logic [NUM_CARRIERS-1:0] ring_reset;
  logic                    size_ignored;

  // A RING_SIZE write is ignored from the ring's ABORT write until its abort is done, and while
  // a read burst of the ring is outstanding, because its late beats would count against the new
  // ring. Every ignored write raises SIZE_IGNORED. The scheduler clears RING_CONS on the edge
  // that clears RING_PROD here.
  always_comb begin
    prod_reject  = (prod_write && !prod_accept) ? ring_sel : '0;
    abort_locked = abort_req_q | ring.abort_pending;
    size_locked  = abort_locked | ring.fetch_busy;
    ring_reset   = ring_size_write ? (ring_sel & ~size_locked) : '0;
    size_ignored = wr_sel(SEL_RING_SIZE) && (ring_reset == '0);
    abort_start  = '0;
    if (wr_sel(SEL_ABORT)) begin
      abort_start = wdata[NUM_CARRIERS-1:0] & ~ring.abort_pending & ~abort_req_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_prod_q <= '0;
      abort_req_q <= '0;
    end else begin
      abort_req_q <= abort_start;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (ring_sel[c]) begin
          if (wr_sel(SEL_RING_BASE_LO)) begin
            ring_base_q[c][ADDR_LO_W-1:RING_BASE_LSB] <= wdata[ADDR_LO_W-1:RING_BASE_LSB];
          end
          if (wr_sel(SEL_RING_BASE_HI)) begin
            ring_base_q[c][AXI_ADDR_W-1:ADDR_LO_W] <= wdata[ADDR_HI_W-1:0];
          end
          if (ring_reset[c]) begin
            ring_size_q[c] <= wdata[RING_LOG_W-1:0];
            ring_prod_q[c] <= '0;
          end
          if (prod_write && prod_accept) ring_prod_q[c] <= wdata[RING_IDX_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Result ring
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_base_q       <= '0;
      pay_base_q       <= '0;
      res_size_q       <= '0;
      res_cons_q       <= '0;
      coal_count_q     <= COAL_COUNT_W'(1);
      coal_timer_q     <= '0;
      res_ring_reset_q <= 1'b0;
    end else begin
      res_ring_reset_q <= res_size_write;
      if (wr_sel(SEL_RES_BASE_LO)) begin
        res_base_q[ADDR_LO_W-1:RES_BASE_LSB] <= wdata[ADDR_LO_W-1:RES_BASE_LSB];
      end
      if (wr_sel(SEL_RES_BASE_HI)) res_base_q[AXI_ADDR_W-1:ADDR_LO_W] <= wdata[ADDR_HI_W-1:0];
      if (wr_sel(SEL_PAY_BASE_LO)) begin
        pay_base_q[ADDR_LO_W-1:PAY_BASE_LSB] <= wdata[ADDR_LO_W-1:PAY_BASE_LSB];
      end
      if (wr_sel(SEL_PAY_BASE_HI)) pay_base_q[AXI_ADDR_W-1:ADDR_LO_W] <= wdata[ADDR_HI_W-1:0];
      if (res_size_write) res_size_q <= wdata[RING_LOG_W-1:0];
      if (res_size_write) res_cons_q <= '0;
      else if (wr_sel(SEL_RES_CONS)) res_cons_q <= wdata[RING_IDX_W-1:0];
      if (wr_sel(SEL_COAL_COUNT)) coal_count_q <= wdata[COAL_COUNT_W-1:0];
      if (wr_sel(SEL_COAL_TIMER)) coal_timer_q <= wdata[COAL_TIMER_W-1:0];
    end
  end

  // ==========================================================================
  // Control, status and interrupt
  // ==========================================================================

  logic [       ERR_W-1:0] err_event;
  logic [       ERR_W-1:0] err_clear;
  logic [       ERR_W-1:0] err_rise;
  logic [       IRQ_W-1:0] irq_set;
  logic [       IRQ_W-1:0] irq_clear;
  logic [       IRQ_W-1:0] irq_status_next;
  logic [       IRQ_W-1:0] irq_enable_next;
  logic [     NUM_CTX-1:0] slot_done_clear;
  logic [NUM_CARRIERS-1:0] abort_done_clear;
  logic [NUM_CARRIERS-1:0] prod_ovf_clear;
  logic [       CAP_W-1:0] cap_value;
  logic                    cap_write;

  always_comb begin
    err_event                    = evt_sched.err | evt_softbuf.err | evt_writer.err;
    err_event[ERR_REC_WRITE]     = err_event[ERR_REC_WRITE] || res.wr_error;
    err_event[ERR_COMMIT_REJECT] = err_event[ERR_COMMIT_REJECT] || commit_reject;
    err_event[ERR_PROD_OVERFLOW] = err_event[ERR_PROD_OVERFLOW] || (prod_reject != '0);
    err_event[ERR_SIZE_IGNORED]  = err_event[ERR_SIZE_IGNORED] || size_ignored;

    // rising bits, after this cycle's W1C
    err_clear                    = wr_sel(SEL_ERR_STATUS) ? wdata[ERR_W-1:0] : '0;
    err_rise                     = err_event & ~(err_status_q & ~err_clear);

    irq_set                      = '0;
    irq_set[IRQ_RESULT_BIT]      = res.irq_result;
    irq_set[IRQ_SLOT_DONE_BIT]   = |ctx.close;
    irq_set[IRQ_ABORT_DONE_BIT]  = |ring.abort_done;
    irq_set[IRQ_ERROR_BIT]       = |err_rise;

    irq_clear                    = wr_sel(SEL_IRQ_STATUS) ? wdata[IRQ_W-1:0] : '0;
    irq_status_next              = (irq_status_q & ~irq_clear) | irq_set;
    irq_enable_next              = wr_sel(SEL_IRQ_ENABLE) ? wdata[IRQ_W-1:0] : irq_enable_q;

    slot_done_clear              = wr_sel(SEL_SLOT_DONE) ? wdata[NUM_CTX-1:0] : '0;
    abort_done_clear             = wr_sel(SEL_ABORT_DONE) ? wdata[NUM_CARRIERS-1:0] : '0;
    prod_ovf_clear               = wr_sel(SEL_PROD_OVF) ? wdata[NUM_CARRIERS-1:0] : '0;
  end

  // CARRIER_CAP range check
  always_comb begin
    cap_value = wdata[CAP_W-1:0];
    cap_write = wr_sel(SEL_CARRIER_CAP) && (cap_value inside {[1 : CARRIER_CAP_MAX]});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q      <= 1'b0;
      enable_q      <= 1'b0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      irq_q         <= 1'b0;
      err_status_q  <= '0;
      err_addr_q    <= '0;
      carrier_cap_q <= CARRIER_CAP_RESET;
      slot_done_q   <= '0;
      abort_done_q  <= '0;
      prod_ovf_q    <= '0;
    end else begin
      pready_q     <= 1'b1;
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
      err_status_q <= (err_status_q & ~err_clear) | err_event;
      if (wr_sel(SEL_CTRL)) enable_q <= wdata[CTRL_ENABLE_BIT];
      if (res.wr_error) err_addr_q <= res.wr_error_addr;
      if (cap_write) carrier_cap_q <= cap_value;

      // W1C flags, event wins over clear
      slot_done_q  <= (slot_done_q & ~slot_done_clear) | ctx.close;
      abort_done_q <= (abort_done_q & ~abort_done_clear) | ring.abort_done;
      prod_ovf_q   <= (prod_ovf_q & ~prod_ovf_clear) | prod_reject;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Events per counter and cycle
  localparam int CNT_SOURCES = 3;
  localparam int CNT_STEP_W = $clog2(CNT_SOURCES + 1);

  // Count pulses arrive up to three cycles after the port handshake of their event (a descriptor
  // two cycles after its R beat, a record one cycle after its B response, a dropped beat three
  // cycles after its stream beat).
  localparam int CNT_DELAY_MAX = 3;

  function automatic logic [CNT_DELAY_MAX-1:0] delay_window(input int n);
    case (n)
      CNT_DESC:    return CNT_DELAY_MAX'(2'b11);
      CNT_RECORD:  return CNT_DELAY_MAX'(1'b1);
      CNT_DROPPED: return CNT_DELAY_MAX'(3'b111);
      default:     return '0;
    endcase
  endfunction

  logic [NUM_CNT-1:0][   CNT_STEP_W-1:0] cnt_step;
  logic [NUM_CNT-1:0]                    cnt_clear;
  logic [NUM_CNT-1:0]                    cnt_late;
  logic [NUM_CNT-1:0][CNT_DELAY_MAX-1:0] clear_hist_q;

  // A pulse whose event came in or before the cycle of a clear is dropped, so that the counter
  // takes exactly the events after the clearing write.
  always_comb begin
    for (int n = 0; n < NUM_CNT; n++) begin
      cnt_clear[n] = wr_arr(ARR_CNT) && (access_hit.index == INDEX_W'(n));
      cnt_late[n] = (clear_hist_q[n] & delay_window(n)) != '0;
      cnt_step[n]  = CNT_STEP_W'(evt_sched.cnt[n]) + CNT_STEP_W'(evt_softbuf.cnt[n]) +
          CNT_STEP_W'(evt_writer.cnt[n]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_q        <= '0;
      clear_hist_q <= '0;
    end else begin
      for (int n = 0; n < NUM_CNT; n++) begin
        clear_hist_q[n] <= {clear_hist_q[n][CNT_DELAY_MAX-2:0], cnt_clear[n]};
        if (cnt_clear[n]) begin
          cnt_q[n] <= '0;
        end else if (!cnt_late[n]) begin
          cnt_q[n] <= cnt_q[n] + CNT_W'(cnt_step[n]);
        end
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  // Read data and PSLVERR are formed in the setup phase and held, to keep the read mux off the
  // bus outputs. The read mux takes a one-hot select decoded straight from the address, and
  // array indices come from the raw address bits, because the encoded decode of the write side
  // in front of the mux missed timing.
  localparam int SEL_NUM = int'(SEL_SLOT_CTRL) + 1;
  localparam int ARR_NUM = int'(ARR_GATE_AL) + 1;

  typedef logic [SEL_NUM-1:0] sel_vec_t;
  typedef logic [ARR_NUM-1:0] arr_vec_t;

  typedef struct packed {
    sel_vec_t sel;
    arr_vec_t arr;
  } reg_match_t;

  // One-hot form of reg_decode
  function automatic reg_match_t reg_match(input logic [APB_ADDR_W-1:0] addr);
    reg_match_t                       match;
    logic                             aligned;
    logic                             in_ring;
    logic       [RING_STRIDE_LSB-1:0] ring_offset;
    logic       [     APB_ADDR_W-1:0] ring_reg;
    match = '0;
    aligned = addr[WORD_LSB-1:0] == '0;
    in_ring = aligned && in_array(addr, REG_RING_BASE, NUM_CARRIERS, REG_RING_STRIDE);
    ring_offset = RING_STRIDE_LSB'(addr - REG_RING_BASE);
    ring_reg = APB_ADDR_W'(ring_offset[RING_STRIDE_LSB-1:0]);

    // single registers
    match.sel[SEL_ID] = addr == REG_ID;
    match.sel[SEL_BUILD] = addr == REG_BUILD;
    match.sel[SEL_CTRL] = addr == REG_CTRL;
    match.sel[SEL_STATUS] = addr == REG_STATUS;
    match.sel[SEL_IRQ_STATUS] = addr == REG_IRQ_STATUS;
    match.sel[SEL_IRQ_ENABLE] = addr == REG_IRQ_ENABLE;
    match.sel[SEL_ERR_STATUS] = addr == REG_ERR_STATUS;
    match.sel[SEL_ERR_ADDR_LO] = addr == REG_ERR_ADDR_LO;
    match.sel[SEL_ERR_ADDR_HI] = addr == REG_ERR_ADDR_HI;
    match.sel[SEL_CARRIER_CAP] = addr == REG_CARRIER_CAP;
    match.sel[SEL_ABORT] = addr == REG_ABORT;
    match.sel[SEL_SLOT_DONE] = addr == REG_SLOT_DONE;
    match.sel[SEL_ABORT_DONE] = addr == REG_ABORT_DONE;
    match.sel[SEL_PROD_OVF] = addr == REG_PROD_OVF;
    match.sel[SEL_RES_BASE_LO] = addr == REG_RES_BASE_LO;
    match.sel[SEL_RES_BASE_HI] = addr == REG_RES_BASE_HI;
    match.sel[SEL_RES_SIZE] = addr == REG_RES_SIZE;
    match.sel[SEL_RES_PROD] = addr == REG_RES_PROD;
    match.sel[SEL_RES_CONS] = addr == REG_RES_CONS;
    match.sel[SEL_COAL_COUNT] = addr == REG_COAL_COUNT;
    match.sel[SEL_COAL_TIMER] = addr == REG_COAL_TIMER;
    match.sel[SEL_PAY_BASE_LO] = addr == REG_PAY_BASE_LO;
    match.sel[SEL_PAY_BASE_HI] = addr == REG_PAY_BASE_HI;
    match.sel[SEL_SLOT_NUM] = addr == REG_SLOT_NUM;
    match.sel[SEL_SLOT_CTRL] = addr == REG_SLOT_CTRL;
    match.arr[ARR_COMMIT] = addr == REG_COMMIT;
    match.arr[ARR_CTX_STATUS] = addr == REG_CTX_STATUS;

    // descriptor rings
    match.sel[SEL_RING_BASE_LO] = in_ring && (ring_reg == RING_BASE_LO);
    match.sel[SEL_RING_BASE_HI] = in_ring && (ring_reg == RING_BASE_HI);
    match.sel[SEL_RING_SIZE] = in_ring && (ring_reg == RING_SIZE);
    match.sel[SEL_RING_PROD] = in_ring && (ring_reg == RING_PROD);
    match.sel[SEL_RING_CONS] = in_ring && (ring_reg == RING_CONS);

    // per-carrier and per-entry arrays
    match.arr[ARR_REGION] = aligned && in_array(addr, REG_REGION, NUM_CARRIERS, REG_BYTES);
    match.arr[ARR_DEADLINE] = aligned && in_array(addr, REG_DEADLINE, NUM_CARRIERS, REG_BYTES);
    match.arr[ARR_RNTI] = aligned && in_array(addr, REG_RNTI, NUM_RNTI, REG_BYTES);
    match.arr[ARR_CNT] = aligned && in_array(addr, REG_CNT, NUM_CNT, REG_BYTES);
    match.arr[ARR_GATE_AL] = aligned &&
        in_array(addr, REG_GATE_AL, GATE_AL_NUM, REG_GATE_AL_STRIDE);
    return match;
  endfunction

  reg_match_t                                      read_match;
  logic       [       SEL_NUM-1:0][APB_DATA_W-1:0] sel_word;
  logic       [       ARR_NUM-1:0][APB_DATA_W-1:0] arr_word;
  logic       [    APB_DATA_W-1:0]                 read_value;
  logic       [     CARRIER_W-1:0]                 read_ring;
  logic       [     CARRIER_W-1:0]                 read_region;
  logic       [     CARRIER_W-1:0]                 read_deadline;
  logic       [       INDEX_W-1:0]                 read_rnti;
  logic       [   CNT_INDEX_W-1:0]                 read_cnt;
  logic       [       INDEX_W-1:0]                 read_gate_al_index;
  logic       [GATE_AL_WORD_W-1:0]                 read_gate_al_word;
  logic       [   GATE_AL_NUM-1:0]                 read_gate_al_sel;
  axi_addr_t                                       read_base;

  // Register words
  always_comb begin
    read_match = reg_match(apb.paddr);
    read_ring = setup_ring;
    read_region = CARRIER_W'(word_index(apb.paddr, REG_REGION));
    read_deadline = CARRIER_W'(word_index(apb.paddr, REG_DEADLINE));
    read_rnti = word_index(apb.paddr, REG_RNTI);
    read_cnt = CNT_INDEX_W'(word_index(apb.paddr, REG_CNT));
    read_gate_al_index = word_index(apb.paddr, REG_GATE_AL);
    read_gate_al_word = read_gate_al_index[GATE_AL_WORD_W-1:0];
    read_gate_al_sel = GATE_AL_NUM'(1) << (read_gate_al_index >> GATE_AL_WORD_W);
    read_base = {ring_base_q[read_ring], RING_BASE_LSB'(0)};
    sel_word = '0;
    arr_word = '0;

    sel_word[SEL_ID][ID_BLOCK_LSB+:ID_BLOCK_W] = ID_BLOCK;
    sel_word[SEL_ID][ID_MAJOR_LSB+:ID_RELEASE_W] = ID_MAJOR;
    sel_word[SEL_ID][ID_MINOR_LSB+:ID_RELEASE_W] = ID_MINOR;
    sel_word[SEL_BUILD][BUILD_CORES_LSB+:BUILD_CORES_W] = BUILD_CORES_W'(NUM_CORES);
    sel_word[SEL_BUILD][BUILD_PBCH_BIT] = PBCH_EN;
    sel_word[SEL_BUILD][BUILD_GATE_BIT] = GATE_EN;
    sel_word[SEL_CTRL][CTRL_ENABLE_BIT] = enable_q;
    sel_word[SEL_STATUS][STATUS_IDLE_BIT] = ring.idle && res.idle && (abort_locked == '0);
    sel_word[SEL_STATUS][STATUS_RES_FULL_BIT] = res.full;
    sel_word[SEL_STATUS][STATUS_CTX_OPEN_LSB+:NUM_CTX] = ctx_valid_q | ctx_open_q;
    sel_word[SEL_STATUS][STATUS_ABORT_PEND_LSB+:NUM_CARRIERS] = ring.abort_pending;
    sel_word[SEL_IRQ_STATUS][IRQ_W-1:0] = irq_status_q;
    sel_word[SEL_IRQ_ENABLE][IRQ_W-1:0] = irq_enable_q;
    sel_word[SEL_ERR_STATUS][ERR_W-1:0] = err_status_q;
    sel_word[SEL_ERR_ADDR_LO] = err_addr_q[ADDR_LO_W-1:0];
    sel_word[SEL_ERR_ADDR_HI][ADDR_HI_W-1:0] = err_addr_q[AXI_ADDR_W-1:ADDR_LO_W];
    sel_word[SEL_CARRIER_CAP][CAP_W-1:0] = carrier_cap_q;
    sel_word[SEL_SLOT_DONE][NUM_CTX-1:0] = slot_done_q;
    sel_word[SEL_ABORT_DONE][NUM_CARRIERS-1:0] = abort_done_q;
    sel_word[SEL_PROD_OVF][NUM_CARRIERS-1:0] = prod_ovf_q;
    sel_word[SEL_RES_BASE_LO][ADDR_LO_W-1:RES_BASE_LSB] = res_base_q[ADDR_LO_W-1:RES_BASE_LSB];
    sel_word[SEL_RES_BASE_HI][ADDR_HI_W-1:0] = res_base_q[AXI_ADDR_W-1:ADDR_LO_W];
    sel_word[SEL_RES_SIZE][RING_LOG_W-1:0] = res_size_q;
    // The writer clears RES_PROD one cycle after a RES_SIZE write
    sel_word[SEL_RES_PROD][RING_IDX_W-1:0] = res_ring_reset_q ? '0 : res.prod;
    sel_word[SEL_RES_CONS][RING_IDX_W-1:0] = res_cons_q;
    sel_word[SEL_COAL_COUNT][COAL_COUNT_W-1:0] = coal_count_q;
    sel_word[SEL_COAL_TIMER][COAL_TIMER_W-1:0] = coal_timer_q;
    sel_word[SEL_PAY_BASE_LO][ADDR_LO_W-1:PAY_BASE_LSB] = pay_base_q[ADDR_LO_W-1:PAY_BASE_LSB];
    sel_word[SEL_PAY_BASE_HI][ADDR_HI_W-1:0] = pay_base_q[AXI_ADDR_W-1:ADDR_LO_W];
    sel_word[SEL_RING_BASE_LO] = read_base[ADDR_LO_W-1:0];
    sel_word[SEL_RING_BASE_HI][ADDR_HI_W-1:0] = read_base[AXI_ADDR_W-1:ADDR_LO_W];
    sel_word[SEL_RING_SIZE][RING_LOG_W-1:0] = ring_size_q[read_ring];
    sel_word[SEL_RING_PROD][RING_IDX_W-1:0] = ring_prod_q[read_ring];
    sel_word[SEL_RING_CONS][RING_IDX_W-1:0] = ring.cons[read_ring];
    sel_word[SEL_SLOT_NUM][SLOT_W-1:0] = shadow_q.slot;
    sel_word[SEL_SLOT_CTRL][SLOT_CTRL_ET_BIT] = shadow_q.et_en;
    sel_word[SEL_SLOT_CTRL][SLOT_CTRL_GATE_BIT] = shadow_q.gate_en;

    arr_word[ARR_CTX_STATUS][NUM_CTX-1:0] = ctx_valid_q | ctx_open_q;
    for (int x = 0; x < NUM_CTX; x++) begin
      arr_word[ARR_CTX_STATUS][CTX_STATUS_SLOT_LSB+SLOT_W*x+:SLOT_W] = cfg_q[x].slot;
    end
    arr_word[ARR_REGION][REGION_BASE_LSB+:REGION_BASE_W] = shadow_q.region_base[read_region];
    arr_word[ARR_REGION][REGION_SIZE_LSB+:CCE_CNT_W] = shadow_q.region_size[read_region];
    arr_word[ARR_DEADLINE][DEADLINE_W-1:0] = shadow_q.deadline[read_deadline];
    arr_word[ARR_RNTI][RNTI_W-1:0] = shadow_q.rnti[read_rnti];
    arr_word[ARR_CNT] = cnt_q[read_cnt];
    for (int a = 0; a < GATE_AL_NUM; a++) begin
      if (read_gate_al_sel[a]) begin
        arr_word[ARR_GATE_AL] = gate_al_read(shadow_q.gate_al[a], read_gate_al_word);
      end
    end
  end

  // AND-OR mux over the words
  always_comb begin
    sel_vec_t sel_column;
    arr_vec_t arr_column;
    for (int b = 0; b < APB_DATA_W; b++) begin
      for (int i = 0; i < SEL_NUM; i++) sel_column[i] = sel_word[i][b];
      for (int i = 0; i < ARR_NUM; i++) arr_column[i] = arr_word[i][b];
      read_value[b] = ((read_match.sel & sel_column) != '0) || ((read_match.arr & arr_column) != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      rdata_q <= apb.pwrite ? '0 : read_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slverr_q <= 1'b0;
    end else if (capture) begin
      slverr_q <= (setup_hit.sel == SEL_NONE) && (setup_hit.arr == ARR_NONE);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    apb.pready       = ready;
    apb.prdata       = slverr_q ? '0 : rdata_q;
    apb.pslverr      = apb.psel && apb.penable && ready && slverr_q;

    ctx.open         = ctx_open_q;
    ctx.valid        = ctx_valid_q;
    ctx.cfg          = cfg_q;

    ring.enable      = enable_q;
    ring.carrier_cap = carrier_cap_q;
    ring.prod        = ring_prod_q;
    ring.ring_reset  = ring_reset;
    ring.abort_req   = abort_req_q;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      ring.base[c]     = {ring_base_q[c], RING_BASE_LSB'(0)};
      ring.size_log[c] = ring_size_q[c];
    end

    res.enable     = enable_q;
    res.base       = {res_base_q, RES_BASE_LSB'(0)};
    res.pay_base   = {pay_base_q, PAY_BASE_LSB'(0)};
    res.size_log   = res_size_q;
    res.cons       = res_cons_q;
    res.ring_reset = res_ring_reset_q;
    res.coal_count = coal_count_q;
    res.coal_timer = coal_timer_q;

    irq            = irq_q;
  end

  // PSTRB and PPROT unused, full-word writes
  logic unused_apb;
  assign unused_apb = ^{apb.pstrb, apb.pprot};

endmodule
