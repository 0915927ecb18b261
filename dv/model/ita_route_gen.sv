// ita_route_gen: random route sets for the prefix-match tests, drawn on the testbench's seeded
// generator ($urandom). Each call of next() gives one route not given before (since clear()):
// family, prefix, length and a next hop below n_nexthops.
// Length mixes (the specification's capacity is stated for the realistic mix):
//   MIX_REALISTIC  IPv4 mostly /24 with /16 to /23 and a few shorter (/8 to /15); IPv6 mostly
//                  /48, /56 and /64 with some /32 to /44. Prefixes are uniform over the
//                  unicast space (IPv4 1.0.0.0 to 223.255.255.255, IPv6 2000::/3): spread
//                  prefixes share the fewest trie nodes, the hard case for capacity.
//   MIX_NESTED     chains of nested prefixes of one address at several lengths.
//   MIX_EXTREMES   the default route /0 and host-length routes (/32, /64) among /1 and the
//                  longest lengths but one.
//   MIX_EVERY_LEN  every length from /0 to the family's longest, uniformly.
class ita_route_gen;
  typedef enum int {
    MIX_REALISTIC,
    MIX_NESTED,
    MIX_EXTREMES,
    MIX_EVERY_LEN
  } mix_e;

  typedef struct {
    bit          v6;
    bit [63:0]   prefix;
    int unsigned len;
    int unsigned nexthop;
  } route_t;

  mix_e               mix;
  int unsigned        n_nexthops;
  bit                 given      [2] [ita_route_model::V6_BITS+1][bit [63:0]];
  // MIX_NESTED: the address of the chain being grown and its remaining lengths
  bit          [63:0] chain_addr [2];
  int unsigned        chain_lens [2] [                         $];

  function new(mix_e mix, int unsigned n_nexthops);
    this.mix        = mix;
    this.n_nexthops = n_nexthops;
    clear();
  endfunction

  function void clear();
    foreach (given[f, l]) given[f][l].delete();
    chain_lens[0].delete();
    chain_lens[1].delete();
  endfunction

  // Forget one route, so that it may be given again (after its deletion).
  function void forget(route_t r);
    bit [63:0] key;
    key = ita_route_model::mask(r.v6, r.prefix, r.len);
    if (given[r.v6][r.len].exists(key)) given[r.v6][r.len].delete(key);
  endfunction

  // A weighted pick: weights[i] for lengths lens[i].
  static function int unsigned pick(int unsigned lens[$], int unsigned weights[$]);
    int unsigned total;
    int unsigned r;
    total = 0;
    foreach (weights[i]) total += weights[i];
    r = $urandom_range(total - 1);
    foreach (weights[i]) begin
      if (r < weights[i]) return lens[i];
      r -= weights[i];
    end
    return lens[lens.size()-1];
  endfunction

  // Realistic IPv4 lengths (percent): /24 58, /23 10, /22 11, /21 5, /20 4, /19 3, /18 2,
  // /17 2, /16 2, /8 to /15 3 together.
  static function int unsigned v4_realistic_len();
    int unsigned lens   [$] = '{24, 23, 22, 21, 20, 19, 18, 17, 16, 0};
    int unsigned weights[$] = '{58, 10, 11, 5, 4, 3, 2, 2, 2, 3};
    int unsigned l;
    l = pick(lens, weights);
    if (l == 0) l = $urandom_range(15, 8);
    return l;
  endfunction

  // Realistic IPv6 lengths (percent): /48 45, /56 12, /64 15, /32 10, /33 to /44 18 (/36, /40
  // and /44 most).
  static function int unsigned v6_realistic_len();
    int unsigned lens   [$] = '{48, 56, 64, 32, 36, 40, 44, 0};
    int unsigned weights[$] = '{45, 12, 15, 10, 4, 5, 5, 4};
    int unsigned l;
    l = pick(lens, weights);
    if (l == 0) l = $urandom_range(43, 33);
    return l;
  endfunction

  static function bit [63:0] random_unicast(bit v6);
    bit [63:0] a;
    a = {$urandom(), $urandom()};
    if (!v6) begin
      a[63:32] = '0;
      a[31:24] = 8'($urandom_range(223, 1));
    end else begin
      a[63:61] = 3'b001;  // 2000::/3
    end
    return a;
  endfunction

  function int unsigned draw_len(bit v6, output bit [63:0] addr);
    int unsigned maxl;
    maxl = ita_route_model::max_len(v6);
    addr = random_unicast(v6);
    case (mix)
      MIX_REALISTIC: return v6 ? v6_realistic_len() : v4_realistic_len();
      MIX_NESTED: begin
        int unsigned l;
        // A chain: the lengths of one address from short to the longest, in random steps.
        if (chain_lens[v6].size() == 0) begin
          int unsigned step;
          chain_addr[v6] = addr;
          step           = $urandom_range(8, 1);
          for (int unsigned k = $urandom_range(step); k <= maxl; k += step) begin
            chain_lens[v6].push_back(k);
          end
          chain_lens[v6].shuffle();
        end
        l    = chain_lens[v6].pop_front();
        addr = chain_addr[v6];
        return l;
      end
      MIX_EXTREMES: begin
        int unsigned lens   [$];
        int unsigned weights[$];
        lens    = '{0, 1, maxl - 1, maxl};
        weights = '{5, 5, 45, 45};
        return pick(lens, weights);
      end
      default:       return $urandom_range(maxl);
    endcase
  endfunction

  // The next new route of a family; ok = 0 when no new one was found in many tries (a short
  // length whose prefixes are all given).
  function bit next(bit v6, output route_t r);
    for (int t = 0; t < 1000; t++) begin
      bit          [63:0] addr;
      bit          [63:0] key;
      int unsigned        len;
      len = draw_len(v6, addr);
      key = ita_route_model::mask(v6, addr, len);
      if (given[v6][len].exists(key)) continue;
      given[v6][len][key] = 1'b1;
      r.v6                = v6;
      r.prefix            = key;
      r.len               = len;
      r.nexthop           = $urandom_range(n_nexthops - 1);
      return 1'b1;
    end
    r = '{default: 0};
    return 1'b0;
  endfunction

  // An address to look up: inside an installed route (targeted; a random suffix below its
  // length, so that a longer nested route may win) or random over the family's space.
  static function bit [63:0] target_addr(bit v6, bit [63:0] prefix, int unsigned len);
    bit          [63:0] a;
    bit          [63:0] keep;
    int unsigned        w;
    w = ita_route_model::max_len(v6);
    a = {$urandom(), $urandom()};
    if (!v6) a[63:32] = '0;
    if (len == 0) return a;
    keep = ~64'(0) << (w - len);
    if (!v6) keep[63:32] = '0;
    return (prefix & keep) | (a & ~keep);
  endfunction
endclass
