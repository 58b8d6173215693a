// ----------------------------------------------------------------------------
// ksc_tb_types.svh : descriptors, records, contexts and candidates
// ----------------------------------------------------------------------------

// ============================================================================
// Result codes
// ============================================================================

localparam int CODE_DCI_FOUND      = 'h01;
localparam int CODE_NO_DCI         = 'h02;
localparam int CODE_CRC_EARLY_STOP = 'h03;
localparam int CODE_GATE_REJECT    = 'h04;
localparam int CODE_MIB_FOUND      = 'h05;
localparam int CODE_MIB_CRC_FAIL   = 'h06;
localparam int CODE_DEADLINE       = 'h08;
localparam int CODE_UNDERRUN       = 'h09;
localparam int CODE_ABORTED        = 'h0A;
localparam int CODE_TRUNCATED      = 'h0B;
localparam int CODE_BUS_ERROR      = 'h0C;
localparam int CODE_BAD_DESCRIPTOR = 'h0D;
localparam int CODE_STALE_SLOT     = 'h0E;
localparam int CODE_UNSUPPORTED    = 'h0F;
localparam int CODE_UCI_FOUND      = 'h10;
localparam int CODE_UCI_CRC_FAIL   = 'h11;
localparam int CODE_PAY_ERROR      = 'h12;

// Error codes of the interface specification, section 10
function automatic bit is_error_code(int code);
  return (code >= 'h08 && code <= 'h0F) || code == CODE_PAY_ERROR;
endfunction

function automatic string code_name(int code);
  case (code)
    CODE_DCI_FOUND:      return "DCI_FOUND";
    CODE_NO_DCI:         return "NO_DCI";
    CODE_CRC_EARLY_STOP: return "CRC_EARLY_STOP";
    CODE_GATE_REJECT:    return "GATE_REJECT";
    CODE_MIB_FOUND:      return "MIB_FOUND";
    CODE_MIB_CRC_FAIL:   return "MIB_CRC_FAIL";
    CODE_DEADLINE:       return "DEADLINE";
    CODE_UNDERRUN:       return "UNDERRUN";
    CODE_ABORTED:        return "ABORTED";
    CODE_TRUNCATED:      return "TRUNCATED";
    CODE_BUS_ERROR:      return "BUS_ERROR";
    CODE_BAD_DESCRIPTOR: return "BAD_DESCRIPTOR";
    CODE_STALE_SLOT:     return "STALE_SLOT";
    CODE_UNSUPPORTED:    return "UNSUPPORTED";
    CODE_UCI_FOUND:      return "UCI_FOUND";
    CODE_UCI_CRC_FAIL:   return "UCI_CRC_FAIL";
    CODE_PAY_ERROR:      return "PAY_ERROR";
    default:             return $sformatf("code 0x%02h", code);
  endcase
endfunction

function automatic string mask_names(bit [15:0] allowed);
  string text = "";
  for (int code = 0; code < 16; code++) begin
    if (allowed[code]) text = {text, (text == "") ? "" : "|", code_name(code)};
  end
  return (text == "") ? "none" : text;
endfunction

// ============================================================================
// Register offsets (interface specification, section 5)
// ============================================================================

