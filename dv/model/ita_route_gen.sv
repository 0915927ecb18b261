// ita_route_gen: random route sets for the prefix-match tests, drawn on the testbench's seeded
// generator ($urandom). Each call of next() gives one route not given before (since clear()):
// family, prefix, length and a next hop below n_nexthops.
// Length mixes (the specification's capacity holds for prefixes of any distribution):
//   MIX_REALISTIC  IPv4 mostly /24 with /16 to /23 and a few shorter (/8 to /15); IPv6 mostly
//                  /48, /56 and /64 with some /32 to /44. Prefixes are uniform over the
//                  unicast space (IPv4 1.0.0.0 to 223.255.255.255, IPv6 2000::/3): spread
//                  prefixes share the fewest nodes near the root, clustered ones (below)
//                  need the most nodes in the deep levels.
//   MIX_NESTED     chains of nested prefixes of one address at several lengths.
//   MIX_EXTREMES   the default route /0 and host-length routes (/32, /64) among /1 and the
//                  longest lengths but one.
//   MIX_EVERY_LEN  every length from /0 to the family's longest, uniformly.
// Clustered sets (the capacity of the specification holds for prefixes of any distribution):
//   MIX_SEQ_24     IPv4 consecutive /24s from 10.0.0.0; IPv6 consecutive /64s from
//                  2001:db8::/64.
//   MIX_HOSTS      IPv4 /32 host routes, four in each /24 (one at random in each quarter of
//                  it), the /24s consecutive from 10.1.0.0 (1,024 routes in each /16); IPv6
//                  /64s, four in each /60 in the same way, the /60s consecutive from
//                  2001:db8::/60.
//   MIX_CLUSTER    IPv4 random /32s inside one random /16; IPv6 random /64s inside one random
//                  /48 of 2000::/3 (drawn again at clear()).
class ita_route_gen;
  typedef enum int {
    MIX_REALISTIC,
    MIX_NESTED,
    MIX_EXTREMES,
    MIX_EVERY_LEN,
    MIX_SEQ_24,
    MIX_HOSTS,
    MIX_CLUSTER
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
  // Clustered sets: routes given so far, and the cluster's prefix (MIX_CLUSTER)
  int unsigned        n_seq      [2];
  bit          [63:0] cluster    [2];

  function new(mix_e mix, int unsigned n_nexthops);
    this.mix        = mix;
    this.n_nexthops = n_nexthops;
    clear();
  endfunction

  function void clear();
    foreach (given[f, l]) given[f][l].delete();
    chain_lens[0].delete();
    chain_lens[1].delete();
    n_seq      = '{0, 0};
    cluster[0] = random_unicast(1'b0) & 64'hFFFF_0000;
    cluster[1] = random_unicast(1'b1) & 64'hFFFF_FFFF_FFFF_0000;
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
      MIX_SEQ_24: begin
        addr = v6 ? 64'h2001_0db8_0000_0000 + 64'(n_seq[v6]) :
            64'h0A00_0000 + (64'(n_seq[v6]) << 8);
        n_seq[v6]++;
        return v6 ? 64 : 24;
      end
      MIX_HOSTS: begin
        // Route n: the (n / 4)-th /24 (/60); its host number random in quarter n % 4 of it,
        // so that the four differ.
        bit [63:0] group;
        bit [63:0] quarter;
        group = 64'(n_seq[v6]) >> 2;
        quarter = 64'(n_seq[v6]) & 64'd3;
        addr = v6 ? 64'h2001_0db8_0000_0000 + (group << 4) + (quarter << 2) + 64'($urandom_range(3))
            : 64'h0A01_0000 + (group << 8) + (quarter << 6) + 64'($urandom_range(63));
        n_seq[v6]++;
        return maxl;
      end
      MIX_CLUSTER: begin
        addr = v6 ? cluster[1] | 64'($urandom_range(65535)) :
            cluster[0] | 64'($urandom_range(65535));
        return maxl;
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
