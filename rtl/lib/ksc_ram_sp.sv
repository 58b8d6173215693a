// ----------------------------------------------------------------------------
// ksc_ram_sp.sv : single-port RAM wrapper
// ----------------------------------------------------------------------------

// rdata is valid in the cycle after a read and undefined otherwise.
module ksc_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ==========================================================================
  // Mapping
  // ==========================================================================

  localparam int FLOP_MAX_BITS = 4096;
  localparam int MACRO_WORDS = 256;
  localparam int MACRO_BITS = 32;
  localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);

  localparam int COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int TILES = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int TILE_W = (TILES > 1) ? $clog2(TILES) : 1;
  localparam int WIDE_W = COLS * MACRO_BITS;

  // Every address value must select a word, so an address can never run past the array.
  if (DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("ksc_ram_sp: DEPTH %0d is not a power of two", DEPTH);
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    // ========================================================================
    // Macro tiles
    // ========================================================================

    logic [      WIDE_W-1:0]             wdata_wide;
    logic [       TILES-1:0]             tile_en;
    logic [MACRO_ADDR_W-1:0]             macro_addr;
    logic [       TILES-1:0][WIDE_W-1:0] tile_rdata;
    logic [      TILE_W-1:0]             tile;

    assign wdata_wide = WIDE_W'(wdata);

    if (TILES > 1) begin : g_tile_addr
      logic [TILE_W-1:0] rd_tile_q;

      assign tile       = addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr[MACRO_ADDR_W-1:0];

      always_ff @(posedge clk) begin
        if (en && !we) begin
          rd_tile_q <= tile;
        end
      end

      assign rdata = tile_rdata[rd_tile_q][WIDTH-1:0];
    end else begin : g_one_tile
      assign tile       = '0;
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign rdata      = tile_rdata[0][WIDTH-1:0];
    end

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      assign tile_en[t] = en && (tile == TILE_W'(t));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (tile_en[t]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_BITS+:MACRO_BITS]),
            .rd_out (tile_rdata[t][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

  end

endmodule
