// ita_lag_model: the link-aggregation groups of the reference model, as the load-balancing
// chapter defines them ("Link aggregation"): the member entries and buckets as written through
// TBL_LAG_GROUP and TBL_LAG_BUCKET (an entry never written is zero), the member disables of
// LAG_MEMBER_DISABLE, the member port map (the lowest group wins), the member choice of a
// frame's hash on bits 16 and up (the member and its port), and the flood mask. While a disable register changes under
// traffic, disable_alt holds its other value: a frame may take the member of either.
class ita_lag_model;
  ita_pkg::ita_cfg_t       cfg;
  int unsigned             members;
  int unsigned             buckets;
  logic              [4:0] member[int unsigned];  // {enable, port} by group * members + member
  int unsigned             bucket[int unsigned];  // member by group * buckets + bucket
  logic              [7:0] disable_bits[int unsigned];  // LAG_MEMBER_DISABLE[k]
  logic              [7:0] disable_alt[int unsigned];  // the other value of a register in change

  function new(ita_pkg::ita_cfg_t cfg);
    this.cfg     = cfg;
    this.members = cfg.lag_members;
    this.buckets = ita_lb_pkg::lb_lag_buckets(cfg);
    reset();
  endfunction

  function void reset();
    member.delete();
    bucket.delete();
    disable_bits.delete();
    disable_alt.delete();
  endfunction

  function logic [4:0] entry(int unsigned g, int unsigned m);
    return member.exists(g * members + m) ? member[g*members+m] : '0;
  endfunction

  // The group port p is a member port of (the lowest one), or -1.
  function int group_of(int unsigned p);
    if (p >= cfg.num_ports) return -1;
    for (int unsigned g = 0; g < cfg.lag_groups; g++) begin
      for (int unsigned m = 0; m < members; m++) begin
        logic [4:0] e;
        e = entry(g, m);
        if (e[4] && e[3:0] == p) return int'(g);
      end
    end
    return -1;
  endfunction

  // Two ports are one station port: equal, or member ports of one group.
  function bit same_port(int unsigned a, int unsigned b);
    int ga;
    ga = group_of(a);
    if (a == b) return 1'b1;
    return ga >= 0 && ga == group_of(b);
  endfunction

  // The member of group g chosen for a frame of hash h, or -1 (no enabled member); alt: under
  // the other value of a disable register in change.
  function int choose_member(int unsigned g, logic [31:0] h, bit alt);
    logic        [15:0] en;
    logic        [ 7:0] dis;
    int unsigned        b;
    int                 m;
    dis = disable_bits.exists(g) ? disable_bits[g] : '0;
    if (alt && disable_alt.exists(g)) dis = disable_alt[g];
    en = '0;
    for (int unsigned k = 0; k < members; k++) begin
      logic [4:0] e;
      e     = entry(g, k);
      en[k] = e[4] && e[3:0] < cfg.num_ports && !dis[k];
    end
    b = (h >> ita_lb_pkg::LAG_HASH_LSB) & (buckets - 1);
    m = ita_hash_model::choose(bucket.exists(g * buckets + b) ? bucket[g*buckets+b] : 0, en,
                               members);
    return m;
  endfunction

  // The port group g's chosen member sends a frame of hash h to, or -1 (no enabled member).
  function int choose(int unsigned g, logic [31:0] h, bit alt);
    int m;
    m = choose_member(g, h, alt);
    if (m < 0) return -1;
    return int'(entry(g, m) [3:0]);
  endfunction

  // The egress port of destination port p for a frame of hash h: p itself when it is no member
  // port, else its group's chosen member (-1: the group has no enabled member).
  function int resolve(int unsigned p, logic [31:0] h, bit alt);
    int g;
    g = group_of(p);
    if (g < 0) return int'(p);
    return choose(g, h, alt);
  endfunction

  // The ports a flood without a group may copy to: every port but the member ports that are not
  // their group's chosen member and the member ports of the ingress port's group.
  function bit [15:0] flood_mask(logic [31:0] h, int unsigned src);
    bit [15:0] mask;
    int        sg;
    mask = '1;
    sg   = group_of(src);
    for (int unsigned p = 0; p < cfg.num_ports; p++) begin
      int g;
      g = group_of(p);
      if (g < 0) continue;
      if (g == sg || choose(g, h, 1'b0) != int'(p)) mask[p] = 1'b0;
    end
    return mask;
  endfunction
endclass
