// ita_ingress_drop_count: drop counts of one ingress port, counted in the port clock and
// crossed to the core clock as counts, so that no drop is lost whatever the drop rate.
// Port side: a running count of frames and bytes per reason (oversize, runt, overflow), one
// update per dropped frame. The counts cross as a held bus with a toggle handshake (the common
// cell ita_cdc_bus), a new copy as soon as the last was captured. The core
// side adds the difference to the last capture to its pending counts and offers one drop
// record at a time (valid/ready, like a FIFO head): the reason with pending frames first in
// the order oversize, runt, overflow, and at most DROP_REC_BYTES_MAX bytes, so that every
// frame and every byte is counted once; a frame's bytes saturate at that maximum.
// Latency: a drop is offered 7 to 12 core cycles after its frame's last beat. Handshakes:
// o_valid/i_pop. Each side stays in reset while either reset input is low.
module ita_ingress_drop_count
  import ita_pkg::*;
  import ita_ingress_pkg::*;
(
    // Port clock and its synchronized reset; drop records
    input  logic              i_port_clk,
    input  logic              i_port_rst_n,
    input  logic              i_drop_valid,    // a frame was dropped (one record per frame)
    input  ita_ingress_drop_t i_drop,          // its reason and bytes
    output logic              o_port_in_reset,

    // Core clock and its synchronized reset; drop records towards the merge
    input  logic              i_core_clk,
    input  logic              i_core_rst_n,
    output logic              o_valid,       // a dropped frame is pending
    output ita_ingress_drop_t o_drop,        // its reason and bytes
    input  logic              i_pop          // the record is taken
);

  localparam int unsigned NR = DROP_COUNT_REASONS;
  localparam int unsigned DROP_REC_BYTES_MAX = (1 << STAT_BYTES_W) - 1;

  typedef logic [DROP_FRAMES_W-1:0] frames_t;
  typedef logic [DROP_BYTES_W-1:0] bytes_t;

  // Counted reasons, in the order the core side offers them.
  localparam ita_drop_reason_e REASONS[NR] = '{DROP_OVERSIZE, DROP_RUNT, DROP_INGRESS_OVERFLOW};

  // ------------------------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------------------------

  logic core_rst_n_port;  // core reset input in the port clock
  logic port_rst_n_core;  // port reset input in the core clock
  logic port_rst_n;  // port-side internal reset
  logic core_rst_n;  // core-side internal reset

  ita_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .i_clk  (i_port_clk),
      .i_rst_n(i_port_rst_n),
      .i_data (i_core_rst_n),
      .o_data (core_rst_n_port)
  );

  ita_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_port_rst_sync (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_data (i_port_rst_n),
      .o_data (port_rst_n_core)
  );

  assign port_rst_n      = i_port_rst_n && core_rst_n_port;
  assign core_rst_n      = i_core_rst_n && port_rst_n_core;
  assign o_port_in_reset = !port_rst_n;

  // ------------------------------------------------------------------------------------------
  // Port side: running counts and the held copy
  // ------------------------------------------------------------------------------------------

  frames_t           [NR-1:0] frames_r;  // frames dropped per reason, wrapping
  bytes_t            [NR-1:0] bytes_r;  // their bytes, wrapping

  // The drop record is registered before the counts: its bytes come from the frame's last
  // beat (tkeep count added to the bytes before it), which is not also the adder's cycle.
  logic                       drop_v_r;
  ita_ingress_drop_t          drop_r;

  always_ff @(posedge i_port_clk) begin
    if (!port_rst_n) begin
      drop_v_r <= 1'b0;
    end else begin
      drop_v_r <= i_drop_valid;
    end
  end

  always_ff @(posedge i_port_clk) begin
    if (i_drop_valid) drop_r <= i_drop;
  end

  always_ff @(posedge i_port_clk) begin
    if (!port_rst_n) begin
      frames_r <= '0;
      bytes_r  <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (drop_v_r && (drop_r.reason == REASONS[r])) begin
          frames_r[r] <= frames_r[r] + 1'b1;
          bytes_r[r]  <= bytes_r[r] + DROP_BYTES_W'(drop_r.bytes);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Crossing: the counts as a held bus, a new copy as soon as the previous one was captured
  // (copies of unchanged counts cost nothing on the core side: a zero difference)
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    frames_t [NR-1:0] frames;
    bytes_t [NR-1:0]  bytes;
  } counts_t;

  counts_t counts_port;  // the running counts
  counts_t held;  // the copy in the crossing, stable while captured
  counts_t seen;  // the last captured copy (reset 0)
  logic    capture;  // the held copy is taken this cycle
  logic    unused_src_idle;
  counts_t unused_src_hold;

  assign counts_port.frames = frames_r;
  assign counts_port.bytes  = bytes_r;

  ita_cdc_bus #(
      .WIDTH($bits(counts_t))
  ) u_counts_cdc (
      .i_src_clk    (i_port_clk),
      .i_src_rst_n  (port_rst_n),
      .i_src_send   (1'b1),
      .i_src_data   (counts_port),
      .o_src_idle   (unused_src_idle),
      .o_src_hold   (unused_src_hold),
      .i_dst_clk    (i_core_clk),
      .i_dst_rst_n  (core_rst_n),
      .o_dst_capture(capture),
      .o_dst_held   (held),
      .o_dst_data   (seen)
  );

  // ------------------------------------------------------------------------------------------
  // Core side: pending counts, one record at a time
  // ------------------------------------------------------------------------------------------

  logic             add_r;  // the differences of the last capture are added this cycle
  frames_t [NR-1:0] delta_frames_r;  // new drops in the last capture
  bytes_t  [NR-1:0] delta_bytes_r;
  frames_t [NR-1:0] pend_frames_r;  // dropped frames not yet offered
  bytes_t  [NR-1:0] pend_bytes_r;
  logic    [NR-1:0] pend;  // reason r has a pending frame
  logic    [NR-1:0] pick;  // reason offered (one-hot, priority order)
  logic    [NR-1:0] over;  // reason r has more pending bytes than one record carries
  bytes_t  [NR-1:0] rest;  // its pending bytes less one full record

  always_ff @(posedge i_core_clk) begin
    if (!core_rst_n) begin
      add_r <= 1'b0;
    end else begin
      add_r <= capture;
    end
  end

  // Stage 1 of a capture: the differences, modulo the counter widths (a round trip sees far
  // fewer than 2^DROP_FRAMES_W drops).
  always_ff @(posedge i_core_clk) begin
    if (capture) begin
      for (int unsigned r = 0; r < NR; r++) begin
        delta_frames_r[r] <= held.frames[r] - seen.frames[r];
        delta_bytes_r[r]  <= held.bytes[r] - seen.bytes[r];
      end
    end
  end

  // One record at a time, by reason priority. No record is offered in the cycle the pending
  // counts take a capture's differences, so each counter has one adder: add or take one.
  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      pend[r] = (pend_frames_r[r] != '0);
      over[r] = (pend_bytes_r[r] > bytes_t'(DROP_REC_BYTES_MAX));
      rest[r] = pend_bytes_r[r] - bytes_t'(DROP_REC_BYTES_MAX);
    end
    pick = pend & ~(pend - 1'b1);
  end

  assign o_valid = (pend != '0) && !add_r;

  always_comb begin
    o_drop = '0;
    for (int unsigned r = 0; r < NR; r++) begin
      if (pick[r]) begin
        o_drop.reason = REASONS[r];
        o_drop.bytes = over[r] ? STAT_BYTES_W'(DROP_REC_BYTES_MAX) : STAT_BYTES_W'(pend_bytes_r[r]);
      end
    end
  end

  // Every frame adds at most DROP_REC_BYTES_MAX bytes, so the pending bytes never exceed that
  // many per pending frame and the last record of a reason takes the rest. The byte update
  // is a select between two values computed in parallel with the compare (no subtract after
  // it).
  always_ff @(posedge i_core_clk) begin
    if (!core_rst_n) begin
      pend_frames_r <= '0;
      pend_bytes_r  <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (add_r) begin
          pend_frames_r[r] <= pend_frames_r[r] + delta_frames_r[r];
          pend_bytes_r[r]  <= pend_bytes_r[r] + delta_bytes_r[r];
        end else if (i_pop && pick[r]) begin
          pend_frames_r[r] <= pend_frames_r[r] - 1'b1;
          pend_bytes_r[r]  <= over[r] ? rest[r] : '0;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  // A record is taken only while offered.
  property p_pop_valid;
    @(posedge i_core_clk) disable iff (!core_rst_n)
    i_pop |-> o_valid;
  endproperty
  a_pop_valid : assert property (p_pop_valid)
  else $error("%m: drop record taken while none was offered");

  // Pending counts never wrap: the pending frames of a reason stay below the counter range.
  property p_no_wrap;
    @(posedge i_core_clk) disable iff (!core_rst_n)
    add_r |-> (pend_frames_r[0] <= ~delta_frames_r[0]) && (pend_frames_r[1] <= ~delta_frames_r[1])
              && (pend_frames_r[2] <= ~delta_frames_r[2]);
  endproperty
  a_no_wrap : assert property (p_no_wrap)
  else $error("%m: pending drop count wrapped");

  property p_pick_onehot;
    @(posedge i_core_clk) disable iff (!core_rst_n)
    $onehot0(pick) && ((pick != '0) == (pend != '0));
  endproperty
  a_pick_onehot : assert property (p_pick_onehot)
  else $error("%m: reason select %b for pending %b", pick, pend);

  // Every reason the port reports is one of the counted reasons.
  property p_reason_counted;
    @(posedge i_port_clk) disable iff (!port_rst_n)
    i_drop_valid |-> (i_drop.reason inside {DROP_OVERSIZE, DROP_RUNT, DROP_INGRESS_OVERFLOW});
  endproperty
  a_reason_counted : assert property (p_reason_counted)
  else $error("%m: drop reason %0d not counted", i_drop.reason);
`endif
  // verilog_format: on

  if (NR != 3) begin : g_check_reasons
    $error("%m: the reason table lists three reasons");
  end

endmodule
