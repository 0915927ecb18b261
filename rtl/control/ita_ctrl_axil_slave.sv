// ita_ctrl_axil_slave: AXI4-Lite slave front end of the control unit, control clock.
// Takes AW, W and AR each into its own holding register (registered ready: high while the
// register is empty), so the three channels are accepted independently and in any order. A
// write whose address and data are both held, and a read whose address is held, become one
// request each, tagged with a per-direction sequence number, and leave through one request
// register to the request FIFO (core clock). One write and one read are in flight at once,
// each tracked by one instance of ita_ctrl_axil_tracker, so B and R never wait on each other:
// the master may
// hold bready low until it has its read data, or rready until it has its write response.
// Responses come back from the response FIFO, which is always drained: a response whose tag
// matches the waiting access goes to the B or R register, any other (late) response is dropped.
// An access not answered within CTRL_TIMEOUT_CYCLES (core clock stopped or core in reset) is
// answered SLVERR; a request still in the request register then stays there until the FIFO
// takes it (a valid is never withdrawn while the FIFO runs), and its response is dropped as
// late. While the FIFO is held in reset (either clock domain in reset) the register is emptied,
// so no stale access is executed after a core reset.
// Latency: request register two cycles after the last of AW/W (AR); B/R one cycle after the
// response FIFO output. Handshakes: AXI4-Lite; request and response sides valid/ready.
module ita_ctrl_axil_slave
  import ita_ctrl_pkg::*;
