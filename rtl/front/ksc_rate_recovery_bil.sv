// ----------------------------------------------------------------------------
// ksc_rate_recovery_bil.sv : coded-bit deinterleaver of UCI segments
// ----------------------------------------------------------------------------

module ksc_rate_recovery_bil
  import ksc_pkg::*;
  import ksc_rate_recovery_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      abort,
    input  logic    [    E_CNT_W-1:0] e,
    input  logic    [    BIL_T_W-1:0] rows,
    input  logic    [ BIL_NULL_W-1:0] nulls,
    output logic    [GROUP_CNT_W-1:0] fill_want,
    input  logic                      fill_grant,
    input  llr_ch_t [ GROUP_LLRS-1:0] fill_data,
    output logic                      busy,
    output logic                      out_valid,
    output logic    [GROUP_CNT_W-1:0] out_count,
    output llr_ch_t [ GROUP_LLRS-1:0] out_data,
    output logic                      out_first,
    output logic                      out_last
);

  localparam int BANKS = STAGE_BANKS;
  localparam int BANK_W = STAGE_BANK_W;
  localparam int WORD_CELLS = 4;
  localparam int WORD_SLOT_W = $clog2(WORD_CELLS);
  localparam int WORD_W = WORD_CELLS * LLR_CH_W;
  localparam int WORD_ADDR_W = BIL_ADDR_W - WORD_SLOT_W;
  localparam int LO_DEPTH = 256;
  localparam int LO_ADDR_W = $clog2(LO_DEPTH);
  localparam int HI_DEPTH = BIL_DEPTH / WORD_CELLS - LO_DEPTH;
  localparam int HI_ADDR_W = $clog2(HI_DEPTH);
  localparam int NULL_ROWS_MAX = 15;
  localparam int NULL_ROWS_W = 4;
  localparam int Q_W = 5;

  typedef logic [BIL_ADDR_W-1:0] addr_t;
  typedef logic [BIL_T_W-1:0] tri_t;

  // Bank-b cells of the full triangle ahead of column j, S(T + c) - S(T - j + c), with
  // S(U) = sum of floor(u/8) for u = 0 .. U and c = 7 - ((T - 1 - b) mod 8)
  function automatic addr_t prefix_sum(input logic [BIL_T_W:0] value);
    logic [Q_W-1:0] quotient;
    logic [    2:0] remainder;
    quotient  = Q_W'(value >> 3);
    remainder = value[2:0];
    return BIL_ADDR_W'(quotient) * (BIL_ADDR_W'({quotient, 2'b00}) + BIL_ADDR_W'(remainder) -
                                    BIL_ADDR_W'(3));
  endfunction

  function automatic tri_t min_group(input tri_t left);
    return (left > tri_t'(GROUP_LLRS)) ? tri_t'(GROUP_LLRS) : left;
  endfunction

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SETUP  = 3'd1,
    ST_COLUMN = 3'd2,
    ST_FILL   = 3'd3,
    ST_WAIT   = 3'd4,
    ST_FLUSH  = 3'd5,
    ST_DRAIN  = 3'd6
  } state_e;

  state_e                   state;

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // Cells past E_r are the last in row order: h whole rows at the tip and the last r cells of
  // the row above them.
  logic   [NULL_ROWS_W-1:0]            null_rows;
  logic   [ BIL_NULL_W-1:0]            null_part;
  logic   [NULL_ROWS_W-1:0]            null_rows_calc;
  logic   [ BIL_NULL_W-1:0]            null_tip;
  logic   [      BANKS-1:0][BIL_T_W:0] bank_rows;
  addr_t  [      BANKS-1:0]            bank_total;

  always_comb begin
    null_rows_calc = '0;
    null_tip       = '0;
    for (int h = 1; h <= NULL_ROWS_MAX; h++) begin
      if (BIL_NULL_W'(h * (h + 1) / 2) <= nulls) begin
        null_rows_calc = NULL_ROWS_W'(h);
        null_tip       = BIL_NULL_W'(h * (h + 1) / 2);
      end
    end
  end

  // The bank totals are first read in the drain, so they are formed in the column cycle from
  // per-bank copies of the row count, to keep the job's buffer select out of their multiply.
  always_ff @(posedge clk) begin
    if (state == ST_SETUP) begin
      null_rows  <= null_rows_calc;
      null_part  <= nulls - null_tip;
      for (int d = 0; d < BANKS; d++) bank_rows[d] <= {1'b0, rows} + (BIL_T_W + 1)'(7 - d);
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_COLUMN) begin
      for (int d = 0; d < BANKS; d++) begin
        bank_total[d] <= prefix_sum(bank_rows[d]);
      end
    end
  end

  // Filled cells of column j, the non-null cells at its top
  function automatic tri_t column_cells(input tri_t column);
    tri_t cells;
    cells = rows - column;
    if (tri_t'(null_rows) > column) cells = cells - (tri_t'(null_rows) - column);
    if ((null_part != '0) && (column <= tri_t'(null_rows)) &&
        (tri_t'(null_rows) + 1'b1 <= column + tri_t'(null_part))) begin
      cells = cells - 1'b1;
    end
    return cells;
  endfunction

  // ==========================================================================
  // Fill, column by column
  // ==========================================================================

  // A write group is up to 8 cells of one column, so its cells lie in 8 different banks. Cells
  // past E_r take their bank's next address without a write.
  tri_t                           column;
  tri_t                           cell_row;
  tri_t                           column_left;
  tri_t                           column_filled;
  tri_t                           fill_group;
  tri_t                           fill_valid;
  logic                           fill_step;
  logic                           fill_end;
  logic  [BANK_W-1:0]             fill_rot;
  addr_t [ BANKS-1:0]             fill_count;
  // One above fill_count, kept in step so that the grant only selects
  addr_t [ BANKS-1:0]             fill_count_next;

  logic  [ BANKS-1:0]             write_en;
  logic  [ BANKS-1:0]             write_step;
  addr_t [ BANKS-1:0]             write_addr;
  logic  [ BANKS-1:0][BANK_W-1:0] write_lane;

  always_comb begin
    fill_group = min_group(column_left - cell_row);
    if (column_filled > cell_row) begin
      fill_valid = min_group(column_filled - cell_row);
      if (fill_valid > fill_group) fill_valid = fill_group;
    end else begin
      fill_valid = '0;
    end
    fill_rot  = BANK_W'(cell_row + column);
    fill_want = (state == ST_FILL) ? GROUP_CNT_W'(fill_valid) : '0;
    fill_step = (state == ST_FILL) && ((fill_valid == '0) || fill_grant);
    fill_end  = (cell_row + fill_group == column_left) && (column + 1'b1 == rows);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_en   <= '0;
      write_step <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        write_en[b] <= fill_step && !abort && (tri_t'(BANK_W'(BANK_W'(b) - fill_rot)) < fill_valid);
        write_step[b] <= fill_step && !abort &&
                         (tri_t'(BANK_W'(BANK_W'(b) - fill_rot)) < fill_group);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      write_addr[b] <= fill_count[b];
      write_lane[b] <= BANK_W'(BANK_W'(b) - fill_rot);
    end
  end

  // ==========================================================================
  // Drain, row by row
  // ==========================================================================

  // A read group is up to 8 cells of one row. Cell (i, j) of bank (i + j) mod 8 lies at the
  // bank's cells ahead of column j plus floor(i / 8). The address takes two stages, the
  // prefix-sum argument and bank distance of each lane, then the sum.
  tri_t               drain_row;
  tri_t               drain_col;
  tri_t               drain_row_len;
  tri_t               drain_row_left;
  logic [E_CNT_W-1:0] drain_left;
  tri_t               drain_group;
  tri_t               drain_valid;
  logic               drain_step;
  logic               drain_end;

  always_comb begin
    drain_group = min_group(drain_row_left);
    drain_valid = (drain_left < E_CNT_W'(drain_group)) ? tri_t'(drain_left) : drain_group;
    drain_step  = (state == ST_DRAIN);
    drain_end   = drain_left == E_CNT_W'(drain_valid);
  end

  logic                                d0_valid;
  logic                                d0_first;
  logic                                d0_last;
  logic  [GROUP_CNT_W-1:0]             d0_count;
  logic  [     BANK_W-1:0]             d0_rot;
  logic  [ GROUP_LLRS-1:0][BANK_W-1:0] d0_distance;
  logic  [ GROUP_LLRS-1:0][ BIL_T_W:0] d0_sum_arg;
  addr_t                               d0_row_part;
  addr_t [ GROUP_LLRS-1:0]             lane_addr;

  always_ff @(posedge clk) begin
    if (drain_step) begin
      d0_first    <= drain_left == e;
      d0_last     <= drain_end;
      d0_count    <= GROUP_CNT_W'(drain_valid);
      d0_rot      <= BANK_W'(drain_row + drain_col);
      d0_row_part <= addr_t'(drain_row) >> 3;
      for (int lane = 0; lane < GROUP_LLRS; lane++) begin
        logic [BANK_W-1:0] distance;
        tri_t              cell_col;
        cell_col = drain_col + tri_t'(lane);
        distance = BANK_W'(rows - 1'b1 - drain_row - cell_col);
        d0_distance[lane] <= distance;
        d0_sum_arg[lane]  <= (BIL_T_W + 1)'(rows - cell_col) + (BIL_T_W + 1)'(3'd7 - distance);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < GROUP_LLRS; lane++) begin
      lane_addr[lane] = bank_total[d0_distance[lane]] - prefix_sum(d0_sum_arg[lane]) + d0_row_part;
    end
  end

  logic                    d1_valid;
  logic                    d1_first;
  logic                    d1_last;
  logic  [GROUP_CNT_W-1:0] d1_count;
  logic  [     BANK_W-1:0] d1_rot;
  addr_t [ GROUP_LLRS-1:0] d1_addr;
  logic                    d2_valid;
  logic                    d2_first;
  logic                    d2_last;
  logic  [GROUP_CNT_W-1:0] d2_count;
  logic  [     BANK_W-1:0] d2_rot;
  logic  [      BANKS-1:0] read_en;
  addr_t [      BANKS-1:0] read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d0_valid <= 1'b0;
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
    end else begin
      d0_valid <= drain_step && !abort;
      d1_valid <= d0_valid && !abort;
      d2_valid <= d1_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (d0_valid) begin
      d1_first <= d0_first;
      d1_last  <= d0_last;
      d1_count <= d0_count;
      d1_rot   <= d0_rot;
      d1_addr  <= lane_addr;
    end
    if (d1_valid) begin
      d2_first <= d1_first;
      d2_last  <= d1_last;
      d2_count <= d1_count;
      d2_rot   <= d1_rot;
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] lane;
      lane         = BANK_W'(BANK_W'(b) - d1_rot);
      read_en[b]   = d1_valid && (GROUP_CNT_W'(lane) < d1_count);
      read_addr[b] = d1_addr[lane];
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else if (abort) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE:   if (start) state <= ST_SETUP;
        ST_SETUP:  state <= ST_COLUMN;
        ST_COLUMN: state <= ST_FILL;
        ST_FILL:   if (fill_step && fill_end) state <= ST_WAIT;
        ST_WAIT:   state <= ST_FLUSH;
        ST_FLUSH:  state <= ST_DRAIN;
        ST_DRAIN:  if (drain_end) state <= ST_IDLE;
        default:   state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column          <= '0;
      cell_row        <= '0;
      column_left     <= '0;
      column_filled   <= '0;
      fill_count      <= '0;
      fill_count_next <= '0;
      drain_row       <= '0;
      drain_col       <= '0;
      drain_row_len   <= '0;
      drain_row_left  <= '0;
      drain_left      <= '0;
    end else if (state == ST_SETUP) begin
      column          <= '0;
      cell_row        <= '0;
      column_left     <= rows;
      column_filled   <= '0;
      fill_count      <= '0;
      fill_count_next <= {BANKS{addr_t'(1)}};
      drain_row       <= '0;
      drain_col       <= '0;
      drain_row_len   <= rows;
      drain_row_left  <= rows;
      drain_left      <= e;
    end else if (state == ST_COLUMN) begin
      column_filled <= column_cells('0);
    end else if (fill_step) begin
      for (int b = 0; b < BANKS; b++) begin
        if (tri_t'(BANK_W'(BANK_W'(b) - fill_rot)) < fill_group) begin
          fill_count[b]      <= fill_count_next[b];
          fill_count_next[b] <= fill_count_next[b] + 1'b1;
        end
      end
      if (cell_row + fill_group == column_left) begin
        column        <= column + 1'b1;
        cell_row      <= '0;
        column_left   <= column_left - 1'b1;
        column_filled <= column_cells(column + 1'b1);
      end else begin
        cell_row <= cell_row + fill_group;
      end
    end else if (drain_step) begin
      drain_left <= drain_left - E_CNT_W'(drain_valid);
      if (drain_group == drain_row_left) begin
        drain_row      <= drain_row + 1'b1;
        drain_col      <= '0;
        drain_row_len  <= drain_row_len - 1'b1;
        drain_row_left <= drain_row_len - 1'b1;
      end else begin
        drain_col      <= drain_col + drain_group;
        drain_row_left <= drain_row_left - drain_group;
      end
    end
  end

  assign busy = (state != ST_IDLE) || d0_valid || d1_valid || d2_valid || out_valid;

  // ==========================================================================
  // Scratch banks
  // ==========================================================================

  // Every bank receives its cells at consecutive addresses, so four cells are gathered into
  // one word and written when the fourth arrives, or in the flush cycle after the fill. The
  // macros have no write mask, and a word with fewer cells carries unread values.
  logic [BANKS-1:0][LLR_CH_W-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [   LLR_CH_W-1:0]               word_cell;
    logic [ WORD_CELLS-2:0][LLR_CH_W-1:0] word_cells;
    logic [WORD_SLOT_W-1:0]               write_slot;
    logic                                 word_full;
    logic                                 word_flush;
    logic                                 ram_en;
    logic                                 ram_we;
    logic [WORD_ADDR_W-1:0]               ram_addr;
    logic [     WORD_W-1:0]               ram_wdata;
    logic                                 hi_sel;
    logic                                 hi_read;
    logic [WORD_SLOT_W-1:0]               read_slot;
    logic [     WORD_W-1:0]               lo_rdata;
    logic [     WORD_W-1:0]               hi_rdata;
    logic [     WORD_W-1:0]               word_rdata;

    assign word_cell  = fill_data[write_lane[b]];
    assign write_slot = write_addr[b][WORD_SLOT_W-1:0];
    assign word_full  = write_step[b] && (write_slot == WORD_SLOT_W'(WORD_CELLS - 1));
    assign word_flush = (state == ST_FLUSH) && (fill_count[b][WORD_SLOT_W-1:0] != '0);

    always_ff @(posedge clk) begin
      if (write_en[b] && !word_full) word_cells[write_slot] <= word_cell;
    end

    assign ram_we    = word_full || word_flush;
    assign ram_en    = ram_we || read_en[b];
    assign ram_wdata = {word_full ? word_cell : LLR_CH_W'(0), word_cells};
    always_comb begin
      if (word_full) ram_addr = WORD_ADDR_W'(write_addr[b] >> WORD_SLOT_W);
      else if (word_flush) ram_addr = WORD_ADDR_W'(fill_count[b] >> WORD_SLOT_W);
      else ram_addr = WORD_ADDR_W'(read_addr[b] >> WORD_SLOT_W);
    end
    assign hi_sel = ram_addr >= WORD_ADDR_W'(LO_DEPTH);

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        hi_read   <= hi_sel;
        read_slot <= read_addr[b][WORD_SLOT_W-1:0];
      end
    end

    // Words 0 to 255 of a bank go to a macro and the last 16 to flops
    ksc_ram_sp #(
        .DEPTH(LO_DEPTH),
        .WIDTH(WORD_W)
    ) u_lo (
        .clk  (clk),
        .en   (ram_en && !hi_sel),
        .we   (ram_we),
        .addr (LO_ADDR_W'(ram_addr)),
        .wdata(ram_wdata),
        .rdata(lo_rdata)
    );

    ksc_ram_sp #(
        .DEPTH(HI_DEPTH),
        .WIDTH(WORD_W)
    ) u_hi (
        .clk  (clk),
        .en   (ram_en && hi_sel),
        .we   (ram_we),
        .addr (HI_ADDR_W'(ram_addr)),
        .wdata(ram_wdata),
        .rdata(hi_rdata)
    );

    assign word_rdata    = hi_read ? hi_rdata : lo_rdata;
    assign bank_rdata[b] = word_rdata[read_slot*LLR_CH_W+:LLR_CH_W];
  end

  // ==========================================================================
  // Output groups
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
      out_count <= '0;
    end else begin
      out_valid <= d2_valid && !abort;
      out_first <= d2_valid && d2_first && !abort;
      out_last  <= d2_valid && d2_last && !abort;
      if (d2_valid) out_count <= d2_count;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid) begin
      for (int lane = 0; lane < GROUP_LLRS; lane++) begin
        out_data[lane] <= bank_rdata[BANK_W'(d2_rot+BANK_W'(lane))];
      end
    end
  end

endmodule
