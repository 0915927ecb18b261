// ita_axis_if: one 64-bit AXI4-Stream link of the block with the testbench's bus-functional
// logic for it (module-level processes: the class agents queue and collect frames, set knobs).
// Source side (src_en, a MAC ingress or the CPU inject stream): beats queued by the driver
// class are sent in order; the first beat of a frame waits for the 25G wire to be free when
// pace_wire is set (a frame of L stream bytes occupies L + 24 byte-times at 8 bytes per cycle;
// the fraction of a cycle is carried to the next frame, so back-to-back frames leave at exactly
// L + 24 byte-times on average), every beat first waits its queued idle cycles; tready is
// honoured; a reset of the link drops the rest of the frame being sent. Idle cycles carry
// random data.
// Sink side (snk_en, a MAC egress or the CPU trap stream): tready is high with probability
// ready_pct per cycle; with snk_pace_wire it is also held low after each frame until the 25G
// wire is free again (L + 24 byte-times per frame from its first beat, the fraction of a cycle
// carried, as on the source side); pause alternates random on/off intervals when pause_en, or
// is held by force_pause. Monitor (always): every transferred beat is collected; at tlast the frame
// (bytes, tuser of the last beat, first/last beat times, header beat when hdr_first) is
// queued for the class monitor. Protocol checks of the block's side on a sink: tvalid held and
// the beat stable until tready, tkeep all ones before the last beat and contiguous from byte 0
// on it, and no frame newly offered (its first beat's tvalid) once pause has been high for
// more than pause_lag cycles (the cycles the port may take to see pause); violations are
// queued as messages in err_q.
`timescale 1ps / 1ps
interface ita_axis_if (
    input logic clk  // the link's clock
);
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic tuser;
  logic tvalid;
  logic tready;
  logic pause;
  logic rst_n;
  // Driven by the testbench's logic below; the testbench top connects them to the link.
  logic [63:0] drv_tdata;
  logic [7:0] drv_tkeep;
  logic drv_tlast;
  logic drv_tuser;
  logic drv_tvalid;
  logic drv_tready;
  logic drv_pause;

  // Role and knobs, set by the agent classes (ita_axis_knobs_pkg).
  ita_axis_knobs_pkg::ita_axis_knobs knobs = new();

  // Source queue: one entry per beat.
  logic [63:0] sq_data[$];
  logic [7:0] sq_keep[$];
  logic sq_last[$];
  logic sq_user[$];
  int unsigned sq_gap[$];  // idle cycles before the beat
  int unsigned sq_len[$];  // frame length on a frame's first beat, else 0
  longint unsigned cyc = 0;
  longint unsigned wire_free = 0;
  longint unsigned src_frames = 0;
  longint unsigned src_aborted = 0;
  longint unsigned src_ready_low = 0;
  bit src_busy = 1'b0;  // a beat is on the link or waiting for its gap
  int unsigned gap_left = 0;
  bit in_src_frame = 1'b0;

  // Monitor queue: one entry per complete frame.
  byte unsigned mq_bytes[$];
  int unsigned mq_len[$];
  logic mq_err[$];
  logic [63:0] mq_hdr[$];
  realtime mq_t_first[$];
  realtime mq_t_last[$];
  longint unsigned mon_frames = 0;
  longint unsigned mon_bytes = 0;
  longint unsigned mon_discarded = 0;
  realtime last_activity = 0;
  string err_q[$];

  // Sink state.
  longint unsigned snk_cyc = 0;
  longint unsigned snk_wire_free = 0;  // byte-time at which the egress wire is free
  bit snk_in_frame = 1'b0;
  bit cur_ready = 1'b1;
  bit cur_pause = 1'b0;
  int unsigned pause_left = 0;
  longint unsigned bp_cycles = 0;
  longint unsigned pause_cycles = 0;

  function automatic int unsigned src_pending_beats();
    return sq_data.size();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------------------
  task automatic drive_idle();
    drv_tvalid <= 1'b0;
    drv_tdata  <= {$urandom(), $urandom()};
    drv_tkeep  <= 8'($urandom());
    drv_tlast  <= 1'b0;
    drv_tuser  <= 1'b0;
  endtask

  // Drops the queued beats up to the end of the current frame.
  function automatic void drop_frame();
    while (sq_data.size() > 0) begin
      logic l;
      l = sq_last[0];
      void'(sq_data.pop_front());
      void'(sq_keep.pop_front());
      void'(sq_last.pop_front());
      void'(sq_user.pop_front());
      void'(sq_gap.pop_front());
      void'(sq_len.pop_front());
      if (l) break;
    end
  endfunction

  always @(posedge clk) begin
    if (knobs.src_en) begin
      cyc++;
      if (rst_n !== 1'b1) begin
        if (in_src_frame) begin
          drop_frame();
          src_aborted++;
        end
        in_src_frame = 1'b0;
        gap_left     = 0;
        src_busy     = 1'b0;
        drive_idle();
      end else begin
        // Beat on the link transferred at this edge?
        if (src_busy && gap_left == 0 && tvalid === 1'b1) begin
          if (tready === 1'b1) begin
            if (sq_last[0]) begin
              src_frames++;
              in_src_frame = 1'b0;
            end
            void'(sq_data.pop_front());
            void'(sq_keep.pop_front());
            void'(sq_last.pop_front());
            void'(sq_user.pop_front());
            void'(sq_gap.pop_front());
            void'(sq_len.pop_front());
            src_busy = 1'b0;
          end else begin
            src_ready_low++;
          end
        end
        // Next beat.
        if (!src_busy && sq_data.size() > 0 && !(knobs.hold && !in_src_frame)) begin
          if (sq_len[0] != 0 && knobs.pace_wire) begin
            // wire_free is the byte-time at which the wire is free for the next frame. A
            // frame that starts in the first port cycle at or after it (on time) books its
            // L + 24 byte-times from wire_free itself, so the fraction of a port cycle left
            // over is carried to the next frame instead of being rounded up: back-to-back
            // frames average exactly L + 24 byte-times. A frame that starts a whole cycle or
            // more after it (nothing was queued, or tready held the link) books from its own
            // start.
            if (8 * cyc >= wire_free) begin
              wire_free = ((8 * cyc >= wire_free + 8) ? 8 * cyc : wire_free) + sq_len[0] + 24
                        + knobs.pace_extra;
              src_busy = 1'b1;
              gap_left = sq_gap[0];
            end
          end else begin
            src_busy = 1'b1;
            gap_left = sq_gap[0];
          end
          if (src_busy) in_src_frame = 1'b1;
        end
        if (src_busy && gap_left > 0) begin
          gap_left--;
          drive_idle();
        end else if (src_busy) begin
          drv_tvalid <= 1'b1;
          drv_tdata  <= sq_data[0];
          drv_tkeep  <= sq_keep[0];
          drv_tlast  <= sq_last[0];
          drv_tuser  <= sq_user[0];
        end else begin
          drive_idle();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sink
  // ---------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (knobs.snk_en) begin
      if (tvalid === 1'b1 && !cur_ready) bp_cycles++;
      if (tvalid === 1'b1 && cur_pause) pause_cycles++;
      snk_cyc++;
      // Wire pacing: a frame's first beat books L + 24 byte-times from the later of its own
      // start and the end of the previous booking (the same carry rule as the source side);
      // its length is added at its last beat.
      if (rst_n !== 1'b1) begin
        snk_in_frame = 1'b0;
      end else if (tvalid === 1'b1 && tready === 1'b1) begin
        if (!snk_in_frame) begin
          snk_wire_free = (8 * snk_cyc >= snk_wire_free + 8) ? 8 * snk_cyc : snk_wire_free;
          snk_wire_free += 24;
          snk_in_frame = 1'b1;
        end
        for (int i = 0; i < 8; i++) if (tkeep[i]) snk_wire_free++;
        if (tlast === 1'b1) snk_in_frame = 1'b0;
      end
      cur_ready = (knobs.ready_pct >= 100) ? 1'b1 : ($urandom_range(99) < knobs.ready_pct);
      if (knobs.snk_pace_wire && !snk_in_frame && 8 * (snk_cyc + 1) < snk_wire_free)
        cur_ready = 1'b0;
      if (knobs.force_pause) begin
        cur_pause = 1'b1;
      end else if (!knobs.pause_en) begin
        cur_pause = 1'b0;
      end else if (pause_left == 0) begin
        cur_pause = !cur_pause;
        pause_left = cur_pause ? $urandom_range(knobs.pause_on_max, knobs.pause_on_min) :
            $urandom_range(knobs.pause_off_max, knobs.pause_off_min);
      end else begin
        pause_left--;
      end
      drv_tready <= cur_ready;
      drv_pause  <= cur_pause;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------------------
  bit                     m_in_frame = 1'b0;
  bit                     m_hdr_next = 1'b1;
  int unsigned            m_len = 0;
  bit                     m_stalled = 1'b0;
  logic            [63:0] m_s_data;
  logic            [ 7:0] m_s_keep;
  logic                   m_s_last;
  int unsigned            m_pause_run = 0;
  bit                     m_first_offered = 1'b0;  // a frame's first beat is offered, not taken
  longint unsigned        m_pause_starts = 0;
  realtime                m_t_first;

  function automatic void proto_error(string msg);
    if (err_q.size() < 64) err_q.push_back(msg);
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (m_in_frame) begin
        mon_discarded++;
        repeat (m_len) void'(mq_bytes.pop_back());
        // The header beat of the cut frame was queued already.
        if (knobs.hdr_first && !m_hdr_next) void'(mq_hdr.pop_back());
      end
      m_in_frame      = 1'b0;
      m_hdr_next      = 1'b1;
      m_len           = 0;
      m_stalled       = 1'b0;
      m_first_offered = 1'b0;
    end else begin
      if (knobs.snk_en) begin
        // Pause is a level; the port sees it pause_lag cycles late (its input register), so a
        // frame whose first beat is first offered after pause has been high for longer
        // started while paused. A first beat offered earlier and held by tready is not new.
        if (pause === 1'b1) m_pause_run++;
        else m_pause_run = 0;
        if (tvalid === 1'b1 && !m_in_frame && !m_first_offered) begin
          if (m_pause_run > knobs.pause_lag) begin
            m_pause_starts++;
            proto_error($sformatf(
                        "frame offered after pause had been high for %0d cycles", m_pause_run));
          end
        end
        m_first_offered = (tvalid === 1'b1) && (tready !== 1'b1) && !m_in_frame;
        if (m_stalled) begin
          if (tvalid !== 1'b1) proto_error("tvalid withdrawn before tready");
          else if (tdata !== m_s_data || tkeep !== m_s_keep || tlast !== m_s_last)
            proto_error("beat changed while stalled");
        end
        m_stalled = (tvalid === 1'b1) && (tready !== 1'b1);
        m_s_data  = tdata;
        m_s_keep  = tkeep;
        m_s_last  = tlast;
      end
      if (tvalid === 1'b1 && tready === 1'b1) begin
        last_activity = $realtime;
        if (!m_in_frame) begin
          m_in_frame = 1'b1;
          m_len      = 0;
          m_t_first  = $realtime;
        end
        if (knobs.hdr_first && m_hdr_next) begin
          mq_hdr.push_back(tdata);
          m_hdr_next = 1'b0;
          if (tkeep !== 8'hFF || (tlast === 1'b1 && !knobs.hdr_only_ok))
            proto_error("header beat with tlast or tkeep");
          if (tlast === 1'b1 && knobs.hdr_only_ok) begin
            // An inject frame that is only its header: a frame of 0 bytes (a runt).
            mq_len.push_back(0);
            mq_err.push_back(1'b0);
            mq_t_first.push_back(m_t_first);
            mq_t_last.push_back($realtime);
            mon_frames++;
            m_in_frame = 1'b0;
            m_hdr_next = 1'b1;
          end else if (tlast === 1'b1) begin
            m_in_frame = 1'b0;
            m_hdr_next = 1'b1;
            void'(mq_hdr.pop_back());
          end
        end else begin
          for (int i = 0; i < 8; i++) begin
            if (tkeep[i]) begin
              mq_bytes.push_back(tdata[8*i+:8]);
              m_len++;
            end
          end
          if (tlast !== 1'b1 && tkeep !== 8'hFF)
            proto_error($sformatf("tkeep %02x before tlast", tkeep));
          if (tlast === 1'b1) begin
            if (tkeep == 8'h00 || (tkeep & (tkeep + 8'h01)) != 8'h00)
              proto_error($sformatf("last-beat tkeep %02x not contiguous", tkeep));
            mq_len.push_back(m_len);
            mq_err.push_back(tuser === 1'b1);
            mq_t_first.push_back(m_t_first);
            mq_t_last.push_back($realtime);
            if (!knobs.hdr_first) mq_hdr.push_back('0);
            mon_frames++;
            mon_bytes += m_len;
            m_in_frame = 1'b0;
            m_hdr_next = 1'b1;
          end
        end
      end
    end
  end
endinterface