(
    input logic i_clk,  // control clock
    input logic i_rst_n,  // control reset, synchronous, active low
    // AXI4-Lite write address channel
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic [2:0] i_axil_awprot,  // ignored
    input logic i_axil_awvalid,
    output logic o_axil_awready,
    // AXI4-Lite write data channel
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [AXIL_STRB_W-1:0] i_axil_wstrb,
    input logic i_axil_wvalid,
    output logic o_axil_wready,
    // AXI4-Lite write response channel
    output logic [1:0] o_axil_bresp,
    output logic o_axil_bvalid,
    input logic i_axil_bready,
    // AXI4-Lite read address channel
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic [2:0] i_axil_arprot,  // ignored
    input logic i_axil_arvalid,
    output logic o_axil_arready,
    // AXI4-Lite read data channel
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [1:0] o_axil_rresp,
    output logic o_axil_rvalid,
    input logic i_axil_rready,
    // requests to the core clock (request FIFO write side)
    output logic o_req_valid,
    input logic i_req_ready,
    output ita_reg_req_t o_req,
    input logic i_req_flush,  // request FIFO held in reset: drop o_req
    // responses from the core clock (response FIFO read side)
    input logic i_rsp_valid,
    output logic o_rsp_ready,
    input ita_reg_rsp_t i_rsp
);

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Channel holding registers.
  logic                            aw_full_r;
  logic                            aw_full_nxt;
  ita_reg_word_t                   aw_addr_r;  // word address
  logic                            w_full_r;
  logic                            w_full_nxt;
  logic          [AXIL_DATA_W-1:0] w_data_r;
  logic          [AXIL_STRB_W-1:0] w_strb_r;
  logic                            ar_full_r;
  logic                            ar_full_nxt;
  ita_reg_word_t                   ar_addr_r;  // word address
  logic                            aw_take;
  logic                            w_take;
  logic                            ar_take;

  // Access trackers, one per direction.
  logic                            wr_idle;
  logic                            rd_idle;
  logic                            wr_issue;
  logic                            rd_issue;
  ita_reg_tag_t                    wr_tag;
  ita_reg_tag_t                    rd_tag;
  logic                            wr_start;
  logic                            rd_start;
  logic                            b_done;
  logic                            r_done;
  logic          [AXIL_DATA_W-1:0] b_rdata;  // unused: the write tracker has no data

  // Request register and its arbitration.
  logic                            req_valid_r;
  logic                            req_valid_nxt;
  ita_reg_req_t                    req_r;
  ita_reg_req_t                    req_nxt;
  logic                            req_free;
  logic                            grant_wr;
  logic                            grant_rd;
  logic                            last_grant_rd_r;

  // Protection bits are not used: every access is allowed. Address bits 1:0 are ignored: the
  // byte strobes select the bytes of the addressed word.
  logic                            unused_addr;
  assign unused_addr    = ^{i_axil_awprot, i_axil_arprot, i_axil_awaddr[1:0], i_axil_araddr[1:0]};

  // ------------------------------------------------------------------------------------------
  // Channel holding registers: ready is "register empty", so no path from valid to ready
  // ------------------------------------------------------------------------------------------

  assign o_axil_awready = !aw_full_r;
  assign o_axil_wready  = !w_full_r;
  assign o_axil_arready = !ar_full_r;
  assign aw_take        = i_axil_awvalid && !aw_full_r;
  assign w_take         = i_axil_wvalid && !w_full_r;
  assign ar_take        = i_axil_arvalid && !ar_full_r;

  // The holding registers stay full until the response handshake, so the next access of a
  // direction is taken only after the current one has been answered.
  assign b_done         = o_axil_bvalid && i_axil_bready;
  assign r_done         = o_axil_rvalid && i_axil_rready;

  always_comb begin
    aw_full_nxt = aw_full_r;
    w_full_nxt  = w_full_r;
    ar_full_nxt = ar_full_r;
    if (aw_take) aw_full_nxt = 1'b1;
    if (w_take) w_full_nxt = 1'b1;
    if (ar_take) ar_full_nxt = 1'b1;
    if (b_done) begin
      aw_full_nxt = 1'b0;
      w_full_nxt  = 1'b0;
    end
    if (r_done) ar_full_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      ar_full_r <= 1'b0;
    end else begin
      aw_full_r <= aw_full_nxt;
      w_full_r  <= w_full_nxt;
      ar_full_r <= ar_full_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) aw_addr_r <= i_axil_awaddr[AXIL_ADDR_W-1:2];
    if (w_take) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
    if (ar_take) ar_addr_r <= i_axil_araddr[AXIL_ADDR_W-1:2];
  end

  // ------------------------------------------------------------------------------------------
  // Request register: one request at a time, write and read alternate when both wait
  // ------------------------------------------------------------------------------------------

  // The register loads only when empty; the request rate is far below one per cycle.
  assign req_free = !req_valid_r;
  always_comb begin
    grant_wr = 1'b0;
    grant_rd = 1'b0;
    if (req_free) begin
      if (wr_issue && rd_issue) begin
        grant_wr = last_grant_rd_r;
        grant_rd = !last_grant_rd_r;
      end else begin
        grant_wr = wr_issue;
        grant_rd = rd_issue;
      end
    end
  end

  always_comb begin
    req_valid_nxt = req_valid_r;
    req_nxt       = req_r;
    if (req_valid_r && (i_req_ready || i_req_flush)) req_valid_nxt = 1'b0;
    if (grant_wr) begin
      req_valid_nxt = 1'b1;
      req_nxt.write = 1'b1;
      req_nxt.tag   = wr_tag;
      req_nxt.addr  = aw_addr_r;
      req_nxt.wdata = w_data_r;
      req_nxt.wstrb = w_strb_r;
    end else if (grant_rd) begin
      req_valid_nxt = 1'b1;
      req_nxt.write = 1'b0;
      req_nxt.tag   = rd_tag;
      req_nxt.addr  = ar_addr_r;
      req_nxt.wdata = '0;
      req_nxt.wstrb = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r     <= 1'b0;
      last_grant_rd_r <= 1'b0;
    end else begin
      req_valid_r <= req_valid_nxt;
      if (grant_wr || grant_rd) last_grant_rd_r <= grant_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_wr || grant_rd) req_r <= req_nxt;
  end

  assign o_req_valid = req_valid_r;
  assign o_req       = req_r;

  // ------------------------------------------------------------------------------------------
  // Access trackers; responses are always drained, each tracker takes only its own
  // ------------------------------------------------------------------------------------------

  assign o_rsp_ready = 1'b1;
  assign wr_start    = wr_idle && aw_full_r && w_full_r;
  assign rd_start    = rd_idle && ar_full_r;

  ita_ctrl_axil_tracker #(
      .WRITE(1'b1)
  ) u_wr_tracker (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (wr_start),
      .o_idle      (wr_idle),
      .o_issue     (wr_issue),
      .i_grant     (grant_wr),
      .o_tag       (wr_tag),
      .i_rsp_valid (i_rsp_valid),
      .i_rsp       (i_rsp),
      .o_resp_valid(o_axil_bvalid),
      .i_resp_ready(i_axil_bready),
      .o_resp      (o_axil_bresp),
      .o_rdata     (b_rdata)
  );

  logic unused_b_rdata;
  assign unused_b_rdata = ^b_rdata;

  ita_ctrl_axil_tracker #(
      .WRITE(1'b0)
  ) u_rd_tracker (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (rd_start),
      .o_idle      (rd_idle),
      .o_issue     (rd_issue),
      .i_grant     (grant_rd),
      .o_tag       (rd_tag),
      .i_rsp_valid (i_rsp_valid),
      .i_rsp       (i_rsp),
      .o_resp_valid(o_axil_rvalid),
      .i_resp_ready(i_axil_rready),
      .o_resp      (o_axil_rresp),
      .o_rdata     (o_axil_rdata)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Master side of the five channels: valid held until ready, payload stable while stalled.
  property p_master_hold(logic valid, logic ready, logic [63:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty
  a_aw_hold :
  assert property (p_master_hold(
      i_axil_awvalid, o_axil_awready, 64'({i_axil_awaddr, i_axil_awprot})
  ))
  else $error("%m: AW valid dropped or address changed while stalled");
  a_w_hold :
  assert property (p_master_hold(i_axil_wvalid, o_axil_wready, 64'({i_axil_wdata, i_axil_wstrb})))
  else $error("%m: W valid dropped or data changed while stalled");
  a_ar_hold :
  assert property (p_master_hold(
      i_axil_arvalid, o_axil_arready, 64'({i_axil_araddr, i_axil_arprot})
  ))
  else $error("%m: AR valid dropped or address changed while stalled");

  // Slave side: responses held until ready with a stable payload.
  a_b_hold :
  assert property (p_master_hold(o_axil_bvalid, i_axil_bready, 64'(o_axil_bresp)))
  else $error("%m: B valid dropped or response changed while stalled");
  a_r_hold :
  assert property (p_master_hold(o_axil_rvalid, i_axil_rready, 64'({o_axil_rdata, o_axil_rresp})))
  else $error("%m: R valid dropped or data changed while stalled");

  // A write response only after both its address and data, a read response after its address.
  property p_b_after_aw_w;
    @(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid |-> aw_full_r && w_full_r;
  endproperty
  a_b_after_aw_w :
  assert property (p_b_after_aw_w)
  else $error("%m: write response without address and data");
  property p_r_after_ar;
    @(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid |-> ar_full_r;
  endproperty
  a_r_after_ar :
  assert property (p_r_after_ar)
  else $error("%m: read response without address");

  // Request FIFO side: valid held and payload stable until ready.
  property p_req_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_req_flush)
      o_req_valid && !i_req_ready |=> i_req_flush || (o_req_valid && $stable(
        o_req
    ));
  endproperty
  a_req_hold :
  assert property (p_req_hold)
  else $error("%m: request withdrawn or changed while stalled");

  // The request register is loaded only when empty, so a grant never overwrites a request.
  property p_grant_one_hot;
    @(posedge i_clk) disable iff (!i_rst_n) !(grant_wr && grant_rd);
  endproperty
  a_grant_one_hot :
  assert property (p_grant_one_hot)
  else $error("%m: write and read granted together");
`endif

endmodule
