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
  localparam int LO_DEPTH = 1024;
  localparam int LO_ADDR_W = $clog2(LO_DEPTH);
  localparam int HI_DEPTH = BIL_DEPTH - LO_DEPTH;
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
    ST_DRAIN  = 3'd4
  } state_e;

  state_e                   state;

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // Cells past E_r are the last in row order: h whole rows at the tip and the last r cells of
  // the row above them.
  logic   [NULL_ROWS_W-1:0] null_rows;
  logic   [ BIL_NULL_W-1:0] null_part;
  logic   [NULL_ROWS_W-1:0] null_rows_calc;
  logic   [ BIL_NULL_W-1:0] null_tip;
  addr_t  [      BANKS-1:0] bank_total;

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

  always_ff @(posedge clk) begin
    if (state == ST_SETUP) begin
      null_rows <= null_rows_calc;
      null_part <= nulls - null_tip;
      for (int d = 0; d < BANKS; d++) begin
        bank_total[d] <= prefix_sum((BIL_T_W + 1)'(rows) + (BIL_T_W + 1)'(7 - d));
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

  logic  [ BANKS-1:0]             write_en;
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
      write_en <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        write_en[b] <= fill_step && !abort && (tri_t'(BANK_W'(BANK_W'(b) - fill_rot)) < fill_valid);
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
        ST_FILL:   if (fill_step && fill_end) state <= ST_DRAIN;
        ST_DRAIN:  if (drain_end) state <= ST_IDLE;
        default:   state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column         <= '0;
      cell_row       <= '0;
      column_left    <= '0;
      column_filled  <= '0;
      fill_count     <= '0;
      drain_row      <= '0;
      drain_col      <= '0;
      drain_row_len  <= '0;
      drain_row_left <= '0;
      drain_left     <= '0;
    end else if (state == ST_SETUP) begin
      column         <= '0;
      cell_row       <= '0;
      column_left    <= rows;
      column_filled  <= '0;
      fill_count     <= '0;
      drain_row      <= '0;
      drain_col      <= '0;
      drain_row_len  <= rows;
      drain_row_left <= rows;
      drain_left     <= e;
    end else if (state == ST_COLUMN) begin
      column_filled <= column_cells('0);
    end else if (fill_step) begin
      for (int b = 0; b < BANKS; b++) begin
        if (tri_t'(BANK_W'(BANK_W'(b) - fill_rot)) < fill_group) begin
          fill_count[b] <= fill_count[b] + 1'b1;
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

  logic [BANKS-1:0][LLR_CH_W-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                 ram_en;
    logic                 ram_we;
    addr_t                ram_addr;
    logic                 hi_sel;
    logic                 hi_read;
    logic  [LLR_CH_W-1:0] lo_rdata;
    logic  [LLR_CH_W-1:0] hi_rdata;

    assign ram_we   = write_en[b];
    assign ram_en   = write_en[b] || read_en[b];
    assign ram_addr = write_en[b] ? write_addr[b] : read_addr[b];
    assign hi_sel   = ram_addr >= addr_t'(LO_DEPTH);

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) hi_read <= hi_sel;
    end

    // The first 1,024 cells of a bank go to a macro and the last 64 to flops
    ksc_ram_sp #(
        .DEPTH(LO_DEPTH),
        .WIDTH(LLR_CH_W)
    ) u_lo (
        .clk  (clk),
        .en   (ram_en && !hi_sel),
        .we   (ram_we),
        .addr (LO_ADDR_W'(ram_addr)),
        .wdata(fill_data[write_lane[b]]),
        .rdata(lo_rdata)
    );

    ksc_ram_sp #(
        .DEPTH(HI_DEPTH),
        .WIDTH(LLR_CH_W)
    ) u_hi (
        .clk  (clk),
        .en   (ram_en && hi_sel),
        .we   (ram_we),
        .addr (HI_ADDR_W'(ram_addr)),
        .wdata(fill_data[write_lane[b]]),
        .rdata(hi_rdata)
    );

    assign bank_rdata[b] = hi_read ? hi_rdata : lo_rdata;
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
