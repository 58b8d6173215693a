// ----------------------------------------------------------------------------
// ksc_sched_timer.sv : slot-context timers, carrier expiry and close
// ----------------------------------------------------------------------------

module ksc_sched_timer
  import ksc_pkg::*;
  import ksc_sched_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          ksc_ctx_if.sched          ctx,
          ksc_sched_cancel_if.timer cancel,
          ksc_sched_stat_if.user    stat
);

  // ==========================================================================
  // Timers
  // ==========================================================================

  logic         [NUM_CTX-1:0]                 run_q;
  logic         [NUM_CTX-1:0][DEADLINE_W-1:0] timer_q;
  ctx_carrier_t                               reached_q;
  ctx_carrier_t                               expired_q;
  ctx_carrier_t                               expire_evt;
  logic         [NUM_CTX-1:0]                 close_q;
  logic         [NUM_CTX-1:0]                 live;
  logic         [NUM_CTX-1:0]                 close_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q   <= '0;
      timer_q <= '0;
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx.open[x]) begin
          run_q[x]   <= 1'b1;
          timer_q[x] <= '0;
        end else if (close_q[x]) begin
          run_q[x] <= 1'b0;
        end else if (run_q[x] && (timer_q[x] != '1)) begin
          timer_q[x] <= timer_q[x] + 1'b1;
        end
      end
    end
  end

  // Registered compare, so the expiry comes two cycles after the deadline. The open cycle is
  // blocked, because its timer still holds the previous slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reached_q <= '0;
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          reached_q[x][c] <= run_q[x] && !ctx.open[x] && (timer_q[x] >= ctx.cfg[x].deadline[c]);
        end
      end
    end
  end

  // ==========================================================================
  // Expiry and close
  // ==========================================================================

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      live[x] = ctx.valid[x] && run_q[x] && !close_q[x];
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        expire_evt[x][c] = live[x] && reached_q[x][c] && !expired_q[x][c];
      end
      close_now[x] = live[x] && (expired_q[x] == '1) && !stat.ctx_in_use[x] &&
          !stat.table_ctx_busy[x] && !stat.check_ctx_busy[x];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired_q <= '0;
      close_q   <= '0;
    end else begin
      close_q <= close_now;
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx.open[x] || close_q[x]) expired_q[x] <= '0;
        else expired_q[x] <= expired_q[x] | expire_evt[x];
      end
    end
  end

  assign ctx.close         = close_q;
  assign cancel.expire_evt = expire_evt;
  assign cancel.expired    = expired_q;
  assign cancel.ctx_live   = live;

endmodule
