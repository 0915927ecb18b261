// ita_egress_scheduler: picks the next packet to dequeue, at most one per cycle.
// Queue level, per port: strict priority among the port's non-empty queues, highest queue
// index first. Port level: round robin among the ports that are eligible (the dispatcher's
// per-port flag: no frame in progress or pending, egress FIFO credit, not paused, enabled) and
// have a non-empty queue; the round robin advances past each port granted.
// The strict-priority select is the place where the DWRR group and the token-bucket shapers of
// queues and ports plug in: they narrow i_q_request and i_port_eligible per queue and per port
// and keep this interface.
// Latency: the grant is registered: requests sampled in cycle t give o_grant_* in cycle t + 1,
// which is the dequeue request to the queue manager. The caller masks the port of the grant
// on o_grant_port from its own eligibility in that cycle.
// Handshakes: none; o_grant_valid is a pulse and is never refused.
module ita_egress_scheduler #(
    parameter  ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NA  = ita_pkg::ita_num_all_ports(CFG),
    localparam int unsigned       NQ  = ita_pkg::ita_num_queues(CFG)
) (
    input logic i_clk,
    input logic i_rst_n,
    // per-queue requests: the queue holds a packet
    input logic [NQ-1:0] i_q_request,
    // per-port eligibility to start a frame
    input logic [NA-1:0] i_port_eligible,
    // dequeue grant (registered)
    output logic o_grant_valid,
    output ita_pkg::ita_qid_t o_grant_qid,
    output logic [NA-1:0] o_grant_port  // one-hot port of the grant, zero when none
);

  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_LOG2 = $clog2(QPP);
  localparam int unsigned SEL_W = (QPP > 1) ? QPP_LOG2 : 1;
  localparam int unsigned PORT_IDX_W = (NA > 1) ? $clog2(NA) : 1;
  localparam int unsigned QW = $clog2(NQ);

  if (NQ != NA * QPP) begin : g_check_queues
    $error("%m: %0d queues is not %0d ports of %0d queues", NQ, NA, QPP);
  end

  // ------------------------------------------------------------------------------------------
  // Queue level: strict priority within each port
  // ------------------------------------------------------------------------------------------

  logic [NA-1:0]            port_req;
  logic [NA-1:0][SEL_W-1:0] sp_sel;  // highest requesting queue of each port

  for (genvar p = 0; p < NA; p++) begin : g_port
    logic [QPP-1:0] q_req;

    assign q_req       = i_q_request[p*QPP+:QPP];
    assign port_req[p] = i_port_eligible[p] && (q_req != '0);

    // Highest index first: the last set bit in ascending order wins.
    always_comb begin
      sp_sel[p] = '0;
      for (int unsigned q = 0; q < QPP; q++) begin
        if (q_req[q]) begin
          sp_sel[p] = SEL_W'(q);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Port level: round robin
  // ------------------------------------------------------------------------------------------

  logic              [        NA-1:0] port_grant;
  logic                               port_grant_valid;
  logic              [PORT_IDX_W-1:0] port_grant_idx;
  logic                               arb_locked;
  logic              [     SEL_W-1:0] grant_sel;
  ita_pkg::ita_qid_t                  grant_qid;

  ita_rr_arbiter #(
      .N              (NA),
      .HOLD_FOR_PACKET(1'b0)
  ) u_port_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (port_req),
      .o_grant      (port_grant),
      .o_grant_valid(port_grant_valid),
      .o_grant_idx  (port_grant_idx),
      .i_accept     (port_grant_valid),
      .i_last       (1'b1),
      .o_locked     (arb_locked)
  );

  // The queue of the granted port, selected by the one-hot grant.
  always_comb begin
    grant_sel = '0;
    for (int unsigned p = 0; p < NA; p++) begin
      grant_sel = grant_sel | (sp_sel[p] & {SEL_W{port_grant[p]}});
    end
  end

  if (QPP > 1) begin : g_qid_multi
    assign grant_qid = ita_pkg::ita_qid_t'((32'(port_grant_idx) << QPP_LOG2) | 32'(grant_sel));
  end else begin : g_qid_single
    logic unused_grant_sel;
    assign unused_grant_sel = ^grant_sel;
    assign grant_qid        = ita_pkg::ita_qid_t'(port_grant_idx);
  end

  // ------------------------------------------------------------------------------------------
  // Grant register
  // ------------------------------------------------------------------------------------------

  logic                       grant_valid_r;
  logic              [NA-1:0] grant_port_r;
  ita_pkg::ita_qid_t          grant_qid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= 1'b0;
      grant_port_r  <= '0;
    end else begin
      grant_valid_r <= port_grant_valid;
      grant_port_r  <= port_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_grant_valid) begin
      grant_qid_r <= grant_qid;
    end
  end

  assign o_grant_valid = grant_valid_r;
  assign o_grant_qid   = grant_qid_r;
  assign o_grant_port  = grant_port_r;

  logic unused_locked;
  assign unused_locked = arb_locked;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_grant_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        grant_port_r
    ) && (grant_valid_r == (grant_port_r != '0));
  endproperty
  a_grant_onehot :
  assert property (p_grant_onehot)
  else $error("%m: grant port %b is not one-hot", grant_port_r);

  // A grant names a requesting queue of an eligible port.
  property p_grant_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    port_grant_valid |-> i_q_request[QW'(grant_qid)] && i_port_eligible[port_grant_idx];
  endproperty
  a_grant_legal :
  assert property (p_grant_legal)
  else $error("%m: grant of queue %0d that does not request", grant_qid);

  property p_grant_port_matches;
    @(posedge i_clk) disable iff (!i_rst_n)
    grant_valid_r |-> grant_port_r[32'(grant_qid_r) >> QPP_LOG2];
  endproperty
  a_grant_port_matches :
  assert property (p_grant_port_matches)
  else $error("%m: grant queue %0d outside the granted port", grant_qid_r);

  // Strict priority: no higher queue of the granted port requests.
  for (genvar p = 0; p < NA; p++) begin : g_sp_check
    property p_strict_priority;
      @(posedge i_clk) disable iff (!i_rst_n)
      port_grant[p] |-> ((i_q_request[p*QPP+:QPP] >> sp_sel[p]) == QPP'(1));
    endproperty
    a_strict_priority :
    assert property (p_strict_priority)
    else $error("%m: port %0d granted below its highest requesting queue", p);
  end
`endif

endmodule
