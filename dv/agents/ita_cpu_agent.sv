// ita_cpu_agent: the CPU side of the block: the inject driver and monitor (every frame
// preceded by its ita_inject_hdr_t beat; the block may back-pressure) and the trap sink and
// monitor (every frame preceded by its ita_trap_hdr_t beat). The CPU port's index is NP.
class ita_cpu_agent extends ita_port_agent;
  function new(virtual ita_axis_if inj_vif, virtual ita_axis_if trap_vif, int unsigned port);
    super.new(inj_vif, trap_vif, port, 1'b1);
    drv.pace_wire = 1'b0;
  endfunction

  // Queues a frame for injection with the given header.
  function void inject(ita_frame f, ita_pkg::ita_inject_hdr_t hdr);
    f.port   = port;
    f.is_cpu = 1'b1;
    f.inj    = hdr;
    drv.queue(f);
  endfunction
endclass
