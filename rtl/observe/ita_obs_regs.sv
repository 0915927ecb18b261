// ita_obs_regs: registers 0x0B00 - 0x0CFF of the observability unit, core clock.
// The control unit's register file decodes the range and presents the word offset, a write
// pulse with data and byte strobes, and takes o_rdata and o_mapped for the same offset in the
// same cycle (combinational from its registered offset). Holds the counter freeze, the
// histogram bin edges, the capture control, trigger match and mask, and the tracer control;
// reads the capture and tracer status. WO1 bits act only with their byte lane strobed.
// Latency: a write takes effect in the next cycle; the arm, stop and clear pulses follow the
// write by one cycle. Handshakes: write pulse; pulses out.
module ita_obs_regs
  import ita_pkg::*;
  import ita_obs_pkg::*;
(
    input  logic                                    i_clk,            // core clock
    input  logic                                    i_rst_n,          // core reset
    // register port from the control unit
    input  logic              [     OBS_ADDR_W-1:0] i_addr,           // word offset in the range
    input  logic                                    i_wr,             // write pulse
    input  logic              [               31:0] i_wdata,
    input  logic              [                3:0] i_wstrb,
    output logic              [               31:0] o_rdata,          // of i_addr
    output logic                                    o_mapped,         // i_addr is a register
    // freeze
    input  logic                                    i_freeze_set,     // pulse: capture trigger
    output logic                                    o_frozen,
    // histogram
    output ita_hist_cfg_t                           o_hist_cfg,
    // capture
    output logic                                    o_cap_arm,        // pulse
    output logic                                    o_cap_stop,       // pulse
    output ita_cap_cfg_t                            o_cap_cfg,
    output logic              [      CAP_KEY_W-1:0] o_cap_match,
    output logic              [      CAP_KEY_W-1:0] o_cap_mask,
    input  ita_cap_status_t                         i_cap_status,
    // tracer
    output logic                                    o_trace_enable,
    output logic                                    o_trace_clear,    // pulse
    output logic              [TRACE_TIMEOUT_W-1:0] o_trace_timeout,
    input  ita_trace_status_t                       i_trace_status
);

  localparam int unsigned KEY_WORD_W = $clog2(CAP_KEY_WORDS);

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  logic                                      frozen_r;
  ita_hist_cfg_t                             hist_cfg_r;
  ita_cap_cfg_t                              cap_cfg_r;
  logic          [  CAP_KEY_WORDS-1:0][31:0] match_r;
  logic          [  CAP_KEY_WORDS-1:0][31:0] mask_r;
  logic                                      trace_enable_r;
  logic          [TRACE_TIMEOUT_W-1:0]       trace_timeout_r;
  logic                                      arm_r;
  logic                                      stop_r;
  logic                                      clear_r;
  logic                                      is_match;
  logic                                      is_mask;
  logic          [     KEY_WORD_W-1:0]       key_word;
  logic          [               31:0]       wmask;
  logic          [               31:0]       wbits;  // written data under the strobes

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------

  assign key_word = i_addr[KEY_WORD_W-1:0];
  assign is_match = (i_addr[OBS_ADDR_W-1:KEY_WORD_W] == OBS_CAP_MATCH[OBS_ADDR_W-1:KEY_WORD_W]);
  assign is_mask  = (i_addr[OBS_ADDR_W-1:KEY_WORD_W] == OBS_CAP_MASK[OBS_ADDR_W-1:KEY_WORD_W]);

  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) wmask[8*lane+:8] = {8{i_wstrb[lane]}};
    wbits = i_wdata & wmask;
  end

  always_comb begin
    o_mapped = 1'b1;
    o_rdata  = '0;
    if (is_match) begin
      o_rdata = match_r[key_word];
    end else if (is_mask) begin
      o_rdata = mask_r[key_word];
    end else begin
      unique case (i_addr)
        OBS_FREEZE:        o_rdata[FREEZE_FROZEN_BIT] = frozen_r;
        OBS_HIST_CFG:      o_rdata = {3'd0, hist_cfg_r.shift, hist_cfg_r.base};
        OBS_CAP_CTRL: begin
          o_rdata[CAP_MODE_BIT]   = cap_cfg_r.mode;
          o_rdata[CAP_FREEZE_BIT] = cap_cfg_r.freeze;
          o_rdata[CAP_TRACE_BIT]  = cap_cfg_r.trace;
        end
        OBS_CAP_POST:      o_rdata = 32'(cap_cfg_r.post);
        OBS_CAP_STATUS: begin
          o_rdata[0]     = i_cap_status.running;
          o_rdata[1]     = i_cap_status.triggered;
          o_rdata[2]     = i_cap_status.done;
          o_rdata[3]     = i_cap_status.wrapped;
          o_rdata[25:16] = i_cap_status.count;
        end
        OBS_CAP_INDEX: begin
          o_rdata[8:0]   = i_cap_status.wr_index;
          o_rdata[24:16] = i_cap_status.trig_index;
        end
        OBS_CAP_MATCHES:   o_rdata = i_cap_status.match_count;
        OBS_TRACE_CTRL:    o_rdata[TRACE_ENABLE_BIT] = trace_enable_r;
        OBS_TRACE_STATUS: begin
          o_rdata[0]     = i_trace_status.busy;
          o_rdata[6:4]   = i_trace_status.held;
          o_rdata[15:8]  = i_trace_status.done_count;
          o_rdata[31:16] = i_trace_status.missed;
        end
        OBS_TRACE_TIMEOUT: o_rdata = 32'(trace_timeout_r);
        default:           o_mapped = 1'b0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------

  // Freeze: set by the capture trigger or by software, released only by software; a set and
  // a release in the same cycle leave it set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frozen_r <= 1'b0;
    end else begin
      if (i_wr && (i_addr == OBS_FREEZE) && wbits[FREEZE_RELEASE_BIT]) frozen_r <= 1'b0;
      if (i_freeze_set || (i_wr && (i_addr == OBS_FREEZE) && wbits[FREEZE_SET_BIT])) begin
        frozen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_cfg_r      <= '{base: HIST_BASE_RESET, shift: HIST_SHIFT_RESET};
      cap_cfg_r       <= '0;
      match_r         <= '0;
      mask_r          <= '0;
      trace_enable_r  <= 1'b1;
      trace_timeout_r <= TRACE_TIMEOUT_RESET;
    end else if (i_wr) begin
      if (i_addr == OBS_HIST_CFG) begin
        {hist_cfg_r.shift, hist_cfg_r.base} <= (HIST_SHIFT_W + TIMESTAMP_W)
            '(merge(32'({hist_cfg_r.shift, hist_cfg_r.base}), i_wdata, wmask));
      end
      if ((i_addr == OBS_CAP_CTRL) && i_wstrb[0]) begin
        cap_cfg_r.mode   <= ita_cap_mode_e'(i_wdata[CAP_MODE_BIT]);
        cap_cfg_r.freeze <= i_wdata[CAP_FREEZE_BIT];
        cap_cfg_r.trace  <= i_wdata[CAP_TRACE_BIT];
      end
      if (i_addr == OBS_CAP_POST) begin
        cap_cfg_r.post <= CAP_IDX_W'(merge(32'(cap_cfg_r.post), i_wdata, wmask));
      end
      if (is_match) match_r[key_word] <= merge(match_r[key_word], i_wdata, wmask);
      if (is_mask) mask_r[key_word] <= merge(mask_r[key_word], i_wdata, wmask);
      if ((i_addr == OBS_TRACE_CTRL) && i_wstrb[0]) trace_enable_r <= i_wdata[TRACE_ENABLE_BIT];
      if (i_addr == OBS_TRACE_TIMEOUT) begin
        trace_timeout_r <= TRACE_TIMEOUT_W'(merge(32'(trace_timeout_r), i_wdata, wmask));
      end
    end
  end

  // Write-1-to-act pulses.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_r   <= 1'b0;
      stop_r  <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      arm_r   <= i_wr && (i_addr == OBS_CAP_CTRL) && wbits[CAP_ARM_BIT];
      stop_r  <= i_wr && (i_addr == OBS_CAP_CTRL) && wbits[CAP_STOP_BIT];
      clear_r <= i_wr && (i_addr == OBS_TRACE_CTRL) && wbits[TRACE_CLEAR_BIT];
    end
  end

  assign o_frozen        = frozen_r;
  assign o_hist_cfg      = hist_cfg_r;
  assign o_cap_arm       = arm_r;
  assign o_cap_stop      = stop_r;
  assign o_cap_cfg       = cap_cfg_r;
  assign o_cap_match     = match_r;
  assign o_cap_mask      = mask_r;
  assign o_trace_enable  = trace_enable_r;
  assign o_trace_clear   = clear_r;
  assign o_trace_timeout = trace_timeout_r;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (HIST_SHIFT_W + TIMESTAMP_W > 32) begin : g_check_hist
    $error("%m: HIST_CFG fields do not fit one register");
  end

endmodule
