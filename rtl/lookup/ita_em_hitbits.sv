// ita_em_hitbits: hit bits of the exact-match engine, one per entry: bucket entries in an
// ita_ram_1r1w of mac_entries x 1 (packed 2**k per row under the wrapper's per-bit mask),
// CAM entries in flops. Three users:
// - source hits (pipeline stage 4) set a bit; they own the write port whenever they come;
// - the control sequencer's maintenance write (a placed entry is set, TBL_MAC_HIT WRITE) is
//   held in one register and written in the first cycle without a source hit; a source hit on
//   the same entry supersedes it;
// - a read (TBL_MAC_HIT READ) returns the bit as of its cycle (a source hit in the same cycle
//   included) and then clears it through the maintenance register, so a source hit after the
//   read sets the bit again.
// The RAM is never cleared: a bit is defined from the first placement of an entry at its
// place, and the sequencer reports the bit of a place without a valid entry as zero.
// Latency: read data one cycle after i_rd_valid. Handshakes: i_mnt_valid and i_rd_valid only
// while o_busy is low; source hits never wait.
module ita_em_hitbits
  import ita_em_pkg::*;
#(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // source hits
    input  logic                            i_set_valid,
    input  logic [ita_pkg::MAC_INDEX_W-1:0] i_set_index,
    // maintenance write from the control sequencer
    input  logic                            i_mnt_valid,  // requires !o_busy
    input  logic [ita_pkg::MAC_INDEX_W-1:0] i_mnt_index,
    input  logic                            i_mnt_value,
    // read and clear from the control sequencer
    input  logic                            i_rd_valid,   // requires !o_busy
    input  logic [ita_pkg::MAC_INDEX_W-1:0] i_rd_index,
    output logic                            o_rd_valid,   // one cycle after i_rd_valid
    output logic                            o_rd_bit,
    // status
    output logic                            o_busy
);

  localparam int unsigned N_ENT = CFG.mac_entries;
  localparam int unsigned N_CAM = CFG.mac_cam_entries;
  localparam int unsigned ENT_W = $clog2(N_ENT);
  localparam int unsigned CAM_W = em_cam_w(CFG);

  if (N_ENT + N_CAM > (1 << ita_pkg::MAC_INDEX_W)) begin : g_check_index
    $error("%m: %0d entries do not fit MAC_INDEX_W", N_ENT + N_CAM);
  end

  // Bucket entries come first, CAM entries from N_ENT on (N_ENT is a power of two).
  function automatic logic is_cam(logic [ita_pkg::MAC_INDEX_W-1:0] index);
    return (index >= ita_pkg::MAC_INDEX_W'(N_ENT));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Maintenance register and read tracking
  // ------------------------------------------------------------------------------------------

  logic                            mnt_valid_r;
  logic                            mnt_valid_nxt;
  logic [ita_pkg::MAC_INDEX_W-1:0] mnt_index_r;
  logic                            mnt_value_r;
  logic                            mnt_write;  // the held write goes out this cycle
  logic                            mnt_superseded;  // a source hit on the same entry
  logic                            rd_valid_r;
  logic [ita_pkg::MAC_INDEX_W-1:0] rd_index_r;
  logic                            rd_same_r;  // a source hit on the read entry, same cycle
  logic                            rd_cam_bit_r;

  assign mnt_superseded = i_set_valid && (i_set_index == mnt_index_r);
  assign mnt_write      = mnt_valid_r && !i_set_valid;

  always_comb begin
    mnt_valid_nxt = mnt_valid_r;
    if (i_mnt_valid || i_rd_valid) begin
      mnt_valid_nxt = 1'b1;
    end else if (mnt_write || mnt_superseded) begin
      mnt_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mnt_valid_r <= 1'b0;
      rd_valid_r  <= 1'b0;
    end else begin
      mnt_valid_r <= mnt_valid_nxt;
      rd_valid_r  <= i_rd_valid;
    end
  end

  // A read loads the clear of its own entry.
  always_ff @(posedge i_clk) begin
    if (i_mnt_valid) begin
      mnt_index_r <= i_mnt_index;
      mnt_value_r <= i_mnt_value;
    end else if (i_rd_valid) begin
      mnt_index_r <= i_rd_index;
      mnt_value_r <= 1'b0;
    end
  end

  assign o_busy = mnt_valid_r || rd_valid_r;

  // ------------------------------------------------------------------------------------------
  // CAM entry bits
  // ------------------------------------------------------------------------------------------

  logic [N_CAM-1:0] cam_bit_r;

  for (genvar idx = 0; idx < N_CAM; idx++) begin : g_cam_bit
    localparam logic [ita_pkg::MAC_INDEX_W-1:0] INDEX = ita_pkg::MAC_INDEX_W'(N_ENT + idx);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cam_bit_r[idx] <= 1'b0;
      end else if (i_set_valid && (i_set_index == INDEX)) begin
        cam_bit_r[idx] <= 1'b1;
      end else if (mnt_write && (mnt_index_r == INDEX)) begin
        cam_bit_r[idx] <= mnt_value_r;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Bucket entry bits
  // ------------------------------------------------------------------------------------------

  logic             ram_wr_en;
  logic [ENT_W-1:0] ram_wr_addr;
  logic             ram_wr_data;
  logic             ram_rd_data;

  // Source hits first; the held maintenance write only in a cycle without one.
  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = i_set_index[ENT_W-1:0];
    ram_wr_data = 1'b1;
    if (i_set_valid) begin
      ram_wr_en = !is_cam(i_set_index);
    end else if (mnt_valid_r) begin
      ram_wr_en   = !is_cam(mnt_index_r);
      ram_wr_addr = mnt_index_r[ENT_W-1:0];
      ram_wr_data = mnt_value_r;
    end
  end

  // The write request is registered in the wrapper (one copy per macro row), so the select
  // above never reaches a macro pin; the wrapper forwards the pending bit to a read of it in the
  // next cycle, so the port behaves as an unregistered write.
  ita_ram_1r1w #(
      .DEPTH     (N_ENT),
      .WIDTH     (1),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_ram (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (ram_wr_en),
      .i_wr_addr (ram_wr_addr),
      .i_wr_data (ram_wr_data),
      .i_rd_en   (i_rd_valid && !is_cam(i_rd_index)),
      .i_rd_addr (i_rd_index[ENT_W-1:0]),
      .o_rd_data (ram_rd_data)
  );

  // ------------------------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------------------------

  // The RAM returns the old bit when the same edge writes it: a source hit in the read cycle
  // is added here.
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_index_r   <= i_rd_index;
      rd_same_r    <= i_set_valid && (i_set_index == i_rd_index);
      rd_cam_bit_r <= cam_bit_r[i_rd_index[CAM_W-1:0]];
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_bit   = rd_same_r || (is_cam(rd_index_r) ? rd_cam_bit_r : ram_rd_data);

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_access_when_free;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_mnt_valid || i_rd_valid) |-> !o_busy && !(i_mnt_valid && i_rd_valid);
  endproperty
  a_access_when_free :
  assert property (p_access_when_free)
  else $error("%m: maintenance access while busy");

  property p_index_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!i_set_valid || (32'(i_set_index) < N_ENT + N_CAM))
    && (!i_mnt_valid || (32'(i_mnt_index) < N_ENT + N_CAM))
    && (!i_rd_valid || (32'(i_rd_index) < N_ENT + N_CAM));
  endproperty
  a_index_in_range :
  assert property (p_index_in_range)
  else $error("%m: hit-bit index beyond the table");

  // A source hit is never delayed or dropped.
  property p_set_written;
    @(posedge i_clk) disable iff (!i_rst_n) i_set_valid && !is_cam(
        i_set_index
    ) |-> ram_wr_en && ram_wr_data && (ram_wr_addr == i_set_index[ENT_W-1:0]);
  endproperty
  a_set_written :
  assert property (p_set_written)
  else $error("%m: source hit not written in its cycle");
`endif

endmodule
