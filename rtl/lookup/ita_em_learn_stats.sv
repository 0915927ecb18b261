// ita_em_learn_stats: learn and age event counters of the exact-match engine and the number
// of valid non-static entries per port (learned entries). Each event input pulses at most
// once a cycle and adds one to its 32-bit wrapping counter. An entry write of the control
// sequencer removes at most one entry and adds at most one (i_sub_*, i_add_*, same cycle, the
// same port or two ports); a port's count changes by the difference. The learn-limit flag of
// each port (learned >= i_port_cfg[p].learn_limit) is registered every cycle.
// Latency: counters and flags one cycle after their events. Handshakes: pulses only.
module ita_em_learn_stats
  import ita_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // events (pulses), indexed by ita_learn_evt_e
    input  logic             [LEARN_EVTS-1:0] i_evt,
    // learned-entry updates of one sequencer write
    input  logic                              i_add_valid,
    input  ita_port_t                         i_add_port,
    input  logic                              i_sub_valid,
    input  ita_port_t                         i_sub_port,
    // learn limits
    input  ita_port_cfg_t    [        NA-1:0] i_port_cfg,
    output logic             [        NA-1:0] o_at_limit,
    // counters to the register file
    output ita_learn_stats_t                  o_stats,
    input  logic                              i_age_busy
);

  localparam int unsigned TABLE_ENTRIES = CFG.mac_entries + CFG.mac_cam_entries;

  if (NA > MAX_PORTS + 1) begin : g_check_ports
    $error("%m: %0d ports exceed the statistics record", NA);
  end
  if (TABLE_ENTRIES >= (1 << LEARN_COUNT_W)) begin : g_check_count
    $error("%m: %0d entries do not fit LEARN_COUNT_W", TABLE_ENTRIES);
  end

  // ------------------------------------------------------------------------------------------
  // Event counters
  // ------------------------------------------------------------------------------------------

  logic [LEARN_EVTS-1:0][LEARN_EVT_W-1:0] events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      for (int unsigned evt = 0; evt < LEARN_EVTS; evt++) begin
        if (i_evt[evt]) events_r[evt] <= events_r[evt] + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Learned entries per port and the limit flags
  // ------------------------------------------------------------------------------------------

  ita_learn_count_t [NA-1:0] learned_r;
  logic             [NA-1:0] at_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learned_r <= '0;
    end else begin
      for (int unsigned port = 0; port < NA; port++) begin
        logic add;
        logic sub;
        add = i_add_valid && (32'(i_add_port) == port);
        sub = i_sub_valid && (32'(i_sub_port) == port);
        if (add && !sub) begin
          learned_r[port] <= learned_r[port] + 1'b1;
        end else if (sub && !add) begin
          learned_r[port] <= learned_r[port] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_limit_r <= '0;
    end else begin
      for (int unsigned port = 0; port < NA; port++) begin
        at_limit_r[port] <= (learned_r[port] >= i_port_cfg[port].learn_limit);
      end
    end
  end

  assign o_at_limit = at_limit_r;

  always_comb begin
    o_stats          = '0;
    o_stats.events   = events_r;
    o_stats.age_busy = i_age_busy;
    for (int unsigned port = 0; port < NA; port++) begin
      o_stats.learned[port] = learned_r[port];
    end
  end

  // Only the learn limit of the port configuration is used here.
  logic unused_port_cfg;
  always_comb begin
    unused_port_cfg = 1'b0;
    for (int unsigned port = 0; port < NA; port++) begin
      unused_port_cfg = unused_port_cfg ^ (^{i_port_cfg[port].move_trap, i_port_cfg[port].enable,
                                              i_port_cfg[port].default_vid,
                                              i_port_cfg[port].learn_enable});
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar port = 0; port < NA; port++) begin : g_assert_port
    property p_no_underflow;
      @(posedge i_clk) disable iff (!i_rst_n)
      i_sub_valid && (32'(i_sub_port) == port)
          && !(i_add_valid && (32'(i_add_port) == port)) |-> (learned_r[port] != '0);
    endproperty
    a_no_underflow :
    assert property (p_no_underflow)
    else $error("%m: learned entries of port %0d below zero", port);

    property p_within_table;
      @(posedge i_clk) disable iff (!i_rst_n) 32'(learned_r[port]) <= TABLE_ENTRIES;
    endproperty
    a_within_table :
    assert property (p_within_table)
    else $error("%m: learned entries of port %0d exceed the table", port);
  end
`endif

endmodule
