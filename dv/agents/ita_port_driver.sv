// ita_port_driver: sends frames on one ingress stream (a MAC port, or the CPU inject stream
// with its ita_inject_hdr_t beat first) through the bus-functional logic of ita_axis_if.
// queue() turns a frame into beats: tkeep all ones but on the last beat, tuser on the last
// beat of an errored frame and, for err_mid frames, on one earlier beat (which the block must
// ignore); random idle cycles before a frame (frame_gap_pct) and before any beat (gap_pct,
// also inside a frame). Pacing at 25G wire timing (pace_wire) and hold (nothing new starts)
// are applied by the interface; sync() copies the knobs to it.
class ita_port_driver;
  virtual ita_axis_if vif;
  int unsigned        port;
  bit                 is_cpu;

  bit                 pace_wire     = 1'b1;
  int unsigned        pace_extra    = 0;  // byte-times added to each frame's wire time
  bit                 hold          = 1'b0;
  int unsigned        gap_pct       = 0;
  int unsigned        gap_max       = 3;
  int unsigned        frame_gap_pct = 0;
  int unsigned        frame_gap_max = 16;
  longint unsigned    frames_queued = 0;

  function new(virtual ita_axis_if vif, int unsigned port, bit is_cpu);
    this.vif    = vif;
    this.port   = port;
    this.is_cpu = is_cpu;
  endfunction

  function void sync();
    vif.knobs.src_en     = 1'b1;
    vif.knobs.pace_wire  = pace_wire && !is_cpu;
    vif.knobs.pace_extra = pace_extra;
    vif.knobs.hold       = hold;
  endfunction

  // Frames queued and neither sent nor lost to a reset.
  function int unsigned pending();
    return frames_queued - vif.src_frames - vif.src_aborted;
  endfunction

  function void push_beat(logic [63:0] d, logic [7:0] k, bit last, bit user, int unsigned gap,
                          int unsigned flen);
    vif.sq_data.push_back(d);
    vif.sq_keep.push_back(k);
    vif.sq_last.push_back(last);
    vif.sq_user.push_back(user);
    vif.sq_gap.push_back(gap);
    vif.sq_len.push_back(flen);
  endfunction

  function void queue(ita_frame f);
    int unsigned nb;
    int unsigned len;
    int unsigned first_gap;
    len = f.len();
    nb  = (len + 7) / 8;
    sync();
    first_gap = 0;
    if (frame_gap_pct != 0 && $urandom_range(99) < frame_gap_pct) begin
      first_gap = $urandom_range(frame_gap_max, 1);
    end
    if (is_cpu) begin
      // A frame of no bytes is the header beat alone, with tlast (a runt for the block).
      push_beat(64'(f.inj), 8'hFF, nb == 0, 1'b0, first_gap, len + 8);
      first_gap = 0;
    end
    for (int unsigned b = 0; b < nb; b++) begin
      logic        [63:0] d;
      logic        [ 7:0] k;
      int unsigned        gap;
      d = {$urandom(), $urandom()};
      k = 8'hFF;
      for (int unsigned i = 0; i < 8; i++) begin
        if (8 * b + i < len) d[8*i+:8] = f.data[8*b+i];
        else k[i] = 1'b0;
      end
      gap = (b == 0) ? first_gap : 0;
      if (gap_pct != 0 && $urandom_range(99) < gap_pct) gap += $urandom_range(gap_max, 1);
      push_beat(d, k, b == nb - 1,
                is_cpu ? 1'b0 : ((b == nb - 1) ? f.err : (f.err_mid && b == f.err_beat)), gap,
                (b == 0 && !is_cpu) ? len : 0);
    end
    frames_queued++;
  endfunction
endclass
