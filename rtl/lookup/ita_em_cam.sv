// ita_em_cam: overflow CAM of the exact-match engine, CFG.mac_cam_entries entries in flops.
// Two compare ports (destination and source keys of pipeline stage 1) give one match bit per
// valid entry with an equal key. The control sequencer writes one entry per cycle; a write is
// seen by the compares of its own cycle (they compare against the written entry) and stored at
// the edge that ends it, like a bucket deposit. All entries are outputs as stored (the
// pipeline captures the data fields with the match, the sequencer reads by index).
// Only the valid bits are reset.
// Latency: compares combinational; write visible the next cycle. No handshake.
module ita_em_cam
  import ita_em_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG   = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       N_CAM = CFG.mac_cam_entries,
    localparam int unsigned       CAM_W = em_cam_w(CFG)
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    // compare ports
    input  ita_pkg::ita_mac_key_t   [EM_COPIES-1:0]            i_key,
    output logic                    [EM_COPIES-1:0][N_CAM-1:0] o_match,
    // write port (control sequencer)
    input  logic                                               i_wr_valid,
    input  logic                    [    CAM_W-1:0]            i_wr_index,  // below N_CAM
    input  ita_pkg::ita_mac_entry_t                            i_wr_entry,
    // contents
    output ita_pkg::ita_mac_entry_t [    N_CAM-1:0]            o_entries
);

  if (N_CAM < 1 || N_CAM > 32) begin : g_check_entries
    $error("%m: mac_cam_entries (%0d) must be within 1..32", N_CAM);
  end

  ita_pkg::ita_mac_entry_t [N_CAM-1:0] entry_r;

  for (genvar idx = 0; idx < N_CAM; idx++) begin : g_entry
    logic write;

    assign write = i_wr_valid && (i_wr_index == CAM_W'(idx));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entry_r[idx].valid <= 1'b0;
      end else if (write) begin
        entry_r[idx].valid <= i_wr_entry.valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write) begin
        entry_r[idx].is_static <= i_wr_entry.is_static;
        entry_r[idx].key       <= i_wr_entry.key;
        entry_r[idx].port      <= i_wr_entry.port;
        entry_r[idx].mcast     <= i_wr_entry.mcast;
        entry_r[idx].group     <= i_wr_entry.group;
        entry_r[idx].mirror    <= i_wr_entry.mirror;
      end
    end

    // A write in the compare cycle replaces the stored entry for the compare.
    for (genvar copy = 0; copy < EM_COPIES; copy++) begin : g_compare
      assign o_match[copy][idx] = write ? (i_wr_entry.valid && (i_wr_entry.key == i_key[copy]))
                                        : (entry_r[idx].valid && (entry_r[idx].key == i_key[copy]));
    end
  end

  assign o_entries = entry_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_write_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (32'(i_wr_index) < N_CAM);
  endproperty
  a_write_in_range :
  assert property (p_write_in_range)
  else $error("%m: CAM write at entry %0d beyond %0d entries", i_wr_index, N_CAM);
`endif

endmodule
