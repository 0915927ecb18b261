// ita_ctrl_axil_tracker: one access direction of the control unit's AXI4-Lite slave (write or
// read, parameter WRITE), control clock. States: idle (waits for the channel registers of the
// next access), issue (waits for the request register), wait (waits for the core side's
// response with this access's tag and direction), respond (waits for B or R ready). Each start
// takes the next sequence tag. An access not answered within CTRL_TIMEOUT_CYCLES from its
// start, in issue or wait, ends with SLVERR (read data zero); a response that arrives later
// does not match the next tag and is dropped by the caller's drain.
// Latency: issue the cycle after i_start; response register the cycle after the match.
// Handshakes: i_start only while o_idle; i_grant only while o_issue; o_resp_valid held until
// i_resp_ready.
module ita_ctrl_axil_tracker
  import ita_ctrl_pkg::*;
#(
    parameter bit WRITE = 1'b1  // 1: write direction (B), 0: read direction (R with data)
) (
    input logic i_clk,  // control clock
    input logic i_rst_n,  // control reset, synchronous, active low
    // start and request register
    input logic i_start,  // channel registers full; only while o_idle
    output logic o_idle,
    output logic o_issue,  // wants the request register
    input logic i_grant,  // request register loaded with this access
    output ita_reg_tag_t o_tag,  // tag of the access in flight
    // responses from the response FIFO (always drained by the caller)
    input logic i_rsp_valid,
    input ita_reg_rsp_t i_rsp,
    // AXI4-Lite response channel (B or R)
    output logic o_resp_valid,
    input logic i_resp_ready,
    output ita_axi_resp_e o_resp,
    output logic [AXIL_DATA_W-1:0] o_rdata  // read direction only; zero for writes
);

  localparam int unsigned TIMER_W = $clog2(CTRL_TIMEOUT_CYCLES);

  if (CTRL_TIMEOUT_CYCLES < 2 || !ita_pkg::ita_is_pow2(CTRL_TIMEOUT_CYCLES)) begin : g_check
    $error("%m: CTRL_TIMEOUT_CYCLES (%0d) must be a power of two", CTRL_TIMEOUT_CYCLES);
  end

  typedef enum logic [1:0] {
    ACC_IDLE  = 2'd0,
    ACC_ISSUE = 2'd1,
    ACC_WAIT  = 2'd2,
    ACC_RESP  = 2'd3
  } ita_acc_state_e;

  ita_acc_state_e                   state_r;
  ita_acc_state_e                   state_nxt;
  ita_reg_tag_t                     tag_r;
  logic           [    TIMER_W-1:0] timer_r;
  logic           [    TIMER_W-1:0] timer_nxt;
  logic                             expired;
  logic                             rsp_match;
  ita_axi_resp_e                    resp_r;
  ita_axi_resp_e                    resp_nxt;
  logic           [AXIL_DATA_W-1:0] rdata_r;
  logic           [AXIL_DATA_W-1:0] rdata_nxt;
  logic                             data_load;

  assign expired = (timer_r == TIMER_W'(CTRL_TIMEOUT_CYCLES - 1));
  assign rsp_match = i_rsp_valid && (i_rsp.write == WRITE) && (state_r == ACC_WAIT)
                  && (i_rsp.tag == tag_r);

  always_comb begin
    state_nxt = state_r;
    resp_nxt  = resp_r;
    rdata_nxt = rdata_r;
    data_load = 1'b0;
    unique case (state_r)
      // Waits for the channel registers of the next access.
      ACC_IDLE: begin
        if (i_start) state_nxt = ACC_ISSUE;
      end
      // Waits for the request register.
      ACC_ISSUE: begin
        if (i_grant) begin
          state_nxt = ACC_WAIT;
        end else if (expired) begin
          state_nxt = ACC_RESP;
          resp_nxt  = AXI_RESP_SLVERR;
          rdata_nxt = '0;
          data_load = 1'b1;
        end
      end
      // Waits for the core side's response.
      ACC_WAIT: begin
        if (rsp_match) begin
          state_nxt = ACC_RESP;
          resp_nxt  = i_rsp.slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          rdata_nxt = i_rsp.slverr ? '0 : i_rsp.rdata;
          data_load = 1'b1;
        end else if (expired) begin
          state_nxt = ACC_RESP;
          resp_nxt  = AXI_RESP_SLVERR;
          rdata_nxt = '0;
          data_load = 1'b1;
        end
      end
      // Waits for the master's ready.
      ACC_RESP: begin
        if (i_resp_ready) state_nxt = ACC_IDLE;
      end
      default: state_nxt = ACC_IDLE;
    endcase
  end

  always_comb begin
    timer_nxt = timer_r;
    if (i_start) begin
      timer_nxt = '0;
    end else if ((state_r == ACC_ISSUE) || (state_r == ACC_WAIT)) begin
      timer_nxt = timer_r + TIMER_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ACC_IDLE;
      tag_r   <= '0;
      timer_r <= '0;
      resp_r  <= AXI_RESP_OKAY;
    end else begin
      state_r <= state_nxt;
      timer_r <= timer_nxt;
      resp_r  <= resp_nxt;
      if (i_start) tag_r <= tag_r + REG_TAG_W'(1);
    end
  end

  // Read data is a datapath register; the write direction has none.
  if (WRITE) begin : g_no_data
    logic unused_rdata;
    assign unused_rdata = data_load ^ (^rdata_nxt) ^ (^rdata_r);
    assign rdata_r      = '0;
  end else begin : g_data
    always_ff @(posedge i_clk) begin
      if (data_load) rdata_r <= rdata_nxt;
    end
  end

  assign o_idle       = (state_r == ACC_IDLE);
  assign o_issue      = (state_r == ACC_ISSUE);
  assign o_tag        = tag_r;
  assign o_resp_valid = (state_r == ACC_RESP);
  assign o_resp       = resp_r;
  assign o_rdata      = rdata_r;

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle;
  endproperty
  a_start_idle :
  assert property (p_start_idle)
  else $error("%m: access started while another is tracked");

  property p_grant_issue;
    @(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_issue;
  endproperty
  a_grant_issue :
  assert property (p_grant_issue)
  else $error("%m: request register granted outside the issue state");
`endif

endmodule