localparam bit [11:0] A_ID          = 12'h000;
localparam bit [11:0] A_BUILD       = 12'h004;
localparam bit [11:0] A_CTRL        = 12'h008;
localparam bit [11:0] A_STATUS      = 12'h00C;
localparam bit [11:0] A_IRQ_STATUS  = 12'h010;
localparam bit [11:0] A_IRQ_ENABLE  = 12'h014;
localparam bit [11:0] A_ERR_STATUS  = 12'h018;
localparam bit [11:0] A_ERR_ADDR_LO = 12'h01C;
localparam bit [11:0] A_ERR_ADDR_HI = 12'h020;
localparam bit [11:0] A_CARRIER_CAP = 12'h024;
localparam bit [11:0] A_ABORT       = 12'h028;
localparam bit [11:0] A_SLOT_DONE   = 12'h02C;
localparam bit [11:0] A_ABORT_DONE  = 12'h030;
localparam bit [11:0] A_PROD_OVF    = 12'h034;
localparam bit [11:0] A_RES_BASE_LO = 12'h040;
localparam bit [11:0] A_RES_BASE_HI = 12'h044;
localparam bit [11:0] A_RES_SIZE    = 12'h048;
localparam bit [11:0] A_RES_PROD    = 12'h04C;
localparam bit [11:0] A_RES_CONS    = 12'h050;
localparam bit [11:0] A_COAL_COUNT  = 12'h054;
localparam bit [11:0] A_COAL_TIMER  = 12'h058;
localparam bit [11:0] A_PAY_BASE_LO = 12'h05C;
localparam bit [11:0] A_PAY_BASE_HI = 12'h060;
localparam bit [11:0] A_RING        = 12'h100;
localparam bit [11:0] A_SLOT_NUM    = 12'h200;
localparam bit [11:0] A_SLOT_CTRL   = 12'h204;
localparam bit [11:0] A_COMMIT      = 12'h214;
localparam bit [11:0] A_CTX_STATUS  = 12'h218;
localparam bit [11:0] A_REGION      = 12'h240;
localparam bit [11:0] A_DEADLINE    = 12'h260;
localparam bit [11:0] A_RNTI        = 12'h280;
localparam bit [11:0] A_GATE_AL     = 12'h2C0;
localparam bit [11:0] A_CNT         = 12'h300;

function automatic bit [11:0] ring_reg(int carrier, int offset);
  return A_RING + 12'(32 * carrier + offset);
endfunction

localparam int IRQ_RESULT     = 0;
localparam int IRQ_SLOT_DONE  = 1;
localparam int IRQ_ABORT_DONE = 2;
localparam int IRQ_ERROR      = 3;

localparam int ERRB_REC_WRITE      = 0;
localparam int ERRB_COMMIT_REJECT  = 1;
localparam int ERRB_PROD_OVERFLOW  = 2;
localparam int ERRB_STREAM_DROP    = 3;
localparam int ERRB_STREAM_OVERRUN = 4;
localparam int ERRB_STREAM_TRUNC   = 5;
localparam int ERRB_DESC_BUS       = 6;
localparam int ERRB_DESC_INVALID   = 7;
localparam int ERRB_SIZE_IGNORED   = 8;
localparam int ERR_BITS            = 9;

// ID: block 0x4B534C, release 1.2
localparam bit [31:0] ID_VALUE = 32'h4B53_4C12;

localparam int LLRS_PER_CCE  = 108;
localparam int ROWS_PER_BASE = 27;
localparam int BANK_ROWS     = 3456;
localparam int PAY_SLOT_BYTES = 256;
localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

// Event timing of the interface specification, section 8.6, in cycles after the APB access
// phase (abort), the COMMIT access phase plus DEADLINE (expiry) and the accepted beat (fill)
localparam int ABORT_EVENT_DELAY  = 2;
localparam int EXPIRY_EVENT_DELAY = 3;
localparam int FILL_DELAY         = 3;

// ============================================================================
// CRC24C of 3GPP TS 38.212 section 5.1, bit by bit
// ============================================================================

// g(x) = x^24 + x^23 + x^21 + x^20 + x^17 + x^15 + x^13 + x^12 + x^8 + x^4 + x^2 + x + 1
localparam bit [23:0] TB_CRC24C = 24'hB2B117;

