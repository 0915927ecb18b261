// ita_port_rx_monitor: hands the frames that were actually transferred on one ingress stream
// (MAC port or CPU inject) to the reference model. The interface collects the beats; a frame
// is complete at tlast, its error is the tuser of that beat only; on the CPU stream the first
// beat is the ita_inject_hdr_t. A frame cut by a reset never appears. poll() moves the
// complete frames into out.
class ita_port_rx_monitor;
  virtual ita_axis_if vif;
  int unsigned        port;
  bit                 is_cpu;
  ita_frame           out    [$];
  longint unsigned    frames      = 0;

  function new(virtual ita_axis_if vif, int unsigned port, bit is_cpu);
    this.vif              = vif;
    this.port             = port;
    this.is_cpu           = is_cpu;
    vif.knobs.hdr_first   = is_cpu;
    vif.knobs.hdr_only_ok = is_cpu;
  endfunction

  // Takes one complete frame out of the interface's monitor queue.
  static function ita_frame take(virtual ita_axis_if vif, int unsigned port, bit is_cpu);
    ita_frame    f;
    int unsigned n;
    f        = new();
    f.port   = port;
    f.is_cpu = is_cpu;
    n        = vif.mq_len.pop_front();
    for (int unsigned i = 0; i < n; i++) f.data.push_back(vif.mq_bytes.pop_front());
    f.err = vif.mq_err.pop_front();
    if (is_cpu) f.err = 1'b0;
    f.inj     = ita_pkg::ita_inject_hdr_t'(vif.mq_hdr[0]);
    f.trap    = ita_pkg::ita_trap_hdr_t'(vif.mq_hdr.pop_front());
    f.t_first = vif.mq_t_first.pop_front();
    f.t_last  = vif.mq_t_last.pop_front();
    return f;
  endfunction

  function void poll();
    while (vif.mq_len.size() > 0) begin
      out.push_back(take(vif, port, is_cpu));
      frames++;
    end
    while (vif.err_q.size() > 0) begin
      ita_log::error($sformatf("ingress %0d: %s", port, vif.err_q.pop_front()));
    end
  endfunction
endclass
