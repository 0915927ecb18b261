// ita_station: one address the traffic sequences send to: a MAC/VLAN key and the port the
// test installed it on (the CPU port for a trap-to-CPU entry).
class ita_station;
  logic        [11:0] vid;
  logic        [47:0] mac;
  int unsigned        port;
  bit                 is_static;

  function new(logic [11:0] vid, logic [47:0] mac, int unsigned port, bit is_static = 1'b1);
    this.vid       = vid;
    this.mac       = mac;
    this.port      = port;
    this.is_static = is_static;
  endfunction
endclass
