// ----------------------------------------------------------------------------
// ksc_gate_chk.sv : reliability gate assertions
// ----------------------------------------------------------------------------

module ksc_gate_chk
  import ksc_pkg::*;
#(
    parameter int PARAM_LEAD = 6,
    parameter int FIRST_BOUNDARY = 2
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        chan_valid,
    input logic         [CHAN_ROW_LLRS-1:0][LLR_W-1:0] chan_data,
    input logic                                        param_valid,
    input code_param_t                                 param,
    input gate_al_cfg_t [  GATE_AL_NUM-1:0]            settings,
    input logic                                        start,
    input logic                                        drop,
    input logic                                        enable,
    input logic                                        node_done,
    input metric_abs_t                                 best_metric,
    input logic                                        crc_failed,
    input logic                                        reject
);

  localparam int ROWS_MAX = N_DCI_MAX / CHAN_ROW_LLRS;
  localparam int UCI_ROWS_MAX = N_MAX / CHAN_ROW_LLRS;

  // ==========================================================================
  // Threshold from the specification
  // ==========================================================================

  function automatic longint row_mass(input logic [CHAN_ROW_LLRS-1:0][LLR_W-1:0] row);
    longint total;
    int     value;
    total = 0;
    for (int i = 0; i < CHAN_ROW_LLRS; i++) begin
      value = int'($signed(row[i]));
      if (value < 0) value = -value;
      if (value < LLR_MAX) total += longint'(value);
    end
    return total;
  endfunction

  function automatic longint limit(input gate_al_cfg_t setting, input code_param_t code,
                                   input longint mass);
    longint n;
    longint e;
    longint d;
    longint q;
    n = longint'(1) << code.n_log;
    e = longint'(CCE_LLRS) << code.al_log;
    d = ((n < e) ? n : e) - longint'(code.k) - longint'(setting.origin);
    if (d < 0) d = 0;
    q = (longint'(setting.base) << 14) + ((longint'(setting.slope) * d) << 6) +
        longint'(setting.curve) * d * d;
    return (q * mass) >> 30;
  endfunction

  longint       mass_next;
  longint       mass;
  int           rows_next;
  code_param_t  code_q;
  gate_al_cfg_t setting_q;
  int           param_age;
  logic         enable_q;
  longint       limit_q;
  int           since_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_q      <= '0;
      mass_next   <= 0;
      rows_next   <= 0;
      enable_q    <= 1'b0;
      param_age   <= PARAM_LEAD;
      since_start <= FIRST_BOUNDARY;
    end else begin
      if (param_valid) begin
        code_q    <= param;
        param_age <= 0;
      end else if (param_age < PARAM_LEAD) begin
        param_age <= param_age + 1;
      end
      if (param_age == 0) setting_q <= settings[code_q.al_log];
      if (start) begin
        mass        <= mass_next;
        mass_next   <= chan_valid ? row_mass(chan_data) : 0;
        rows_next   <= chan_valid ? 1 : 0;
        enable_q    <= enable;
        limit_q     <= limit(settings[code_q.al_log], code_q, mass_next);
        since_start <= 0;
      end else begin
        if (drop) begin
          mass_next <= chan_valid ? row_mass(chan_data) : 0;
          rows_next <= chan_valid ? 1 : 0;
        end else if (chan_valid) begin
          mass_next <= mass_next + row_mass(chan_data);
          rows_next <= rows_next + 1;
        end
        if (since_start < FIRST_BOUNDARY) since_start <= since_start + 1;
      end
    end
  end

  logic fails;

  assign fails = node_done && !start && enable_q && (longint'(best_metric) > limit_q);

  // ==========================================================================
  // Inputs
  // ==========================================================================

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {chan_valid, param_valid, start, node_done, crc_failed}
  ));

  // CRC state cleared first
  a_crc_failed_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !crc_failed);

  // Rows of one buffer. A buffer's type is known only from its parameter word, which may
  // follow its rows, so the row space bounds every buffer as it fills, and the DCI and PBCH
  // limit is checked when the buffer is taken or dropped.
  a_rows_per_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) rows_next <= UCI_ROWS_MAX);

  a_rows_per_dci_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) (start || drop) && !code_q.uci |-> rows_next <= ROWS_MAX);

  // The threshold factors take PARAM_LEAD cycles from the parameter word, and the product
  // with M takes FIRST_BOUNDARY cycles from start. A UCI code table can be as short as three
  // words, so a UCI decode may start sooner, and its gate is never enabled.
  a_param_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) start && !code_q.uci |-> param_age >= PARAM_LEAD - 1);

  a_uci_ungated :
  assert property (@(posedge clk) disable iff (!rst_n) start && code_q.uci |-> !enable);

  a_boundary_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) node_done |-> !start && since_start >= FIRST_BOUNDARY - 1);

  // Settings fixed until start
  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n) start && enable |-> settings[code_q.al_log] == setting_q);

  // A boundary's verdict appears two cycles later, so the next decode must not start sooner.
  a_start_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) node_done |-> !start ##1 !start);

  // ==========================================================================
  // Verdict
  // ==========================================================================

  a_reject_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(reject));

  a_reject_reset :
  assert property (@(posedge clk) !rst_n |=> !reject);

  a_reject_cleared_by_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !reject);

  a_reject_stable :
  assert property (@(posedge clk) disable iff (!rst_n) reject && !start |=> reject);

  a_reject_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) reject |-> enable_q);

  a_reject_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n) fails |-> ##2 reject);

  a_reject_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !reject ##1 reject |-> $past(
      fails, 2
  ) || (enable_q && crc_failed));

  a_reject_on_crc :
  assert property (@(posedge clk) disable iff (!rst_n) enable_q && crc_failed && !start |-> reject);

  c_reject :
  cover property (@(posedge clk) disable iff (!rst_n) !reject ##1 reject);

  c_reject_on_crc :
  cover property (@(posedge clk) disable iff (!rst_n) !reject ##1 reject && !$past(fails, 2));

  c_reject_at_threshold_plus_one :
  cover property (@(posedge clk) disable iff (!rst_n) fails && (longint'(best_metric) == limit_q + 1));

endmodule