// CRC of 24 ones followed by the payload, p_0 in bit 23, then the RNTI on p_8 .. p_23
function automatic bit [23:0] tb_dci_crc(const ref bit payload[], input int a, input bit [15:0] rnti);
  bit [23:0] state = '0;
  for (int i = 0; i < 24 + a; i++) begin
    bit in_bit = (i < 24) ? 1'b1 : payload[i-24];
    bit top    = state[23] ^ in_bit;
    state = {state[22:0], 1'b0};
    if (top) state ^= TB_CRC24C;
  end
  return state ^ {8'h00, rnti};
endfunction

// ============================================================================
// Descriptor (section 7.1)
// ============================================================================

class ksc_tb_desc;
  bit [31:0] cand_id;
  int        slot;
  int        carrier;
  int        dtype;
  int        a;
  int        al_log;
  int        cce;
  bit [15:0] mask;
  int        cell_id;
  int        lmax;
  int        list;

  // UCI (TYPE 2): A is UCI_A, row offset and E_UCI
  int        row;
  int        e_uci;

  function bit [127:0] pack();
    bit [127:0] bits = '0;
    bits[31:0]    = cand_id;
    bits[39:32]   = 8'(slot);
    bits[42:40]   = 3'(carrier);
    bits[45:44]   = 2'(dtype);
    bits[47:46]   = 2'(list);
    if (dtype == 2) begin
      bits[58:48] = 11'(a);
      bits[75:64] = 12'(row);
      bits[94:80] = 15'(e_uci);
      return bits;
    end
    bits[55:48]   = 8'(a);
    bits[58:56]   = 3'(al_log);
    bits[72:64]   = 9'(cce);
    bits[95:80]   = mask;
    bits[105:96]  = 10'(cell_id);
    bits[109:108] = 2'(lmax);
    return bits;
  endfunction

  function int al();
    return 1 << al_log;
  endfunction

  function ksc_tb_desc copy_desc();
    ksc_tb_desc d = new;
    d.cand_id = cand_id;
    d.slot    = slot;
    d.carrier = carrier;
    d.dtype   = dtype;
    d.a       = a;
    d.al_log  = al_log;
    d.cce     = cce;
    d.mask    = mask;
    d.cell_id = cell_id;
    d.lmax    = lmax;
    d.list    = list;
    d.row     = row;
    d.e_uci   = e_uci;
    return d;
  endfunction

  // List size that a valid LIST selects
  function int list_size();
    return (list == 1) ? 16 : 8;
  endfunction

  function string list_text();
    return (list == 0) ? "" : $sformatf(" LIST %0d", list);
  endfunction

  function string describe();
    if (dtype == 2) begin
      return $sformatf("cand %0d slot %0d carrier %0d UCI A %0d row %0d E_UCI %0d%s", cand_id, slot, carrier, a, row,
                       e_uci, list_text());
    end
    if (dtype == 1) begin
      return $sformatf("cand %0d slot %0d carrier %0d PBCH offset %0d cell %0d LMAX %0d A %0d AL %0d mask %h%s", cand_id,
                       slot, carrier, cce, cell_id, lmax, a, 1 << al_log, mask, list_text());
    end
    return $sformatf("cand %0d slot %0d carrier %0d type %0d A %0d AL %0d CCE %0d mask %h%s", cand_id, slot,
                     carrier, dtype, a, 1 << al_log, cce, mask, list_text());
  endfunction
endclass

// ============================================================================
// Record (section 9.1)
// ============================================================================

class ksc_tb_record;
  bit [31:0]  cand_id;
  int         seq;
  int         code;
  int         carrier;
  int         rnti_idx;
  int         list;
  bit         phase;
  int         ring_idx;
  int         slot;
  int         a;
  int         metric;
  bit         payload[140];
  bit [255:0] raw;

  function new(bit [255:0] raw);
    this.raw = raw;
    cand_id  = raw[31:0];
    seq      = int'(raw[47:32]);
    code     = int'(raw[52:48]);
    carrier  = int'(raw[55:53]);
    rnti_idx = int'(raw[59:56]);
    list     = int'(raw[61:60]);
    phase    = raw[63];
    ring_idx = int'(raw[79:64]);
    slot     = int'(raw[87:80]);
    a        = int'({raw[126:124], raw[95:88]});
    metric   = int'(raw[111:96]);
    for (int i = 0; i < 128; i++) payload[i] = raw[128+i];
    for (int i = 0; i < 12; i++) payload[128+i] = raw[112+i];
  endfunction

  function string describe();
    return $sformatf("seq %0d %s cand %0d carrier %0d ring %0d slot %0d A %0d rnti %0d metric %0d list %0d", seq,
                     code_name(code), cand_id, carrier, ring_idx, slot, a, rnti_idx, metric, list);
  endfunction
endclass

// ============================================================================
// Slot context as the testbench sees it
// ============================================================================

class ksc_tb_ctx;
  int              id;
  int              slot;
  int              hw_index;
  longint unsigned commit_cycle;
  bit              closed;
  longint unsigned close_low   = NEVER;
  longint unsigned close_cycle = NEVER;
  bit              et_en;
  bit              gate_en;
  ksc_pkg::gate_al_cfg_t [ksc_pkg::GATE_AL_NUM-1:0] gate_al = ksc_pkg::GATE_AL_RESET;
  int              region_base[8];
  int              region_size[8];
  int              deadline[8];
  bit [15:0]       rnti[16];
  int              pack_cce[8];

  // region content and fill
  int              llr[8][];
  longint unsigned row_cycle[8][];
  int              fill_rows[8];
  bit              started[8];
  bit              complete[8];
  bit              truncated[8];
  longint unsigned trunc_cycle[8];

  // GATE_AL[a] as the interface specification, section 13.1, lays it out: BASE in bits 15:0,
  // SLOPE in 31:16, CURVE in 47:32 and ORIGIN in 56:48
  function bit [63:0] gate_al_word(int a);
    bit [63:0] word = '0;
    word[15:0]  = 16'(gate_al[a].base);
    word[31:16] = 16'(gate_al[a].slope);
    word[47:32] = 16'(gate_al[a].curve);
    word[56:48] = 9'(gate_al[a].origin);
    return word;
  endfunction

  function int rows(int carrier);
    return (LLRS_PER_CCE * region_size[carrier] + 15) / 16;
  endfunction

  static function int rows_needed(int first_llr, int count);
    return (first_llr + count - 1) / 16 + 1;
  endfunction

  function longint unsigned expiry(int carrier);
    return commit_cycle + longint'(deadline[carrier]);
  endfunction

  // Cycle at which the fill level first covered count LLRs from first_llr, NEVER if not yet
  function longint unsigned covered(int carrier, int first_llr, int count);
    int need = rows_needed(first_llr, count);
    if (fill_rows[carrier] < need) return NEVER;
    return row_cycle[carrier][need-1];
  endfunction

  function void alloc_region(int carrier);
    llr[carrier]       = new[LLRS_PER_CCE * region_size[carrier]];
    row_cycle[carrier] = new[rows(carrier)];
    for (int i = 0; i < llr[carrier].size(); i++) llr[carrier][i] = 0;
  endfunction
endclass

// ============================================================================
// One descriptor posted by the host
// ============================================================================

class ksc_tb_cand;
  int              epoch;
  int              carrier;
  int              ring_idx;
  ksc_tb_desc      desc;
  bit [127:0]      bits;
  ksc_model_frame  frame;
  bit              mib_checked;
  bit              mib_match;
  bit              gate_exceeded;
  bit              early;
  longint unsigned post_cycle;
  bit              fetched;
  longint unsigned fetch_cycle;
  bit [1:0]        fetch_resp;
  bit [127:0]      fetch_data;
  int              writes;
  longint unsigned aw_cycle;
  int              seq = -1;
  int              code = -1;
  int              metric;
  bit [15:0]       allowed_extra;
  int              model_cycles = -1;

  // UCI: segments and the payload sent, the payload burst of the record and the slot's bytes
  // when the record's write returned
  ksc_tb_uci       uci;
  bit              uci_sent;
  bit              pay_seen;
  longint unsigned pay_aw_cycle;
  longint unsigned pay_b_cycle;
  bit [39:0]       pay_addr;
  int              pay_len;
  bit [1:0]        pay_resp;
  bit [127:0]      pay_beats[$];
  bit [7:0]        slot_bytes[PAY_SLOT_BYTES];
  longint unsigned rec_aw_rise;
  longint unsigned ready_cycle = NEVER;

  function string describe();
    return $sformatf("carrier %0d ring %0d %s", carrier, ring_idx, desc.describe());
  endfunction
endclass
