// ita_port_agent: everything the testbench attaches to one MAC port: the ingress driver and
// monitor on the rx stream, the egress sink (tready, pause) and monitor on the tx stream.
// poll(), called by the environment every few cycles, copies the knobs to the interfaces and
// collects complete frames: rx_mon.out feeds the model, tx_mon.out the scoreboard. The beats
// themselves are handled by the interfaces' own logic.
class ita_port_agent;
  int unsigned        port;
  ita_port_driver     drv;
  ita_port_rx_monitor rx_mon;
  ita_port_sink       sink;
  ita_port_tx_monitor tx_mon;

  function new(virtual ita_axis_if rx_vif, virtual ita_axis_if tx_vif, int unsigned port,
               bit is_cpu = 1'b0);
    this.port = port;
    drv       = new(rx_vif, port, is_cpu);
    rx_mon    = new(rx_vif, port, is_cpu);
    sink      = new(tx_vif, port);
    tx_mon    = new(tx_vif, port, is_cpu);
    drv.sync();
    sink.sync();
  endfunction

  function void poll();
    drv.sync();
    sink.sync();
    rx_mon.poll();
    tx_mon.poll();
  endfunction

  // Frame and byte counts of both monitors back to zero (a reset of the block).
  function void clear_counts();
    rx_mon.frames = 0;
    tx_mon.frames = 0;
    tx_mon.bytes  = 0;
  endfunction

  function void send(ita_frame f);
    f.port = port;
    drv.queue(f);
  endfunction
endclass
