// ita_em_age: aging timer and sweep position of the exact-match engine. With the aging
// enable set, a prescaler of 2**AGE_TICK_W core cycles and a period counter of its ticks
// request a sweep every i_age_cfg.time_units ticks (0 acts as 1); the enable clear holds the
// timer at zero and withdraws a request that has not started. A requested sweep starts when
// the previous one has ended (at most one waits) and offers the entry indices 0 to
// N + C - 1 in order, one age step each, to the control sequencer; the sweep ends with the
// step of the last index (o_evt_sweep).
// Latency: a request starts a sweep in the next cycle when none is running.
// Handshakes: o_step_valid/o_step_index held until i_step_done (pulse from the sequencer at
// the end of the step on o_step_index).
module ita_em_age
  import ita_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // configuration (AGE_CTRL, AGE_TIME)
    input  ita_age_cfg_t                   i_age_cfg,
    // age steps to the control sequencer
    output logic                           o_step_valid,
    output logic         [MAC_INDEX_W-1:0] o_step_index,
    input  logic                           i_step_done,   // pulse
    // status and events
    output logic                           o_busy,        // a sweep is in progress
    output logic                           o_evt_sweep    // pulse: the last step of a sweep ended
);

  localparam int unsigned LAST_INDEX = CFG.mac_entries + CFG.mac_cam_entries - 1;

  if (LAST_INDEX >= (1 << MAC_INDEX_W)) begin : g_check_index
    $error("%m: %0d entries do not fit MAC_INDEX_W", LAST_INDEX + 1);
  end

  // ------------------------------------------------------------------------------------------
  // Timer
  // ------------------------------------------------------------------------------------------

  logic [AGE_TICK_W-1:0] prescale_r;
  logic [AGE_TIME_W-1:0] period_count_r;
  logic [AGE_TIME_W-1:0] period_last_r;  // time_units - 1, at least 0
  logic                  tick;
  logic                  period_end;

  // The period's last tick count is registered, so the compare below has no add in front.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_last_r <= '0;
    end else begin
      period_last_r <= (i_age_cfg.time_units == '0) ? '0 : i_age_cfg.time_units - 1'b1;
    end
  end

  assign tick       = i_age_cfg.enable && (prescale_r == '1);
  // A period lowered below the running count ends at the next tick.
  assign period_end = tick && (period_count_r >= period_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_age_cfg.enable) begin
      prescale_r     <= '0;
      period_count_r <= '0;
    end else begin
      prescale_r <= prescale_r + 1'b1;
      if (period_end) begin
        period_count_r <= '0;
      end else if (tick) begin
        period_count_r <= period_count_r + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Sweep
  // ------------------------------------------------------------------------------------------

  logic                   request_r;
  logic                   busy_r;
  logic [MAC_INDEX_W-1:0] index_r;
  logic                   start;
  logic                   last_step;

  assign start     = request_r && !busy_r;
  assign last_step = i_step_done && (index_r == MAC_INDEX_W'(LAST_INDEX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= 1'b0;
      busy_r    <= 1'b0;
      index_r   <= '0;
    end else begin
      if (period_end) begin
        request_r <= 1'b1;
      end else if (start || !i_age_cfg.enable) begin
        request_r <= 1'b0;
      end
      if (start) begin
        busy_r  <= 1'b1;
        index_r <= '0;
      end else if (last_step) begin
        busy_r <= 1'b0;
      end else if (i_step_done) begin
        index_r <= index_r + 1'b1;
      end
    end
  end

  assign o_step_valid = busy_r;
  assign o_step_index = index_r;
  assign o_busy       = busy_r;
  assign o_evt_sweep  = last_step;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_step_done_in_sweep;
    @(posedge i_clk) disable iff (!i_rst_n) i_step_done |-> busy_r;
  endproperty
  a_step_done_in_sweep :
  assert property (p_step_done_in_sweep)
  else $error("%m: age step done outside a sweep");

  property p_index_range;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> (32'(index_r) <= LAST_INDEX);
  endproperty
  a_index_range :
  assert property (p_index_range)
  else $error("%m: sweep index past the table");

  property p_index_stable;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r && !i_step_done |=> $stable(
        index_r
    );
  endproperty
  a_index_stable :
  assert property (p_index_stable)
  else $error("%m: sweep index changed during a step");
`endif

endmodule
