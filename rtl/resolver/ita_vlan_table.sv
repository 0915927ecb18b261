// ita_vlan_table: the 802.1Q VLAN table (CFG.vlans entries of ita_vlan_entry_t, indexed by
// VID): member ports, untagged ports and learning enable of every VLAN. Two copies with the
// same contents (ita_res_table2): the ingress copy, read once per parse result by the action
// resolver (ingress filter, learning, flood domain), and the egress copy, read once per
// dequeued frame copy by the packet editor (untagged set). Table access: TBL_VLAN, READ and
// WRITE by VID; port bits past the CPU port are stored as zero. A VID of CFG.vlans or more
// reads as a VLAN without members (the zero entry). A clear sweep after reset zeroes every
// entry; reads during it return zero.
// Latency: i_rd_valid (i_ed_rd_valid) in cycle X; o_entry (o_ed_entry) holds the entry in
// cycle X + 3. Table access answered three cycles after its grant (a cycle with no read).
// Handshakes: reads valid only, never stalled; table request and response pulses.
module ita_vlan_table
  import ita_pkg::*;
  import ita_res_pkg::*;
#(
    parameter  ita_cfg_t    CFG     = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned ENTRIES = CFG.vlans,
    localparam int unsigned ADDR_W  = $clog2(ENTRIES)
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    // ingress reads of the action resolver
    input  logic            i_rd_valid,
    input  ita_vid_t        i_rd_vid,
    output ita_vlan_entry_t o_entry,        // in cycle X + 3
    // egress reads of the packet editor
    input  logic            i_ed_rd_valid,
    input  ita_vid_t        i_ed_rd_vid,
    output ita_vlan_entry_t o_ed_entry,     // in cycle X + 3
    // table access
    input  ita_tbl_req_t    i_tbl_req,
    output ita_tbl_rsp_t    o_tbl_rsp,
    // clear sweep finished
    output logic            o_ready
);

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned ENTRY_W = $bits(ita_vlan_entry_t);
  localparam int unsigned DELAY = 3;

  if (ENTRIES > (1 << VID_W)) begin : g_check_entries
    $error("%m: %0d VLANs do not fit the VID", ENTRIES);
  end
  if (NA > MAX_PORTS + 1) begin : g_check_ports
    $error("%m: %0d ports do not fit the port sets", NA);
  end

  // Stored bits: learn, and the port sets up to the CPU port.
  function automatic ita_vlan_entry_t write_mask();
    ita_vlan_entry_t mask;
    mask          = '0;
    mask.learn    = 1'b1;
    mask.untagged = (MAX_PORTS + 1)'((1 << NA) - 1);
    mask.member   = (MAX_PORTS + 1)'((1 << NA) - 1);
    return mask;
  endfunction

  logic [ENTRY_W-1:0] rdata;
  logic [ENTRY_W-1:0] ed_rdata;

  ita_res_table2 #(
      .TABLE_ID  (TBL_VLAN),
      .ENTRIES   (ENTRIES),
      .WIDTH     (ENTRY_W),
      .WRITE_MASK(write_mask())
  ) u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (i_rd_valid),
      .i_rd_index   (i_rd_vid[ADDR_W-1:0]),
      .o_rdata      (rdata),
      .i_ed_rd_valid(i_ed_rd_valid),
      .i_ed_rd_index(i_ed_rd_vid[ADDR_W-1:0]),
      .o_ed_rdata   (ed_rdata),
      .i_tbl_req    (i_tbl_req),
      .o_tbl_rsp    (o_tbl_rsp),
      .o_ready      (o_ready)
  );

  // A VID past the table: its read's data is replaced by the zero entry, in step with it.
  logic [DELAY-1:0] rd_out_r;  // the read in flight addresses a VID past the table
  logic [DELAY-1:0] ed_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
      ed_out_r <= '0;
    end else begin
      if (i_rd_valid) rd_out_r[0] <= (32'(i_rd_vid) >= ENTRIES);
      if (i_ed_rd_valid) ed_out_r[0] <= (32'(i_ed_rd_vid) >= ENTRIES);
      rd_out_r[DELAY-1:1] <= rd_out_r[DELAY-2:0];
      ed_out_r[DELAY-1:1] <= ed_out_r[DELAY-2:0];
    end
  end

  assign o_entry    = rd_out_r[DELAY-1] ? '0 : ita_vlan_entry_t'(rdata);
  assign o_ed_entry = ed_out_r[DELAY-1] ? '0 : ita_vlan_entry_t'(ed_rdata);

endmodule
