// ita_frame: one frame as driven on or observed at a stream of the block.
// data holds the stream bytes (no FCS, no CPU header); port is the ingress port for a driven
// or received frame and the egress port for a transmitted one (the CPU port is NP). The CPU
// header of an injected or trapped frame is kept apart in inj / trap. Times are the simulation
// times (ps) of the first and last beat transfer. desc names the header stack for coverage
// and messages; stack_kind and the size bin are filled by the sequence that built the frame.
class ita_frame;
  byte unsigned data[$];
  int unsigned port;
  bit err;  // tuser set on the last beat
  bit err_mid;  // tuser set on a beat before the last (must be ignored)
  int unsigned err_beat;
  bit is_cpu;
  ita_pkg::ita_inject_hdr_t inj;
  ita_pkg::ita_trap_hdr_t trap;
  longint unsigned id;
  int unsigned stack_kind;
  string desc;
  realtime t_first;
  realtime t_last;

  static longint unsigned next_id = 0;

  function new();
    id         = next_id++;
    port       = 0;
    err        = 1'b0;
    err_mid    = 1'b0;
    err_beat   = 0;
    is_cpu     = 1'b0;
    inj        = '0;
    trap       = '0;
    stack_kind = 0;
    desc       = "";
    t_first    = 0;
    t_last     = 0;
  endfunction

  function int unsigned len();
    return data.size();
  endfunction

  function ita_frame copy();
    ita_frame c;
    c            = new();
    c.data       = data;
    c.port       = port;
    c.err        = err;
    c.err_mid    = err_mid;
    c.err_beat   = err_beat;
    c.is_cpu     = is_cpu;
    c.inj        = inj;
    c.trap       = trap;
    c.id         = id;
    c.stack_kind = stack_kind;
    c.desc       = desc;
    c.t_first    = t_first;
    c.t_last     = t_last;
    return c;
  endfunction

  // Cheap content signature used to find candidate matches before a byte compare.
  function int unsigned signature();
    int unsigned h;
    h = 32'h811C9DC5 ^ data.size();
    foreach (data[i]) h = (h ^ data[i]) * 32'h01000193;
    return h;
  endfunction

  function bit same_bytes(ita_frame other);
    if (other.data.size() != data.size()) return 1'b0;
    foreach (data[i]) if (data[i] != other.data[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Index of the first differing byte, or -1.
  function int first_diff(ita_frame other);
    int n;
    n = (other.data.size() < data.size()) ? other.data.size() : data.size();
    for (int i = 0; i < n; i++) if (data[i] != other.data[i]) return i;
    if (other.data.size() != data.size()) return n;
    return -1;
  endfunction

  function string hex(int unsigned max_bytes = 32);
    string s;
    s = "";
    for (int i = 0; i < data.size() && i < max_bytes; i++) s = {s, $sformatf("%02x", data[i])};
    if (data.size() > max_bytes) s = {s, "..."};
    return s;
  endfunction

  function string sprint();
    return $sformatf("frame#%0d port %0d len %0d err %0d %s [%s]", id, port, data.size(), err, desc,
                     hex(24));
  endfunction
endclass
