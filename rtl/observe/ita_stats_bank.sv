// ita_stats_bank: one bank of 64-bit counter pairs (frames, bytes) with a snapshot copy.
// The live rows sit in an ita_ram_1r1w; every operation is a read-modify-write through a
// six-stage pipeline that never stalls: 0 arbitrate and read, 1 memory data, 2 low 32-bit
// halves, 3 high halves, 4 write back, 5 write history. Per cycle one operation enters: an
// event update (always taken), else a live table read, else a background snapshot copy.
// Forwarding: an operation reads the memory in stage 0, which does not yet hold the results of
// the four operations ahead of it (stages 1-4). Stage 0 finds the youngest of them on the same
// row; its value is taken from its stage register where it is complete: at stage 1 from
// stages 4 or 5 (three or four ahead), at stage 2 from stage 3 (low half, one ahead) or stage 4
// (two ahead), and the high half of the one just ahead at stage 3 from stage 4. So back-to-back
// updates of one row count every event.
// Snapshot: each row carries an init bit (reset 0: the row reads as zero, so the memory needs
// no clearing) and an epoch bit. i_epoch toggles at the snapshot point; an operation whose
// source epoch differs from its own is the first on that row since the snapshot point and also
// writes the source value (the row as of the snapshot point) into the snapshot memory, then
// continues from zero when i_clear is set. i_copy_start walks every row with copy operations
// in idle slots; o_copy_done pulses when the last one is written.
// Write: i_wr_go enters a write of row i_rd_row in its cycle, merged with that cycle's event,
// which the caller guarantees is absent or on the same row; the set counters take i_wr_data
// (held until o_rd_valid) before the event's increment is added.
// Latency: live read or write result (o_rd_valid) five cycles after o_rd_taken or i_wr_go;
// snapshot memory read one cycle. Handshakes: event valid (always taken); live read request
// held until o_rd_taken or withdrawn (an aborted table read); i_wr_go a pulse.
module ita_stats_bank
  import ita_pkg::*;
  import ita_stats_pkg::*;
