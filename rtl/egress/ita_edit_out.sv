// ita_edit_out: the packet editor's stage T and its output registers (the packet editor
// chapter, "Slot pipeline"). Stage T takes the tail entry of a frame that shrinks and keeps its
// word count (its last word: the bytes of the port's carry register below the rotation) in the
// cycle after the frame's last step, which no slot of the port takes (the reader's rule). The
// output registers, one per port (each drives only its own egress FIFO's write data, a RAM
// input), take the E2 slot's FIFO entry or the tail entry; from them the FIFO write, one entry
// at most per slot, the slot's credit back to the reader and the discard of a frame whose FIFO
// was reset.
// Latency: E2 slot to FIFO write 1 cycle (a tail entry 2, from the frame's last step).
// Handshakes: slots valid only, one per cycle; FIFO writes only where the reader reserved a
// credit for the slot (a tail entry takes the credit of its frame's step-0 slot).
module ita_edit_out
  import ita_pkg::*;
  import ita_edit_pkg::*;
#(
    parameter  ita_cfg_t    CFG           = ITA_CFG_EDGE_SWITCH,
    parameter  int unsigned START_ENTRIES = 2,
    localparam int unsigned NA            = ita_num_all_ports(CFG),
    localparam int unsigned CW            = ita_core_bits(CFG),
    localparam int unsigned NBW           = $clog2(CW / 8),
    localparam int unsigned START_W       = $clog2(START_ENTRIES + 1),
    localparam int unsigned ENTRY_W       = 1 + 64 + START_W + 1 + NBW + CW,
    localparam int unsigned PORT_IDX_W    = $clog2(NA)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // the E2 slot: its port, its frame's values, the FIFO entry of its output word if it has one
    input  logic                                   i_e2_valid,
    input  logic     [PORT_IDX_W-1:0]              i_port,
    input  logic                                   i_step0,
    input  logic                                   i_final_slot,     // the frame's last slot
    input  logic                                   i_tail,           // the frame has a tail entry
    input  logic     [       NBW-1:0]              i_rot,
    input  ita_len_t                               i_len_out,
    input  ita_len_t                               i_last_out,       // for the entry-count check
    input  logic                                   i_emit,
    input  logic     [   ENTRY_W-1:0]              i_entry,
    // carry registers of E2 (the previous step's rotated word of each port)
    input  logic     [        NA-1:0][     CW-1:0] i_carry,
    // egress FIFO write sides; a slot of the port has ended; the rest of the frame is dropped
    input  logic     [        NA-1:0]              i_fifo_ready,
    input  logic     [        NA-1:0]              i_fifo_in_reset,
    output logic     [        NA-1:0]              o_fifo_write,
    output logic     [        NA-1:0][ENTRY_W-1:0] o_fifo_entry,
    output logic     [        NA-1:0]              o_slot_done,
    output logic     [        NA-1:0]              o_discard
);

  localparam int unsigned CB = CW / 8;

  // ------------------------------------------------------------------------------------------
  // T: the tail entry
  // ------------------------------------------------------------------------------------------

  // The last step of a frame with a tail has written its output word N - 2 in E2; its rotated
  // word is in the port's carry register, and its bytes below the rotation are the last output
  // word (the bytes from the edited length on are zero). One frame at most ends per cycle, so
  // one tail register serves every port; the mask and the byte count are formed here, so that
  // the tail's path into the output register is an AND and a 2-to-1 select.
  logic                  tail_valid_r;  // the tail entry loads the port's output register
  logic [PORT_IDX_W-1:0] tail_port_r;
  logic [        CB-1:0] tail_mask_r;  // bytes below the rotation
  logic [       NBW-1:0] tail_nbm1_r;
  logic                  tail_start;  // the frame's last step has a tail entry
  logic [        CB-1:0] tail_mask;

  assign tail_start = i_e2_valid && i_final_slot && i_tail;

  always_comb begin
    for (int b = 0; b < CB; b++) tail_mask[b] = (NBW'(b) < i_rot);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= 1'b0;
    end else begin
      tail_valid_r <= tail_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_start) begin
      tail_port_r <= i_port;
      tail_mask_r <= tail_mask;
      tail_nbm1_r <= NBW'(i_len_out - 1'b1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Output registers: the FIFO write
  // ------------------------------------------------------------------------------------------

  // The entry register is one per port: a single register would drive the write data of every
  // port's FIFO macros (about 110 in Edge-switch) from one flop per bit. Each port's register
  // loads only with its own port's slots, in the same cycle as the single register did.
  logic                               out_valid_r;
  logic                               out_emit_r;
  logic                               out_final_r;  // the frame's last slot
  logic                               out_tail_r;  // of a frame whose tail entry follows
  logic                               out_hold_r;  // its credit is returned with the tail
  logic [PORT_IDX_W-1:0]              out_port_r;
  logic [        NA-1:0][ENTRY_W-1:0] out_entry_r;
  logic [        NA-1:0]              disc_r;
  logic                               tout_valid_r;  // the tail entry is in its output register
  logic [PORT_IDX_W-1:0]              tout_port_r;


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_emit_r   <= 1'b0;
      tout_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= i_e2_valid;
      out_emit_r   <= i_emit;
      tout_valid_r <= tail_valid_r;
    end
  end

  // The step-0 slot of a frame with a tail writes no entry (its output word is -1); it keeps its
  // credit for the tail entry.
  always_ff @(posedge i_clk) begin
    if (i_e2_valid) begin
      out_port_r  <= i_port;
      out_final_r <= i_final_slot;
      out_tail_r  <= i_tail;
      out_hold_r  <= i_step0 && i_tail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_valid_r) tout_port_r <= tail_port_r;
  end

  // Each port's register loads with its own port's slots, or with its tail entry: no trap
  // header flag, the trap header and start threshold of the same frame as the register holds
  // them, last, the byte count and the carry register's bytes below the rotation.
  for (genvar p = 0; p < NA; p++) begin : g_out_entry
    logic               tail_here;
    logic [     CW-1:0] tail_word;
    logic [ENTRY_W-1:0] tail_entry;

    assign tail_here = tail_valid_r && (tail_port_r == PORT_IDX_W'(p));

    always_comb begin
      for (int b = 0; b < CB; b++) tail_word[8*b+:8] = i_carry[p][8*b+:8] & {8{tail_mask_r[b]}};
    end

    assign tail_entry = {1'b0, out_entry_r[p][ENTRY_W-2:CW+NBW+1], 1'b1, tail_nbm1_r, tail_word};

    always_ff @(posedge i_clk) begin
      if (tail_here) begin
        out_entry_r[p] <= tail_entry;
      end else if (i_e2_valid && (i_port == PORT_IDX_W'(p))) begin
        out_entry_r[p] <= i_entry;
      end
    end
  end

  // Per port: a slot in the output stage, the tail entry there, the frame's end (its last
  // slot, or its tail entry when it has one).
  logic [NA-1:0] out_here;
  logic [NA-1:0] tout_here;
  logic [NA-1:0] frame_end;

  for (genvar p = 0; p < NA; p++) begin : g_out
    logic drop;
    assign out_here[p]     = out_valid_r && (out_port_r == PORT_IDX_W'(p));
    assign tout_here[p]    = tout_valid_r && (tout_port_r == PORT_IDX_W'(p));
    assign frame_end[p]    = (out_here[p] && out_final_r && !out_tail_r) || tout_here[p];
    assign drop            = disc_r[p] || i_fifo_in_reset[p];
    assign o_fifo_write[p] = ((out_here[p] && out_emit_r) || tout_here[p]) && !drop;
    assign o_slot_done[p]  = (out_here[p] && !out_hold_r) || tout_here[p];

    // From the first entry that meets a FIFO reset to the frame's end (its tail entry, if it
    // has one) nothing more is written.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        disc_r[p] <= 1'b0;
      end else if (out_here[p] || tout_here[p]) begin
        disc_r[p] <= drop && !frame_end[p];
      end
    end
  end

  assign o_fifo_entry = out_entry_r;
  assign o_discard    = disc_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // No slot of the tail entry's port is in E2 when its tail entry takes the port's output
  // register (the reader keeps a frame's first slot one cycle behind the previous frame's last
  // slot of the port).
  property p_tail_free;
    @(posedge i_clk) disable iff (!i_rst_n)
    tail_valid_r |-> !(i_e2_valid && (i_port == tail_port_r));
  endproperty
  a_tail_free :
  assert property (p_tail_free)
  else $error("%m: port %0d slot in E2 in its tail entry's cycle", tail_port_r);

  // Entries of a frame: exactly its output words, the tail entry included (unless its FIFO was
  // reset).
  ita_len_t [NA-1:0] emitted_r;
  ita_len_t [NA-1:0] last_out_r;
  logic     [NA-1:0] reset_seen_r;
  ita_len_t          out_last_out_r;

  always_ff @(posedge i_clk) begin
    if (i_e2_valid) out_last_out_r <= i_last_out;
  end

  for (genvar p = 0; p < NA; p++) begin : g_count_checks
    ita_len_t emitted_now;
    ita_len_t last_out_now;
    assign emitted_now  = emitted_r[p] + LEN_W'(out_here[p] && out_emit_r) + LEN_W'(tout_here[p]);
    assign last_out_now = out_here[p] ? out_last_out_r : last_out_r[p];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        emitted_r[p]    <= '0;
        reset_seen_r[p] <= 1'b0;
      end else if (out_here[p] || tout_here[p]) begin
        emitted_r[p]    <= frame_end[p] ? '0 : emitted_now;
        reset_seen_r[p] <= !frame_end[p] && (reset_seen_r[p] || i_fifo_in_reset[p]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (out_here[p]) last_out_r[p] <= out_last_out_r;
    end

    property p_write_room;
      @(posedge i_clk) disable iff (!i_rst_n) o_fifo_write[p] |-> i_fifo_ready[p];
    endproperty
    a_write_room :
    assert property (p_write_room)
    else $error("%m: port %0d FIFO written while full", p);

    // The out entry of the last word carries its last flag; count checked at the frame's end.
    property p_entry_count;
      @(posedge i_clk) disable iff (!i_rst_n)
      frame_end[p] && !reset_seen_r[p] && !i_fifo_in_reset[p] |->
        (emitted_now == last_out_now + 1'b1);
    endproperty
    a_entry_count :
    assert property (p_entry_count)
    else $error("%m: port %0d frame written with %0d entries", p, emitted_now);
  end
`endif

endmodule
