// ----------------------------------------------------------------------------
// ksc_pkg.sv : shared widths, fields, formats and codes
// ----------------------------------------------------------------------------

package ksc_pkg;

  // ==========================================================================
  // Block dimensions
  // ==========================================================================

  localparam int LIST_SIZE = 8;
  localparam int LIST_MAX = 16;
  localparam int PASS_PATHS = 8;
  localparam int PATH_W = 4;
  localparam int NUM_CARRIERS = 8;
  localparam int CARRIER_W = 3;
  localparam int NUM_CTX = 2;
  localparam int CTX_W = 1;
  localparam int NUM_RNTI = 16;
  localparam int RNTI_IDX_W = 4;
  localparam int RNTI_W = 16;
  localparam int TABLE_DEPTH = 64;
  localparam int GROUP_W = 6;
  localparam int CARRIER_CAP_MAX = 8;
  localparam int CAP_W = 4;
  localparam int MAX_CORES = 2;
  localparam int CORE_W = 1;

  // ==========================================================================
  // Code parameters
  // ==========================================================================

  localparam int N_MAX = 1024;
  localparam int N_LOG_MAX = 10;
  localparam int N_DCI_MAX = 512;
  localparam int N_LOG_DCI_MAX = 9;
  localparam int N_LOG_MIN = 5;
  localparam int N_LOG_W = 4;
  localparam int POS_W = 10;
  localparam int A_MIN = 12;
  localparam int A_MAX = 140;
  localparam int A_W = 8;
  localparam int K_MAX = 164;
  localparam int K_W = 10;
  localparam int CRC_W = 24;
  localparam int CRC_UNMASKED = 8;
  localparam int CRC_IDX_W = 5;
  localparam int CCE_LLRS = 108;
  localparam int AL_LOG_MAX = 4;
  localparam int AL_LOG_W = 3;
  localparam int E_MAX = 1728;
  localparam int E_W = 11;
  localparam int UCI_A_MIN = 12;
  localparam int UCI_A_MAX = 1706;
  localparam int UCI_A_W = 11;
  localparam int UCI_A_PC_MAX = 19;
  localparam int UCI_K_MAX = 1023;
  localparam int UCI_E_MAX = 16384;
  localparam int UCI_E_W = 15;
  localparam int UCI_ER_MAX = 8192;
  localparam int UCI_ER_W = 14;
  localparam int UCI_PC_BITS = 3;
  localparam int UCI_PC_WM_LIMIT = 192;
  localparam int CRC6_W = 6;
  localparam int CRC11_W = 11;
  localparam int PBCH_A = 32;
  localparam int PBCH_K = 56;
  localparam int PBCH_E = 864;

  // ==========================================================================
  // Fixed point
  // ==========================================================================

  localparam int LLR_CH_W = 6;
  localparam int LLR_CH_MAX = 31;
  localparam int LLR_W = 8;
  localparam int LLR_MAX = 127;
  localparam int METRIC_W = 11;
  localparam int METRIC_MAX = 2047;
  localparam int METRIC_ABS_W = 16;

  typedef logic signed [LLR_CH_W-1:0] llr_ch_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [METRIC_ABS_W-1:0] metric_abs_t;

  // ==========================================================================
  // Soft-bit buffer geometry
  // ==========================================================================

  localparam int LANES = 16;
  localparam int ROW_W = LANES * LLR_CH_W;
  localparam int BANK_CCES = 512;
  localparam int BANK_ROWS = BANK_CCES * CCE_LLRS / LANES;
  localparam int ROW_ADDR_W = 12;
  localparam int REGION_UNIT_CCES = 4;
  localparam int REGION_UNIT_ROWS = REGION_UNIT_CCES * CCE_LLRS / LANES;
  localparam int REGION_BASE_W = 7;
  localparam int CCE_W = 9;
  localparam int CCE_CNT_W = 10;

  // ==========================================================================
  // Bus widths
  // ==========================================================================

  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_RESP_W = 2;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;
  localparam int AXIS_DATA_W = LANES * 8;
  localparam int AXIS_KEEP_W = LANES;
  localparam int AXIS_USER_W = 12;

  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;

  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_16B = 3'd4;

  localparam int DESC_BURST_MAX = 8;
  localparam int DESC_BURSTS_OUT = 4;
  localparam int REC_WRITES_OUT = 4;

  // Stream TUSER fields
  localparam int TUSER_CARRIER_LSB = 0;
  localparam int TUSER_SLOT_LSB = 3;
  localparam int TUSER_FIRST_BIT = 11;

  // ==========================================================================
  // Rings and indices
  // ==========================================================================

  localparam int RING_LOG_MAX = 12;
  localparam int RING_LOG_W = 4;
  localparam int RING_IDX_W = 16;
  localparam int DESC_BYTES = 16;
  localparam int REC_BYTES = 32;
  localparam int SLOT_W = 8;
  localparam int CAND_ID_W = 32;
  localparam int DEADLINE_W = 24;
  localparam int COAL_COUNT_W = 8;
  localparam int COAL_TIMER_W = 24;
  localparam int CNT_W = 32;

  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  // ==========================================================================
  // Descriptor (16 bytes, one AXI beat, byte 0 in bits 7:0)
  // ==========================================================================

  localparam int DTYPE_W = 2;

  typedef enum logic [DTYPE_W-1:0] {
    DESC_DCI  = 2'd0,
    DESC_PBCH = 2'd1,
    DESC_UCI  = 2'd2
  } desc_type_e;

  localparam int DESC_CAND_ID_LSB = 0;
  localparam int DESC_SLOT_LSB = 32;
  localparam int DESC_CARRIER_LSB = 40;
  localparam int DESC_TYPE_LSB = 44;
  localparam int DESC_A_LSB = 48;
  localparam int DESC_AL_LSB = 56;
  localparam int DESC_CCE_LSB = 64;
  localparam int DESC_RNTI_MASK_LSB = 80;
  localparam int DESC_CELL_ID_LSB = 96;
  localparam int DESC_LMAX_LSB = 108;
  localparam int DESC_LIST_LSB = 46;
  localparam int CELL_ID_W = 10;
  localparam int LMAX_W = 2;

  // List size of a descriptor, a record and a job. LIST values 2 and 3 are invalid.
  localparam int LIST_W = 2;

  typedef enum logic [LIST_W-1:0] {
    LIST_8  = 2'd0,
    LIST_16 = 2'd1
  } list_e;

  // A UCI (TYPE 2) reuses the DCI-only fields: A over the A and AL fields, the row offset in
  // units of 16 LLRs over the CCE field and E_UCI over the RNTI mask
  localparam int DESC_UCI_A_LSB = 48;
  localparam int DESC_UCI_ROW_LSB = 64;
  localparam int DESC_UCI_E_LSB = 80;
  localparam int UCI_ROW_W = 12;
  localparam int UCI_OFFSET_W = 16;

  typedef struct packed {
    logic [CAND_ID_W-1:0] cand_id;
    logic [SLOT_W-1:0]    slot;
    logic [CARRIER_W-1:0] carrier;
    logic [DTYPE_W-1:0]   dtype;
    logic [A_W-1:0]       a;
    logic [AL_LOG_W-1:0]  al_log;
    logic [CCE_W-1:0]     cce;
    logic [NUM_RNTI-1:0]  rnti_mask;
    logic [CELL_ID_W-1:0] cell_id;
    logic [LMAX_W-1:0]    lmax;
    logic [LIST_W-1:0]    list;
    logic [UCI_A_W-1:0]   uci_a;
    logic [UCI_ROW_W-1:0] uci_row;
    logic [UCI_E_W-1:0]   uci_e;
  } desc_t;

  function automatic desc_t desc_unpack(input logic [AXI_DATA_W-1:0] beat);
    desc_t d;
    d.cand_id   = beat[DESC_CAND_ID_LSB+:CAND_ID_W];
    d.slot      = beat[DESC_SLOT_LSB+:SLOT_W];
    d.carrier   = beat[DESC_CARRIER_LSB+:CARRIER_W];
    d.dtype     = beat[DESC_TYPE_LSB+:DTYPE_W];
    d.a         = beat[DESC_A_LSB+:A_W];
    d.al_log    = beat[DESC_AL_LSB+:AL_LOG_W];
    d.cce       = beat[DESC_CCE_LSB+:CCE_W];
    d.rnti_mask = beat[DESC_RNTI_MASK_LSB+:NUM_RNTI];
    d.cell_id   = beat[DESC_CELL_ID_LSB+:CELL_ID_W];
    d.lmax      = beat[DESC_LMAX_LSB+:LMAX_W];
    d.list      = beat[DESC_LIST_LSB+:LIST_W];
    d.uci_a     = beat[DESC_UCI_A_LSB+:UCI_A_W];
    d.uci_row   = beat[DESC_UCI_ROW_LSB+:UCI_ROW_W];
    d.uci_e     = beat[DESC_UCI_E_LSB+:UCI_E_W];
    return d;
  endfunction

  // ==========================================================================
  // Result codes
  // ==========================================================================

  localparam int RES_CODE_W = 5;

  typedef enum logic [RES_CODE_W-1:0] {
    RES_NONE           = 5'h00,
    RES_DCI_FOUND      = 5'h01,
    RES_NO_DCI         = 5'h02,
    RES_CRC_EARLY_STOP = 5'h03,
    RES_GATE_REJECT    = 5'h04,
    RES_MIB_FOUND      = 5'h05,
    RES_MIB_CRC_FAIL   = 5'h06,
    RES_DEADLINE       = 5'h08,
    RES_UNDERRUN       = 5'h09,
    RES_ABORTED        = 5'h0A,
    RES_TRUNCATED      = 5'h0B,
    RES_BUS_ERROR      = 5'h0C,
    RES_BAD_DESCRIPTOR = 5'h0D,
    RES_STALE_SLOT     = 5'h0E,
    RES_UNSUPPORTED    = 5'h0F,
    RES_UCI_FOUND      = 5'h10,
    RES_UCI_CRC_FAIL   = 5'h11,
    RES_PAY_ERROR      = 5'h12
  } result_e;

  // ==========================================================================
  // Record (32 bytes, two AXI beats, byte 0 in bits 7:0 of the first)
  // ==========================================================================

  localparam int REC_CAND_ID_LSB = 0;
  localparam int REC_SEQ_LSB = 32;
  localparam int REC_CODE_LSB = 48;
  localparam int REC_CARRIER_LSB = 53;
  localparam int REC_RNTI_IDX_LSB = 56;
  localparam int REC_LIST_LSB = 60;
  localparam int REC_PHASE_BIT = 63;
  localparam int REC_RING_IDX_LSB = 64;
  localparam int REC_SLOT_LSB = 80;
  localparam int REC_A_LSB = 88;
  localparam int REC_METRIC_LSB = 96;
  localparam int REC_PAYLOAD_HI_LSB = 112;
  localparam int REC_PAYLOAD_LO_LSB = 128;
  localparam int REC_PAYLOAD_LO_W = 128;
  localparam int REC_PAYLOAD_HI_W = A_MAX - REC_PAYLOAD_LO_W;
  localparam int REC_UCI_A_HI_LSB = 124;
  localparam int REC_UCI_A_HI_W = UCI_A_W - A_W;
  localparam int SEQ_W = 16;
  localparam int PAY_SLOT_BYTES = 256;

  // Record content for the writer. For a UCI (uci set) the writer takes pay_streams payload
  // streams of core pay_core from its payload buffer, one per segment that was decoded, writes
  // the joined payload into the slot first when pay_write is set (A > 140 and every segment
  // decoded) and fills payload with a_0 .. a_139 of the joined bits. two_segments gives C.
  typedef struct packed {
    logic [CAND_ID_W-1:0]    cand_id;
    logic [RING_IDX_W-1:0]   ring_idx;
    logic [CARRIER_W-1:0]    carrier;
    logic [SLOT_W-1:0]       slot;
    logic [RES_CODE_W-1:0]   code;
    logic [RNTI_IDX_W-1:0]   rnti_idx;
    logic [LIST_W-1:0]       list;
    logic [METRIC_ABS_W-1:0] metric;
    logic [UCI_A_W-1:0]      a;
    logic [A_MAX-1:0]        payload;
    logic                    uci;
    logic                    two_segments;
    logic [CORE_W-1:0]       pay_core;
    logic [1:0]              pay_streams;
    logic                    pay_write;
  } rec_t;

  // The payload-stream fields of a UCI record steer the writer and are not part of the record
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [2*AXI_DATA_W-1:0] rec_pack(input rec_t r, input logic [SEQ_W-1:0] seq,
                                                       input logic phase);
    logic [2*AXI_DATA_W-1:0] bits;
    bits                                       = '0;
    bits[REC_CAND_ID_LSB+:CAND_ID_W]           = r.cand_id;
    bits[REC_SEQ_LSB+:SEQ_W]                   = seq;
    bits[REC_CODE_LSB+:RES_CODE_W]             = r.code;
    bits[REC_CARRIER_LSB+:CARRIER_W]           = r.carrier;
    bits[REC_RNTI_IDX_LSB+:RNTI_IDX_W]         = r.rnti_idx;
    bits[REC_LIST_LSB+:LIST_W]                 = r.list;
    bits[REC_PHASE_BIT]                        = phase;
    bits[REC_RING_IDX_LSB+:RING_IDX_W]         = r.ring_idx;
    bits[REC_SLOT_LSB+:SLOT_W]                 = r.slot;
    bits[REC_A_LSB+:A_W]                       = r.a[A_W-1:0];
    bits[REC_UCI_A_HI_LSB+:REC_UCI_A_HI_W]     = r.a[A_W+:REC_UCI_A_HI_W];
    bits[REC_METRIC_LSB+:METRIC_ABS_W]         = r.metric;
    bits[REC_PAYLOAD_HI_LSB+:REC_PAYLOAD_HI_W] = r.payload[REC_PAYLOAD_LO_W+:REC_PAYLOAD_HI_W];
    bits[REC_PAYLOAD_LO_LSB+:REC_PAYLOAD_LO_W] = r.payload[REC_PAYLOAD_LO_W-1:0];
    return bits;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CARRIER_CAP = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_DONE = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT_DONE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_PROD_OVF = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_RES_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_RES_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_RES_SIZE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_RES_PROD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RES_CONS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_COAL_COUNT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_COAL_TIMER = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_PAY_BASE_LO = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_PAY_BASE_HI = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE = 12'h100;
  localparam int REG_RING_STRIDE = 'h20;
  localparam logic [APB_ADDR_W-1:0] RING_BASE_LO = 12'h000;
  localparam logic [APB_ADDR_W-1:0] RING_BASE_HI = 12'h004;
  localparam logic [APB_ADDR_W-1:0] RING_SIZE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] RING_PROD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] RING_CONS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_NUM = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_CTRL = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 12'h214;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_STATUS = 12'h218;
  localparam logic [APB_ADDR_W-1:0] REG_REGION = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_DEADLINE = 12'h260;
  localparam logic [APB_ADDR_W-1:0] REG_RNTI = 12'h280;
  localparam logic [APB_ADDR_W-1:0] REG_CNT = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_AL = 12'h2C0;
  localparam int REG_GATE_AL_STRIDE = 'h8;

  // ID fields, release 1.2
  localparam int ID_MINOR_LSB = 0;
  localparam int ID_MAJOR_LSB = 4;
  localparam int ID_BLOCK_LSB = 8;
  localparam int ID_RELEASE_W = 4;
  localparam int ID_BLOCK_W = 24;
  localparam logic [ID_BLOCK_W-1:0] ID_BLOCK = 24'h4B_534C;
  localparam logic [ID_RELEASE_W-1:0] ID_MAJOR = 4'd1;
  localparam logic [ID_RELEASE_W-1:0] ID_MINOR = 4'd2;

  // CTRL
  localparam int CTRL_ENABLE_BIT = 0;

  // STATUS
  localparam int STATUS_IDLE_BIT = 0;
  localparam int STATUS_RES_FULL_BIT = 1;
  localparam int STATUS_CTX_OPEN_LSB = 2;
  localparam int STATUS_ABORT_PEND_LSB = 8;

  // IRQ_STATUS / IRQ_ENABLE
  localparam int IRQ_RESULT_BIT = 0;
  localparam int IRQ_SLOT_DONE_BIT = 1;
  localparam int IRQ_ABORT_DONE_BIT = 2;
  localparam int IRQ_ERROR_BIT = 3;
  localparam int IRQ_W = 4;

  // ERR_STATUS
  typedef enum int {
    ERR_REC_WRITE      = 0,
    ERR_COMMIT_REJECT  = 1,
    ERR_PROD_OVERFLOW  = 2,
    ERR_STREAM_DROP    = 3,
    ERR_STREAM_OVERRUN = 4,
    ERR_STREAM_TRUNC   = 5,
    ERR_DESC_BUS       = 6,
    ERR_DESC_INVALID   = 7,
    ERR_SIZE_IGNORED   = 8
  } err_bit_e;
  localparam int ERR_W = 9;

  // SLOT_CTRL
  localparam int SLOT_CTRL_ET_BIT = 0;
  localparam int SLOT_CTRL_GATE_BIT = 1;

  // REGION[c]
  localparam int REGION_BASE_LSB = 0;
  localparam int REGION_SIZE_LSB = 16;

  // Counters in address order
  typedef enum int {
    CNT_DESC    = 0,
    CNT_DECODE  = 1,
    CNT_RECORD  = 2,
    CNT_DCI     = 3,
    CNT_EARLY   = 4,
    CNT_GATE    = 5,
    CNT_ERRCODE = 6,
    CNT_DROPPED = 7
  } cnt_e;
  localparam int NUM_CNT = 8;

  // Reset values
  localparam logic [CAP_W-1:0] CARRIER_CAP_RESET = 4'd8;

  // Gate settings per aggregation level
  localparam int GATE_AL_NUM = AL_LOG_MAX + 1;
  localparam int GATE_BASE_W = 16;
  localparam int GATE_AL_SLOPE_W = 16;
  localparam int GATE_CURVE_W = 16;
  localparam int GATE_ORIGIN_W = 9;

  typedef struct packed {
    logic [GATE_ORIGIN_W-1:0]   origin;
    logic [GATE_CURVE_W-1:0]    curve;
    logic [GATE_AL_SLOPE_W-1:0] slope;
    logic [GATE_BASE_W-1:0]     base;
  } gate_al_cfg_t;

  // Tuned defaults, index a = log2(AL)
  localparam gate_al_cfg_t [GATE_AL_NUM-1:0] GATE_AL_RESET = '{
      '{origin: 9'd312, curve: 16'd7168, slope: 16'd1024, base: 16'd8080},
      '{origin: 9'd328, curve: 16'd9216, slope: 16'd1024, base: 16'd8388},
      '{origin: 9'd232, curve: 16'd8192, slope: 16'd512, base: 16'd6287},
      '{origin: 9'd48, curve: 16'd12288, slope: 16'd2048, base: 16'd1632},
      '{origin: 9'd8, curve: 16'd33792, slope: 16'd768, base: 16'd1113}
  };

  // ==========================================================================
  // Slot context
  // ==========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0]                          slot;
    logic                                       et_en;
    logic                                       gate_en;
    gate_al_cfg_t [GATE_AL_NUM-1:0]             gate_al;
    logic [NUM_CARRIERS-1:0][REGION_BASE_W-1:0] region_base;
    logic [NUM_CARRIERS-1:0][CCE_CNT_W-1:0]     region_size;
    logic [NUM_CARRIERS-1:0][DEADLINE_W-1:0]    deadline;
    logic [NUM_RNTI-1:0][RNTI_W-1:0]            rnti;
  } ctx_cfg_t;

  // ==========================================================================
  // Decoder core
  // ==========================================================================

  typedef enum logic [2:0] {
    NODE_SPLIT = 3'd0,
    NODE_RATE0 = 3'd1,
    NODE_RATE1 = 3'd2,
    NODE_REP   = 3'd3,
    NODE_SPC   = 3'd4,
    NODE_PC    = 3'd5
  } node_e;

  localparam int REP_MAX = 32;
  localparam int RATE1_MAX = 8;
  localparam int SPC_MAX = 8;

  // Code-table write kinds
  typedef enum logic [1:0] {
    CODE_PARAM  = 2'd0,
    CODE_FROZEN = 2'd1,
    CODE_INFO   = 2'd2,
    CODE_PC     = 2'd3
  } code_kind_e;

  localparam int CODE_DATA_W = 128;
  localparam int CODE_ADDR_W = 8;
  localparam int CODE_FROZEN_WORDS = N_MAX / CODE_DATA_W;
  localparam int INFO_PER_WORD = 3;
  localparam int INFO_WORDS = (K_MAX + INFO_PER_WORD - 1) / INFO_PER_WORD;

  // One decoded bit's role. index is the bit's position in c_0 .. c_(K-1), which for a payload
  // bit is its payload index. value is a payload bit's CRC column or a CRC bit's index j.
  typedef struct packed {
    logic             is_crc;
    logic [K_W-1:0]   index;
    logic [CRC_W-1:0] value;
  } info_entry_t;

  localparam int INFO_ENTRY_W = $bits(info_entry_t);

  // Decode parameters (CODE_PARAM word). For UCI, k counts payload and CRC bits without the
  // parity-check bits, a and rnti_mask are zero and crc11 selects CRC11 over CRC6.
  typedef struct packed {
    logic                list16;
    logic                uci;
    logic                crc11;
    logic [AL_LOG_W-1:0] al_log;
    logic [GROUP_W-1:0]  group;
    logic [DTYPE_W-1:0]  dtype;
    logic [CTX_W-1:0]    ctx;
    logic [N_LOG_W-1:0]  n_log;
    logic [K_W-1:0]      k;
    logic [A_W-1:0]      a;
    logic [NUM_RNTI-1:0] rnti_mask;
    logic [CRC_W-1:0]    crc_seed;
  } code_param_t;

  // Core outcome of one decode
  typedef enum logic [2:0] {
    DEC_DONE      = 3'd0,
    DEC_EARLY     = 3'd1,
    DEC_GATE      = 3'd2,
    DEC_CANCELLED = 3'd3
  } dec_status_e;

  localparam int DEC_CYCLE_W = 16;

  typedef struct packed {
    logic                    found;
    logic [PATH_W-1:0]       path;
    logic [METRIC_ABS_W-1:0] metric;
  } rnti_result_t;

  localparam int CHAN_ROW_LLRS = 8;
  localparam int CHAN_ROW_W = 7;

  // ==========================================================================
  // Code length and rate-matching mode (TS 38.212 section 5.3.1, 5.4.1)
  // ==========================================================================

  localparam int CODE_SELECT_W = UCI_ER_W + 4;

  // ceil(log2(value)) for value >= 2
  function automatic logic [N_LOG_W-1:0] code_ceil_log2(input logic [CODE_SELECT_W-1:0] value);
    logic [N_LOG_W-1:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < CODE_SELECT_W - 1; bit_index++) begin
      if ((CODE_SELECT_W'(1) << bit_index) < value) begin
        result = N_LOG_W'(bit_index + 1);
      end
    end
    return result;
  endfunction

  // N in two steps, the E terms and then the K terms, so that a pipeline can form the E terms a
  // cycle ahead. e_log is ceil(log2(E)) and e_near is 8E <= 9 x 2^(e_log - 1).
  function automatic logic [N_LOG_W-1:0] code_e_log(input logic [UCI_ER_W-1:0] e);
    return code_ceil_log2(CODE_SELECT_W'(e));
  endfunction

  function automatic logic code_e_near(input logic [UCI_ER_W-1:0] e,
                                       input logic [N_LOG_W-1:0] e_log);
    return CODE_SELECT_W'(8) * CODE_SELECT_W'(e) <=
        CODE_SELECT_W'(9) * (CODE_SELECT_W'(1) << (e_log - 1'b1));
  endfunction

  function automatic logic [N_LOG_W-1:0] code_n_log_split(
      input logic [K_W-1:0] k, input logic [UCI_ER_W-1:0] e, input logic [N_LOG_W-1:0] e_log,
      input logic e_near, input logic long_code);
    logic [N_LOG_W-1:0] n1;
    logic [N_LOG_W-1:0] n2;
    logic [N_LOG_W-1:0] n;
    logic [N_LOG_W-1:0] n_max;
    n1 = e_log;
    if (e_near && (CODE_SELECT_W'(16) * CODE_SELECT_W'(k) < CODE_SELECT_W'(9) * CODE_SELECT_W'(e))) begin
      n1 = n1 - 1'b1;
    end
    n2    = code_ceil_log2(CODE_SELECT_W'(8) * CODE_SELECT_W'(k));
    n_max = long_code ? N_LOG_W'(N_LOG_MAX) : N_LOG_W'(N_LOG_DCI_MAX);
    n     = (n1 < n2) ? n1 : n2;
    if (n > n_max) n = n_max;
    if (n < N_LOG_W'(N_LOG_MIN)) n = N_LOG_W'(N_LOG_MIN);
    return n;
  endfunction

  // n_max is 10 for a UCI segment (long_code) and 9 for DCI and PBCH
  function automatic logic [N_LOG_W-1:0] code_n_log(
      input logic [K_W-1:0] k, input logic [UCI_ER_W-1:0] e, input logic long_code);
    return code_n_log_split(k, e, code_e_log(e), code_e_near(e, code_e_log(e)), long_code);
  endfunction

  // Puncturing (1) or shortening (0), meaningful only when E < N
  function automatic logic code_puncture(input logic [K_W-1:0] k, input logic [UCI_ER_W-1:0] e);
    return CODE_SELECT_W'(16) * CODE_SELECT_W'(k) <= CODE_SELECT_W'(7) * CODE_SELECT_W'(e);
  endfunction

endpackage
