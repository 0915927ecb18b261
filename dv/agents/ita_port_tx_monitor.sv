// ita_port_tx_monitor: hands the frames the block transmits on one egress stream (a MAC port,
// or the CPU trap stream with its ita_trap_hdr_t beat first) to the scoreboard. The interface
// collects the beats and checks the AXI4-Stream rules on the block's side (see ita_axis_if);
// here a trap header is checked: frame_len equals the bytes that follow, reserved bits zero.
// Pause (egress dispatcher chapter, "Pause"): the port registers its pause input once, so no
// frame may be newly offered once pause has been high for more than pause_lag = 1 cycle; the
// interface checks every first beat and reports a violation as an error.
// A frame cut by a core reset ends short of its trap header's frame_len (egress dispatcher
// chapter, "Core reset under traffic"): while allow_short is set, a shorter frame is not an
// error (the test that cuts it checks its bytes).
// poll() moves the complete frames into out and reports the interface's protocol errors.
class ita_port_tx_monitor;
  virtual ita_axis_if vif;
  int unsigned        port;
  bit                 is_cpu;
  int unsigned        pause_lag       = 1;
  bit                 allow_short     = 1'b0;
  ita_frame           out        [$];
  longint unsigned    frames          = 0;
  longint unsigned    bytes           = 0;

  function new(virtual ita_axis_if vif, int unsigned port, bit is_cpu);
    this.vif            = vif;
    this.port           = port;
    this.is_cpu         = is_cpu;
    vif.knobs.hdr_first = is_cpu;
  endfunction

  function void poll();
    vif.knobs.pause_lag = pause_lag;
    while (vif.mq_len.size() > 0) begin
      ita_frame f;
      f = ita_port_rx_monitor::take(vif, port, is_cpu);
      if (is_cpu) check_trap_header(f);
      frames++;
      bytes += f.len();
      out.push_back(f);
    end
    while (vif.err_q.size() > 0) begin
      ita_log::error($sformatf("egress %0d: %s", port, vif.err_q.pop_front()));
    end
  endfunction

  function void check_trap_header(ita_frame f);
    if (f.trap.frame_len != f.len() && !(allow_short && f.len() < f.trap.frame_len)) begin
      ita_log::error($sformatf(
                     "CPU trap header frame_len %0d, %0d bytes followed", f.trap.frame_len, f.len()
                     ));
    end
    if (f.trap.reserved_hi != 0 || f.trap.reserved_len != 0 || f.trap.reserved_b15 != 0 ||
        f.trap.reserved_b4 != 0) begin
      ita_log::error($sformatf("CPU trap header reserved bits set %016x", 64'(f.trap)));
    end
  endfunction
endclass