#(
    parameter int unsigned ROWS = 9,
    parameter bit SNAPSHOT = 1'b1,  // 0: no snapshot memory, snapshot reads zero
    localparam int unsigned RW = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned ROWS_P2 = 1 << RW
) (
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset, synchronous, active low
    // event update, one per cycle, always taken
    input logic i_evt_valid,
    input logic [RW-1:0] i_evt_row,
    input logic [STAT_BYTES_W-1:0] i_evt_bytes,
    // live row read, held until taken or withdrawn
    input logic i_rd_req,
    input logic [RW-1:0] i_rd_row,  // row of a table read or write
    output logic o_rd_taken,  // the read entered the pipeline
    output logic o_rd_valid,  // pulse: the row's value after the read or the write
    output ita_stats_row_t o_rd_data,
    // live row write, entered in the cycle of i_wr_go (a bank without table writes leaves
    // these ports unconnected)
    input logic i_wr_go = 1'b0,
    input logic i_wr_frames = 1'b0,  // the frame counter takes i_wr_data.frames
    input logic i_wr_bytes = 1'b0,  // the byte counter takes i_wr_data.bytes
    input ita_stats_row_t i_wr_data = '0,  // held from i_wr_go until o_rd_valid
    // snapshot
    input logic i_epoch,  // current snapshot epoch
    input logic i_clear,  // the current snapshot clears live rows
    input logic i_copy_start,  // pulse, after i_epoch toggled
    output logic o_copy_done,  // pulse: every row copied
    // snapshot memory read
    input logic i_snap_rd_en,
    input logic [RW-1:0] i_snap_rd_row,
    output ita_stats_row_t o_snap_rd_data  // the cycle after i_snap_rd_en
);

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Background copier.
  logic                             cp_active_r;
  logic               [     RW-1:0] cp_row_r;
  logic                             cp_advance;
  logic                             cp_last;
  // Memory enables.
  logic                             live_rd_en;
  logic                             live_wr_en;
  logic                             snap_rd_en;
  logic                             snap_wr_en;
  // Per-row state: written since reset, epoch of the last write.
  logic               [   ROWS-1:0] init_r;
  logic               [   ROWS-1:0] epoch_r;
  logic               [ROWS_P2-1:0] init_pad;
  logic               [ROWS_P2-1:0] epoch_pad;
  // Stage 0: arbitration, memory read, forwarding compare.
  logic                             op0_v_r;
  logic                             op0_v_nxt;
  ita_stats_bank_op_t               op0_r;
  ita_stats_bank_op_t               op0_nxt;
  ita_stats_fwd_e                   fwd0;
  logic                             init0;
  logic                             epoch0;
  // Stage 1: memory data, far forwarding.
  logic                             op1_v_r;
  ita_stats_bank_op_t               op1_r;
  ita_stats_fwd_e                   fwd1_r;
  logic                             init1_r;
  logic                             epoch1_r;
  ita_stats_row_t                   ram_rd_data;
  ita_stats_row_t                   src1;
  logic                             src1_init;
  logic                             src1_epoch;
  // Stage 2: low halves.
  logic                             op2_v_r;
  ita_stats_bank_op_t               op2_r;
  ita_stats_fwd_e                   fwd2_r;
  ita_stats_row_t                   src2_r;
  logic                             src2_init_r;
  logic                             src2_epoch_r;
  ita_stats_half_t                  src2_lo;
  ita_stats_half_t                  src2_hi;
  logic                             src2_init;
  logic                             src2_epoch;
  logic                             first2;  // first operation since the snapshot
  logic                             zero2;  // continue from zero
  ita_stats_half_t                  base2_lo;
  ita_stats_half_t                  sum2_lo;
  logic                             carry2_frames;
  logic                             carry2_bytes;
  // Stage 3: high halves.
  logic                             op3_v_r;
  ita_stats_bank_op_t               op3_r;
  logic                             fwd3_next_r;  // source is the operation just ahead
  ita_stats_half_t                  lo3_r;
  logic                             carry3_frames_r;
  logic                             carry3_bytes_r;
  ita_stats_half_t                  hi_src3_r;
  logic                             zero3_r;
  logic                             first3_r;
  logic                             init3_r;
  ita_stats_half_t                  old_lo3_r;
  ita_stats_half_t                  hi_src3;
  ita_stats_half_t                  base3_hi;
  ita_stats_half_t                  sum3_hi;
  ita_stats_row_t                   new3;
  ita_stats_row_t                   old3;
  // Stage 4: write back.
  logic                             op4_v_r;
  ita_stats_bank_op_t               op4_r;
  ita_stats_row_t                   new4_r;
  ita_stats_row_t                   old4_r;
  logic                             first4_r;
  // Stage 5: write history (only read through the forwarding distance, so no valid bit).
  logic                             epoch5_r;
  ita_stats_row_t                   new5_r;

  function automatic ita_stats_half_t low_half(ita_stats_row_t row);
    return '{bytes: row.bytes[HALF_W-1:0], frames: row.frames[HALF_W-1:0]};
  endfunction

  function automatic ita_stats_half_t high_half(ita_stats_row_t row);
    return '{bytes: row.bytes[CNT_W-1:HALF_W], frames: row.frames[CNT_W-1:HALF_W]};
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stage 0: one operation per cycle; events first, then a table read, then the copier
  // ------------------------------------------------------------------------------------------

  assign cp_last = (cp_row_r == RW'(ROWS - 1));

  always_comb begin
    op0_v_nxt     = 1'b1;
    op0_nxt       = '0;
    o_rd_taken    = 1'b0;
    cp_advance    = 1'b0;
    op0_nxt.epoch = i_epoch;
    if (i_wr_go) begin
      // The write takes the event of its cycle, which is on the same row, as its increment.
      op0_nxt.op         = OP_WRITE;
      op0_nxt.row        = MAX_ROW_IDX_W'(i_rd_row);
      op0_nxt.set_frames = i_wr_frames;
      op0_nxt.set_bytes  = i_wr_bytes;
      op0_nxt.inc_frames = i_evt_valid;
      op0_nxt.inc_bytes  = i_evt_valid ? i_evt_bytes : '0;
    end else if (i_evt_valid) begin
      op0_nxt.op         = OP_UPDATE;
      op0_nxt.row        = MAX_ROW_IDX_W'(i_evt_row);
      op0_nxt.inc_frames = 1'b1;
      op0_nxt.inc_bytes  = i_evt_bytes;
    end else if (i_rd_req) begin
      op0_nxt.op  = OP_READ;
      op0_nxt.row = MAX_ROW_IDX_W'(i_rd_row);
      o_rd_taken  = 1'b1;
    end else if (cp_active_r) begin
      op0_nxt.op   = OP_COPY;
      op0_nxt.row  = MAX_ROW_IDX_W'(cp_row_r);
      op0_nxt.last = cp_last;
      cp_advance   = 1'b1;
    end else begin
      op0_v_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_active_r <= 1'b0;
      cp_row_r    <= '0;
    end else if (i_copy_start) begin
      cp_active_r <= 1'b1;
      cp_row_r    <= '0;
    end else if (cp_advance) begin
      cp_active_r <= !cp_last;
      cp_row_r    <= cp_row_r + RW'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op0_v_r <= 1'b0;
    end else begin
      op0_v_r <= op0_v_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op0_v_nxt) op0_r <= op0_nxt;
  end

  // Youngest older operation on the same row not yet visible in the memory read.
  always_comb begin
    fwd0 = FWD_NONE;
    if (op4_v_r && (op4_r.row == op0_r.row)) fwd0 = FWD_4;
    if (op3_v_r && (op3_r.row == op0_r.row)) fwd0 = FWD_3;
    if (op2_v_r && (op2_r.row == op0_r.row)) fwd0 = FWD_2;
    if (op1_v_r && (op1_r.row == op0_r.row)) fwd0 = FWD_1;
  end

  // The per-row state is read and written with the memory's timing (read in stage 0, written
  // in stage 4), so it is forwarded with the row's value. The read is one indexed select (a
  // balanced multiplexer of log2(ROWS) levels) over the state padded to a power of two; rows
  // past ROWS never occur (the callers' range checks) and read zero.
  assign init_pad   = ROWS_P2'(init_r);
  assign epoch_pad  = ROWS_P2'(epoch_r);
  assign init0      = init_pad[op0_r.row[RW-1:0]];
  assign epoch0     = epoch_pad[op0_r.row[RW-1:0]];

  // Memory enables are held off during reset, when the stage valid bits are not yet cleared.
  assign live_rd_en = op0_v_r && i_rst_n;
  assign live_wr_en = op4_v_r && i_rst_n;
  assign snap_rd_en = i_snap_rd_en && i_rst_n;
  assign snap_wr_en = op4_v_r && first4_r && i_rst_n;

  // Counters live in register-file macros at every size (a small bank would otherwise be flops).
  ita_ram_1r1w #(
      .DEPTH       (ROWS),
      .WIDTH       (ROW_W),
      .DUAL_CLOCK  (1'b0),
      .FORCE_MACROS(1'b1)
  ) u_live_ram (
      .i_clk     (i_clk),
      .i_rd_clk  (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (live_wr_en),
      .i_wr_addr (RW'(op4_r.row)),
      .i_wr_data (new4_r),
      .i_rd_en   (live_rd_en),
      .i_rd_addr (RW'(op0_r.row)),
      .o_rd_data (ram_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op1_v_r <= 1'b0;
    end else begin
      op1_v_r <= op0_v_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op0_v_r) begin
      op1_r    <= op0_r;
      fwd1_r   <= fwd0;
      init1_r  <= init0;
      epoch1_r <= epoch0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 1: memory data, or the complete value of an operation three or four ahead
  // ------------------------------------------------------------------------------------------

  always_comb begin
    unique case (fwd1_r)
      FWD_3: begin
        src1       = new4_r;
        src1_init  = 1'b1;
        src1_epoch = op4_r.epoch;
      end
      FWD_4: begin
        src1       = new5_r;
        src1_init  = 1'b1;
        src1_epoch = epoch5_r;
      end
      default: begin
        src1       = ram_rd_data;
        src1_init  = init1_r;
        src1_epoch = epoch1_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op2_v_r <= 1'b0;
    end else begin
      op2_v_r <= op1_v_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op1_v_r) begin
      op2_r        <= op1_r;
      fwd2_r       <= fwd1_r;
      src2_r       <= src1;
      src2_init_r  <= src1_init;
      src2_epoch_r <= src1_epoch;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2: source low halves (one or two ahead forwarded), snapshot decision, low adds
  // ------------------------------------------------------------------------------------------

  always_comb begin
    unique case (fwd2_r)
      FWD_1: begin
        src2_lo    = lo3_r;
        src2_hi    = hi_src3_r;  // not used: the high half comes from stage 4 next cycle
        src2_init  = 1'b1;
        src2_epoch = op3_r.epoch;
      end
      FWD_2: begin
        src2_lo    = low_half(new4_r);
        src2_hi    = high_half(new4_r);
        src2_init  = 1'b1;
        src2_epoch = op4_r.epoch;
      end
      default: begin
        src2_lo    = low_half(src2_r);
        src2_hi    = high_half(src2_r);
        src2_init  = src2_init_r;
        src2_epoch = src2_epoch_r;
      end
    endcase
  end

  // A row never written since reset counts from zero and gets a zero snapshot. A write's set
  // counters start from the written value (i_wr_data, held by the caller).
  assign first2 = !src2_init || (src2_epoch != op2_r.epoch);
  assign zero2  = !src2_init || ((src2_epoch != op2_r.epoch) && i_clear);

  always_comb begin
    base2_lo = zero2 ? '0 : src2_lo;
    if (op2_r.set_frames) base2_lo.frames = i_wr_data.frames[HALF_W-1:0];
    if (op2_r.set_bytes) base2_lo.bytes = i_wr_data.bytes[HALF_W-1:0];
  end
  assign {carry2_frames, sum2_lo.frames} = {1'b0, base2_lo.frames}
                                         + (HALF_W + 1)'(op2_r.inc_frames);
  assign {carry2_bytes, sum2_lo.bytes} = {1'b0, base2_lo.bytes} + (HALF_W + 1)'(op2_r.inc_bytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op3_v_r <= 1'b0;
    end else begin
      op3_v_r <= op2_v_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op2_v_r) begin
      op3_r           <= op2_r;
      fwd3_next_r     <= (fwd2_r == FWD_1);
      lo3_r           <= sum2_lo;
      carry3_frames_r <= carry2_frames;
      carry3_bytes_r  <= carry2_bytes;
      hi_src3_r       <= src2_hi;
      zero3_r         <= zero2;
      first3_r        <= first2;
      init3_r         <= src2_init;
      old_lo3_r       <= src2_init ? src2_lo : '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 3: source high halves (the one just ahead forwarded from stage 4), high adds
  // ------------------------------------------------------------------------------------------

  assign hi_src3 = fwd3_next_r ? high_half(new4_r) : hi_src3_r;

  always_comb begin
    base3_hi = zero3_r ? '0 : hi_src3;
    if (op3_r.set_frames) base3_hi.frames = i_wr_data.frames[CNT_W-1:HALF_W];
    if (op3_r.set_bytes) base3_hi.bytes = i_wr_data.bytes[CNT_W-1:HALF_W];
  end

  assign sum3_hi.frames = base3_hi.frames + HALF_W'(carry3_frames_r);
  assign sum3_hi.bytes  = base3_hi.bytes + HALF_W'(carry3_bytes_r);

  always_comb begin
    new3.frames = {sum3_hi.frames, lo3_r.frames};
    new3.bytes  = {sum3_hi.bytes, lo3_r.bytes};
    old3.frames = {init3_r ? hi_src3.frames : '0, old_lo3_r.frames};
    old3.bytes  = {init3_r ? hi_src3.bytes : '0, old_lo3_r.bytes};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op4_v_r <= 1'b0;
    end else begin
      op4_v_r <= op3_v_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op3_v_r) begin
      op4_r    <= op3_r;
      new4_r   <= new3;
      old4_r   <= old3;
      first4_r <= first3_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 4: write back the row and its state; first operation since the snapshot point also
  // writes the snapshot memory; read and copy completions
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r  <= '0;
      epoch_r <= '0;
    end else if (op4_v_r) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (32'(op4_r.row) == row) begin
          init_r[row]  <= 1'b1;
          epoch_r[row] <= op4_r.epoch;
        end
      end
    end
  end

  if (SNAPSHOT) begin : g_snap
    ita_ram_1r1w #(
        .DEPTH       (ROWS),
        .WIDTH       (ROW_W),
        .DUAL_CLOCK  (1'b0),
        .FORCE_MACROS(1'b1)
    ) u_snap_ram (
        .i_clk     (i_clk),
        .i_rd_clk  (i_clk),
        .i_rst_n   (i_rst_n),
        .i_rd_rst_n(i_rst_n),
        .i_wr_en   (snap_wr_en),
        .i_wr_addr (RW'(op4_r.row)),
        .i_wr_data (old4_r),
        .i_rd_en   (snap_rd_en),
        .i_rd_addr (i_snap_rd_row),
        .o_rd_data (o_snap_rd_data)
    );
  end else begin : g_no_snap
    logic unused_snap;
    assign unused_snap    = ^{snap_wr_en, snap_rd_en, old4_r, i_snap_rd_row};
    assign o_snap_rd_data = '0;
  end

  assign o_rd_valid  = op4_v_r && (op4_r.op inside {OP_READ, OP_WRITE});
  assign o_rd_data   = new4_r;
  assign o_copy_done = op4_v_r && (op4_r.op == OP_COPY) && op4_r.last;

  // ------------------------------------------------------------------------------------------
  // Stage 5: history of the last write, which a read in the same cycle did not see
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (op4_v_r) begin
      epoch5_r <= op4_r.epoch;
      new5_r   <= new4_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (ROWS < 2 || RW > MAX_ROW_IDX_W) begin : g_check_rows
    $error("%m: ROWS (%0d) must be between 2 and %0d", ROWS, 1 << MAX_ROW_IDX_W);
  end

  // The increments are consumed by stage 3; the rest of the record travels on (synthesis
  // removes the unused stage-4 bits). Row bits above RW are zero.
  logic unused_op;
  assign unused_op = ^{op4_r.inc_frames, op4_r.inc_bytes, op4_r.row, op0_r.row, op1_r.row,
                       op4_r.set_frames, op4_r.set_bytes};

`ifndef SYNTHESIS
  property p_evt_row_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_evt_valid |-> (32'(i_evt_row) < ROWS);
  endproperty
  a_evt_row_in_range :
  assert property (p_evt_row_in_range)
  else $error("%m: event row %0d beyond %0d rows", i_evt_row, ROWS);

  // A waiting read keeps its row; it may be withdrawn (an aborted table access), since a read
  // is taken in its request's cycle.
  property p_rd_req_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_req && !o_rd_taken |=> !i_rd_req || $stable(
        i_rd_row
    );
  endproperty
  a_rd_req_held :
  assert property (p_rd_req_held)
  else $error("%m: read request changed before it was taken");

  property p_rd_row_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_req |-> (32'(i_rd_row) < ROWS);
  endproperty
  a_rd_row_in_range :
  assert property (p_rd_row_in_range)
  else $error("%m: read row %0d beyond %0d rows", i_rd_row, ROWS);

  // A write shares its cycle only with an event on its own row, and never with a read.
  property p_wr_go_row;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_wr_go |-> !i_rd_req && (!i_evt_valid || (i_evt_row == i_rd_row));
  endproperty
  a_wr_go_row :
  assert property (p_wr_go_row)
  else $error("%m: write entered with an event on another row or a read");

  property p_wr_row_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_go |-> (32'(i_rd_row) < ROWS);
  endproperty
  a_wr_row_in_range :
  assert property (p_wr_row_in_range)
  else $error("%m: write row %0d beyond %0d rows", i_rd_row, ROWS);

  property p_copy_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_copy_start |-> !cp_active_r;
  endproperty
  a_copy_start_idle :
  assert property (p_copy_start_idle)
  else $error("%m: snapshot copy started while a copy runs");

  // The forwarding distances are only meaningful for valid stages.
  property p_fwd_valid;
    @(posedge i_clk) disable iff (!i_rst_n)
      op2_v_r && (fwd2_r == FWD_1) |-> op3_v_r && (op3_r.row == op2_r.row);
  endproperty
  a_fwd_valid :
  assert property (p_fwd_valid)
  else $error("%m: forwarding from a stage that holds another row");
`endif

endmodule
