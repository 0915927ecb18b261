// ita_mac_table_model: the MAC/VLAN table as the reference model sees it: exactly the entries
// the test installed through the table access (when the block answered TBL_OK) or that
// learning created, keyed by {vid, mac}. No hashing is modelled: whether an insert finds room
// is the block's answer; the model only follows it.
class ita_mac_table_model;
  ita_pkg::ita_mac_entry_t entries[bit [59:0]];
  // Entry index of each installed key, as the block's table access answered the insert (for
  // the packet tracer's exact-match fields); a learned entry's index is not known.
  int unsigned             index[bit   [59:0]];

  static function bit [59:0] key(logic [11:0] vid, logic [47:0] mac);
    return {vid, mac};
  endfunction

  function void insert(logic [11:0] vid, logic [47:0] mac, int unsigned port, bit is_static);
    ita_pkg::ita_mac_entry_t e;
    e.valid                = 1'b1;
    e.is_static            = is_static;
    e.key.vid              = vid;
    e.key.mac              = mac;
    e.port                 = ita_pkg::ita_port_t'(port);
    entries[key(vid, mac)] = e;
  endfunction

  function void remove(logic [11:0] vid, logic [47:0] mac);
    if (entries.exists(key(vid, mac))) entries.delete(key(vid, mac));
    if (index.exists(key(vid, mac))) index.delete(key(vid, mac));
  endfunction

  function bit lookup(logic [11:0] vid, logic [47:0] mac, output ita_pkg::ita_mac_entry_t e);
    e = '0;
    if (!entries.exists(key(vid, mac))) return 1'b0;
    e = entries[key(vid, mac)];
    return 1'b1;
  endfunction

  // Valid non-static entries of a port (the engine's learned entries).
  function int unsigned learned(int unsigned port);
    int unsigned n;
    n = 0;
    foreach (entries[k]) if (!entries[k].is_static && entries[k].port == port) n++;
    return n;
  endfunction

  // Hardware learning with the learn rules: a static entry is never changed, an entry with
  // the same port is left alone, a new entry or a move onto a port at its learn limit is
  // refused. Returns 0 nothing, 1 new entry, 2 station move, 3 refused for the limit.
  function int unsigned learn(logic [11:0] vid, logic [47:0] mac, int unsigned port,
                              int unsigned limit);
    ita_pkg::ita_mac_entry_t e;
    if (lookup(vid, mac, e) && (e.is_static || e.port == port)) return 0;
    if (learned(port) >= limit) return 3;
    if (e.valid) begin
      e.port                 = ita_pkg::ita_port_t'(port);
      entries[key(vid, mac)] = e;
      return 2;
    end
    insert(vid, mac, port, 1'b0);
    return 1;
  endfunction

  // The aging sweeper after two sweeps without a source hit: every non-static entry gone.
  function int unsigned age_all();
    bit [59:0] gone[$];
    foreach (entries[k]) if (!entries[k].is_static) gone.push_back(k);
    foreach (gone[i]) begin
      entries.delete(gone[i]);
      if (index.exists(gone[i])) index.delete(gone[i]);
    end
    return gone.size();
  endfunction

  function void clear();
    entries.delete();
    index.delete();
  endfunction

  function int unsigned size();
    return entries.num();
  endfunction
endclass
