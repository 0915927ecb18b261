// ita_route_model: the installed routes of the prefix-match engine as the reference model sees
// them, and the longest-prefix match over them. IPv4 prefixes are /0 to /32 of the 32-bit
// destination; IPv6 prefixes are /0 to /64 of the upper 64 bits of the 128-bit destination
// (the specification's limit). A route is its family, prefix and length, and the next-hop
// index it gives.
// The lookup is a plain search over the installed prefixes: one associative array per family
// and length, keyed by the masked prefix, tried from the longest length down; the first length
// whose masked address is installed wins. It knows nothing of the engine's trie, strides or
// node formats. Which inserts find room is the engine's answer; the model only follows it.
class ita_route_model;
  localparam int unsigned V4_BITS = 32;
  localparam int unsigned V6_BITS = 64;  // IPv6 prefixes up to /64 only

  // next hop of each installed route, by family (0 IPv4, 1 IPv6), length and masked prefix
  int unsigned routes  [2] [V6_BITS+1][bit [63:0]];
  int unsigned n_routes[2];

  function new();
    clear();
  endfunction

  static function int unsigned max_len(bit v6);
    return v6 ? V6_BITS : V4_BITS;
  endfunction

  // The upper len bits of a prefix or address of the family, the rest zero. An IPv4 value
  // sits in bits 31:0, an IPv6 value (its upper 64 bits) in bits 63:0.
  static function bit [63:0] mask(bit v6, bit [63:0] value, int unsigned len);
    bit          [63:0] keep;
    int unsigned        w;
    w = max_len(v6);
    if (len == 0) return '0;
    keep = ~64'(0) << (w - len);
    if (!v6) keep[63:32] = '0;
    return value & keep;
  endfunction

  function void clear();
    foreach (routes[f, l]) routes[f][l].delete();
    n_routes[0] = 0;
    n_routes[1] = 0;
  endfunction

  function bit exists(bit v6, bit [63:0] prefix, int unsigned len);
    return routes[v6][len].exists(mask(v6, prefix, len));
  endfunction

  // Adds a route or changes the next hop of an installed one.
  function void add(bit v6, bit [63:0] prefix, int unsigned len, int unsigned nexthop);
    bit [63:0] key;
    key = mask(v6, prefix, len);
    if (!routes[v6][len].exists(key)) n_routes[v6]++;
    routes[v6][len][key] = nexthop;
  endfunction

  function void remove(bit v6, bit [63:0] prefix, int unsigned len);
    bit [63:0] key;
    key = mask(v6, prefix, len);
    if (!routes[v6][len].exists(key)) return;
    routes[v6][len].delete(key);
    n_routes[v6]--;
  endfunction

  // Longest-prefix match of an address (IPv6: its upper 64 bits): hit, the matched length and
  // the route's next hop.
  function bit lookup(bit v6, bit [63:0] addr, output int unsigned len,
                      output int unsigned nexthop);
    for (int l = int'(max_len(v6)); l >= 0; l--) begin
      bit [63:0] key;
      key = mask(v6, addr, l);
      if (routes[v6][l].exists(key)) begin
        len     = l;
        nexthop = routes[v6][l][key];
        return 1'b1;
      end
    end
    len     = 0;
    nexthop = 0;
    return 1'b0;
  endfunction

  function int unsigned size(bit v6);
    return n_routes[v6];
  endfunction

  // A copy, for checking lookups against the route set before an update.
  function ita_route_model copy();
    ita_route_model c;
    c = new();
    foreach (routes[f, l]) begin
      foreach (routes[f][l][k]) c.routes[f][l][k] = routes[f][l][k];
    end
    c.n_routes = n_routes;
    return c;
  endfunction

  // Every installed route of a family, as parallel lists, for targeted lookups.
  function void list(bit v6, ref bit [63:0] prefixes[$], ref int unsigned lens[$]);
    prefixes.delete();
    lens.delete();
    for (int l = 0; l <= int'(max_len(v6)); l++) begin
      foreach (routes[v6][l][k]) begin
        prefixes.push_back(k);
        lens.push_back(l);
      end
    end
  endfunction
endclass
