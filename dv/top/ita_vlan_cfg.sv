// ita_vlan_cfg: 802.1Q bridging set-up for the top-level tests, through the AXI4-Lite agent
// (VLAN_CTRL at 0x0E00 and the indirect table access to TBL_VLAN), keeping the resolver model's
// VLAN table and enable in step with every write the block took. Entry layout (action resolver
// chapter, "802.1Q bridging"): bits 8:0 member ports, 17:9 untagged ports, 18 learn.
class ita_vlan_cfg;

  ita_env env;

  function new(ita_env env);
    this.env = env;
  endfunction

  task automatic set_enable(bit enable);
    logic [31:0] v;
    env.regs.wr(A_VLAN_CTRL, {31'h0, enable});
    env.regs.rd(A_VLAN_CTRL, v);
    if (v != {31'h0, enable}) ita_log::error($sformatf("VLAN_CTRL reads %08x", v));
    env.model.res.vlan_enable = enable;
  endtask

  static function logic [31:0] entry_bits(logic [15:0] member, logic [15:0] untagged, bit learn);
    return {13'h0, learn, untagged[8:0], member[8:0]};
  endfunction

  // Writes VLAN vid and reads it back; a VID past the table must answer TBL_ERR_RANGE.
  task automatic write_vlan(int unsigned vid, logic [15:0] member, logic [15:0] untagged,
                            bit learn);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] idx;
    logic                     [127:0] rd;
    logic                     [ 31:0] w;
    logic                     [ 15:0] ports;
    bit                               legal;
    w     = entry_bits(member, untagged, learn);
    legal = (vid < env.cfg.vlans);
    env.regs.tbl(ita_pkg::TBL_VLAN, ita_pkg::TBL_OP_WRITE, 24'(vid), 128'(w), 1, 0, 1'b0, resp, st,
                 idx, rd);
    if (st != (legal ? ita_pkg::TBL_OK : ita_pkg::TBL_ERR_RANGE)) begin
      ita_log::error($sformatf("TBL_VLAN write of %0d: status %s", vid, st.name()));
    end
    if (st != ita_pkg::TBL_OK) return;
    env.model.res.write_vlan(vid, w);
    env.regs.tbl(ita_pkg::TBL_VLAN, ita_pkg::TBL_OP_READ, 24'(vid), '0, 0, 1, 1'b0, resp, st, idx,
                 rd);
    ports = 16'((1 << (env.np + 1)) - 1);
    if (st != ita_pkg::TBL_OK || rd[31:0] != entry_bits(
            member & ports, untagged & ports, learn
        )) begin
      ita_log::error($sformatf("TBL_VLAN read of %0d: status %s data %08x", vid, st.name(), rd[31:0]
                     ));
    end
  endtask
endclass
