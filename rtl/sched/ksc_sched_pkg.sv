// ----------------------------------------------------------------------------
// ksc_sched_pkg.sv : scheduler-internal types and constants
// ----------------------------------------------------------------------------

package ksc_sched_pkg;
  import ksc_pkg::*;

  // ==========================================================================
  // Table geometry
  // ==========================================================================

  localparam int ENTRY_W = GROUP_W;
  localparam int HELD_W = CAP_W + 1;
  localparam int BURST_CNT_W = 3;
  localparam int BEATS_W = 4;
  localparam int REGION_ROWS_W = ROW_ADDR_W;
  localparam int END_CCE_W = CCE_CNT_W + 1;
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_CNT_W = 2;
  localparam int ABORT_SETTLE = 3;
  localparam int SETTLE_W = 2;

  // PBCH spans 8 units of 108 LLRs and checks the one implied RNTI at index 0
  localparam logic [AL_LOG_W-1:0] PBCH_AL_LOG = AL_LOG_W'(3);
  localparam logic [NUM_RNTI-1:0] PBCH_RNTI_MASK = NUM_RNTI'(1);

  // Abort span, largest ring
  localparam logic [RING_IDX_W-1:0] ABORT_SPAN = RING_IDX_W'(1 << RING_LOG_MAX);

  typedef logic [TABLE_DEPTH-1:0] entry_vec_t;
  typedef logic [ENTRY_W-1:0] entry_idx_t;
  typedef logic [NUM_CTX-1:0][NUM_CARRIERS-1:0] ctx_carrier_t;

  // One bit more than an entry index, so a core owing all 64 entries is not read as owing none
  typedef logic [ENTRY_W:0] stream_tag_t;

  // ==========================================================================
  // Entry life cycle
  // ==========================================================================

  // WAIT accepted, DISP dispatched, DONE code fixed, RET picked for hand-off
  typedef enum logic [2:0] {
    ENT_FREE = 3'd0,
    ENT_WAIT = 3'd1,
    ENT_DISP = 3'd2,
    ENT_DONE = 3'd3,
    ENT_RET  = 3'd4
  } entry_state_e;

  // ==========================================================================
  // Candidate fields kept per entry
  // ==========================================================================

  typedef struct packed {
    logic [CAND_ID_W-1:0]  cand_id;
    logic [RING_IDX_W-1:0] ring_idx;
    logic [SLOT_W-1:0]     slot;
    logic [CARRIER_W-1:0]  carrier;
    logic [CTX_W-1:0]      ctx;
    logic                  pbch;
    logic [A_W-1:0]        a;
    logic [AL_LOG_W-1:0]   al_log;
    logic [CCE_W-1:0]      cce;
    logic [NUM_RNTI-1:0]   rnti_mask;
    logic [CELL_ID_W-1:0]  cell_id;
    logic [LMAX_W-1:0]     lmax;
    logic [LIST_W-1:0]     list;
    logic                  uci;
    logic                  two_segments;
    logic [UCI_A_W-1:0]    uci_a;
    logic [UCI_ROW_W-1:0]  uci_row;
    logic [UCI_E_W-1:0]    uci_e;
  } cand_t;

  // Candidate fields that reach the record
  typedef struct packed {
    logic [CAND_ID_W-1:0]  cand_id;
    logic [RING_IDX_W-1:0] ring_idx;
    logic [SLOT_W-1:0]     slot;
    logic [CARRIER_W-1:0]  carrier;
    logic [CTX_W-1:0]      ctx;
    logic [UCI_A_W-1:0]    a;
    logic [LIST_W-1:0]     list;
  } rec_base_t;

  // Dedup key of a candidate
  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [CARRIER_W-1:0] carrier;
    logic                 pbch;
    logic                 uci;
    logic [CCE_W-1:0]     cce;
    logic [AL_LOG_W-1:0]  al_log;
    logic [A_W-1:0]       a;
    logic [LIST_W-1:0]    list;
  } group_key_t;

  // Key fields only
  // verilator lint_off UNUSEDSIGNAL
  function automatic group_key_t cand_key(input cand_t c);
    group_key_t k;
    k.ctx     = c.ctx;
    k.carrier = c.carrier;
    k.pbch    = c.pbch;
    k.uci     = c.uci;
    k.cce     = c.cce;
    k.al_log  = c.al_log;
    k.a       = c.a;
    k.list    = c.list;
    return k;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // UCI segmentation
  // ==========================================================================

  localparam int UCI_SEG_A_LIMIT = 1013;
  localparam int UCI_SEG_A_MIN = 360;
  localparam int UCI_SEG_E_MIN = 1088;
  localparam int UCI_L_SHORT = 9;
  localparam int UCI_L_LONG = 11;

  // Two segments (38.212 section 6.3.1.2.1)
  function automatic logic uci_split(input logic [UCI_A_W-1:0] a, input logic [UCI_E_W-1:0] e);
    return (a >= UCI_A_W'(UCI_SEG_A_LIMIT)) ||
        ((a >= UCI_A_W'(UCI_SEG_A_MIN)) && (e >= UCI_E_W'(UCI_SEG_E_MIN)));
  endfunction

  // Payload bits per segment, ceil(A / C)
  function automatic logic [UCI_A_W-1:0] uci_seg_a(input logic [UCI_A_W-1:0] a, input logic two);
    return two ? (a >> 1) + UCI_A_W'(a[0]) : a;
  endfunction

  // LLRs per segment, floor(E_UCI / C)
  function automatic logic [UCI_E_W-1:0] uci_seg_e(input logic [UCI_E_W-1:0] e, input logic two);
    return two ? (e >> 1) : e;
  endfunction

  // ==========================================================================
  // Region coverage
  // ==========================================================================

  // Coverage by the fill level
  function automatic logic region_covers(input logic [REGION_ROWS_W-1:0] rows, input logic complete,
                                         input logic [REGION_ROWS_W-1:0] need_rows);
    return (rows >= need_rows) || complete;
  endfunction

  // ==========================================================================
  // Cancel codes
  // ==========================================================================

  // Abort wins a tie
  function automatic result_e cancel_code(input logic abort_hit, input logic dispatched,
                                          input logic covered);
    if (abort_hit) return RES_ABORTED;
    if (dispatched || covered) return RES_DEADLINE;
    return RES_UNDERRUN;
  endfunction

  // ==========================================================================
  // Vector helpers
  // ==========================================================================

  function automatic entry_idx_t onehot_index(input entry_vec_t v);
    entry_idx_t idx;
    idx = '0;
    for (int i = 0; i < TABLE_DEPTH; i++) begin
      if (v[i]) idx |= entry_idx_t'(i);
    end
    return idx;
  endfunction

  // Lowest set bit in two levels, which keeps the carry chain of v & -v off the allocation path
  localparam int PICK_GROUP = (TABLE_DEPTH % 8 == 0) ? 8 : TABLE_DEPTH;
  localparam int PICK_GROUPS = TABLE_DEPTH / PICK_GROUP;

  function automatic entry_vec_t lowest_set(input entry_vec_t v);
    logic       [PICK_GROUPS-1:0] group_any;
    logic       [PICK_GROUPS-1:0] group_below;
    entry_vec_t                   pick;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      group_any[g]   = |v[g*PICK_GROUP+:PICK_GROUP];
      group_below[g] = 1'b0;
      for (int h = 0; h < g; h++) group_below[g] |= group_any[h];
    end
    for (int g = 0; g < PICK_GROUPS; g++) begin
      for (int i = 0; i < PICK_GROUP; i++) begin
        logic lower;
        lower = 1'b0;
        for (int k = 0; k < i; k++) lower |= v[g*PICK_GROUP+k];
        pick[g*PICK_GROUP+i] = v[g*PICK_GROUP+i] && !lower && !group_below[g];
      end
    end
    return pick;
  endfunction

endpackage
