// ita_mac_table_model: the MAC/VLAN table as the reference model sees it: exactly the entries
// the test installed through the table access (when the block answered TBL_OK) or that
// learning created, keyed by {vid, mac}. No hashing is modelled: whether an insert finds room
// is the block's answer; the model only follows it.
class ita_mac_table_model;
  ita_pkg::ita_mac_entry_t entries[bit [59:0]];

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
  endfunction

  function bit lookup(logic [11:0] vid, logic [47:0] mac, output ita_pkg::ita_mac_entry_t e);
    e = '0;
    if (!entries.exists(key(vid, mac))) return 1'b0;
    e = entries[key(vid, mac)];
    return 1'b1;
  endfunction

  function void clear();
    entries.delete();
  endfunction

  function int unsigned size();
    return entries.num();
  endfunction
endclass
