// ita_em_learn_rules: learn rules and accounting of the exact-match control (ita_em_ctrl).
// Rules: a learn leaves a static entry and an entry of its own port alone (no-op), moves a
// non-static entry of another port to its port (the updated entry), and is refused when its
// port is at the learn limit. Accounting: from the sequencer's write step (the entry it wrote
// and the entry it removed) the learned-entry updates of ita_em_learn_stats, and the learn and
// age event pulses (new entry, station move, refused at the limit, no room, age deletion).
// Latency: rules combinational; updates and events registered, one cycle after the write.
// Handshakes: pulses only.
module ita_em_learn_rules
  import ita_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input logic i_clk,
    input logic i_rst_n,
    // learn rules on the entry found for the learn's key
    input ita_mac_entry_t i_found_entry,
    input ita_port_t i_learn_port,
    input logic [NA-1:0] i_at_limit,  // per port: learned entries at the learn limit
    output ita_mac_entry_t o_learn_update,  // the found entry moved to the learn's port
    output logic o_learn_noop,  // static, or already on the learn's port
    output logic o_learn_at_limit,  // the learn's port is at its limit
    // the sequencer's operation and write step
    input logic i_op_learn,
    input logic i_op_age,
    input logic i_op_move,  // the learn found its key (a station move)
    input logic i_written,  // pulse: the write step ends
    input ita_mac_entry_t i_wr_entry,  // entry written
    input ita_mac_entry_t i_old_entry,  // entry removed from that place
    input logic i_lost_limit,  // pulse: a learn refused at the limit
    input logic i_fail,  // pulse: an insert found no room
    // learned-entry updates and events (pulses)
    output logic o_add_valid,
    output ita_port_t o_add_port,
    output logic o_sub_valid,
    output ita_port_t o_sub_port,
    output logic o_evt_new,
    output logic o_evt_move,
    output logic o_evt_lost_limit,
    output logic o_evt_lost_full,
    output logic o_evt_age_del
);

  if (NA > (1 << PORT_W)) begin : g_check_ports
    $error("%m: %0d ports do not fit PORT_W", NA);
  end

  // ------------------------------------------------------------------------------------------
  // Learn rules
  // ------------------------------------------------------------------------------------------

  // A port past the CPU port never learns (the resolver sends none): padded with zeros.
  logic [(1 << PORT_W) - 1:0] at_limit_all;

  always_comb begin
    o_learn_update      = i_found_entry;
    o_learn_update.port = i_learn_port;
  end

  assign o_learn_noop     = i_found_entry.is_static || (i_found_entry.port == i_learn_port);
  assign at_limit_all     = (1 << PORT_W)'(i_at_limit);
  assign o_learn_at_limit = at_limit_all[i_learn_port];

  // ------------------------------------------------------------------------------------------
  // Accounting, registered: counted one cycle after the write step
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_add_valid      <= 1'b0;
      o_sub_valid      <= 1'b0;
      o_evt_new        <= 1'b0;
      o_evt_move       <= 1'b0;
      o_evt_lost_limit <= 1'b0;
      o_evt_lost_full  <= 1'b0;
      o_evt_age_del    <= 1'b0;
    end else begin
      o_add_valid      <= i_written && i_wr_entry.valid && !i_wr_entry.is_static;
      o_sub_valid      <= i_written && i_old_entry.valid && !i_old_entry.is_static;
      o_evt_new        <= i_written && i_op_learn && !i_op_move;
      o_evt_move       <= i_written && i_op_learn && i_op_move;
      o_evt_lost_limit <= i_lost_limit;
      o_evt_lost_full  <= i_fail && i_op_learn;
      o_evt_age_del    <= i_written && i_op_age;
    end
  end

  // Only the valid, static and port fields of the written and removed entries count.
  logic unused_entry_bits;
  assign unused_entry_bits = ^{i_wr_entry.key, i_wr_entry.mcast, i_wr_entry.group,
                               i_wr_entry.mirror, i_old_entry.key, i_old_entry.mcast,
                               i_old_entry.group, i_old_entry.mirror};

  always_ff @(posedge i_clk) begin
    if (i_written) begin
      o_add_port <= i_wr_entry.port;
      o_sub_port <= i_old_entry.port;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_age_delete_dynamic;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_written && i_op_age |-> i_old_entry.valid && !i_old_entry.is_static && !i_wr_entry.valid;
  endproperty
  a_age_delete_dynamic :
  assert property (p_age_delete_dynamic)
  else $error("%m: an age step deleted an invalid or static entry");

  property p_one_kind;
    @(posedge i_clk) disable iff (!i_rst_n) i_written |-> !(i_op_learn && i_op_age);
  endproperty
  a_one_kind :
  assert property (p_one_kind)
  else $error("%m: a write of an operation that is both a learn and an age step");
`endif

endmodule
