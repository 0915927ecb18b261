// ita_ctrl_if: the ports of the control unit (ita_ctrl) as the control testbench sees them,
// apart from the AXI4-Lite link and o_irq (the shared ita_axil_if): the table bus, the
// configuration outputs, the event inputs and the status inputs of the other units' register
// blocks (core clock), the resets and the core clock's run/period controls. The bench drives
// its signals with blocking assignments just after a falling clock edge. Also counts the cycles
// of both clocks and the o_snap_go pulses.
// port_cfg is sized for the largest configuration; the bench connects NP + 1 entries.
interface ita_ctrl_if (
    input logic ctrl_clk,
    input logic core_clk
);
  import ita_pkg::*;

  logic ctrl_rst_n;
  logic core_rst_n;
  bit core_run;  // the core clock stops low when cleared
  int unsigned core_half_ps;  // half period of the core clock

  ita_tbl_req_t tbl_req;
  ita_ctrl_pkg::ita_tbl_rsp_own_t tbl_rsp;  // by owner
  ita_port_cfg_t [MAX_PORTS:0] port_cfg;
  ita_miss_policy_e miss_policy;
  ita_adm_cfg_t adm_cfg;
  logic [CELL_PTR_W:0] free_cells;
  logic insert_fail;
  ita_stat_evt_t evt_idrop;
  ita_stat_evt_t evt_drop;
  logic snap_go;
  logic snap_clear;
  logic snap_done;
  ita_age_cfg_t age_cfg;
  ita_learn_stats_t learn_stats;  // random constant values, read back
  logic learn_lost;
  // Status inputs of the other units' register blocks (random values, read back).
  logic [CELL_PTR_W+3:0] adm_used;
  logic [CELL_PTR_W+3:0] adm_cpu_used;
  logic [2:0] l3_ready;
  logic mcast_ready;
  logic flush_busy;
  logic flush_done;  // pulse, with flush_reject and flush_pkts
  logic flush_reject;
  logic [15:0] flush_pkts;
  logic [ita_ctrl_pkg::OBS_IRQ_W-1:0] obs_irq;  // pulses
  ita_obs_pkg::ita_cap_status_t cap_status;
  ita_obs_pkg::ita_trace_status_t trace_status;
  logic freeze_set;  // the capture trigger's freeze pulse, driven by the bench
  logic frozen;  // the observability register block's counter freeze

  longint unsigned ctrl_cyc = 0;
  longint unsigned core_cyc = 0;
  always @(posedge ctrl_clk) ctrl_cyc <= ctrl_cyc + 1;
  always @(posedge core_clk) core_cyc <= core_cyc + 1;

  // Snapshot go monitor (core clock).
  int unsigned n_snap_go = 0;
  bit          last_snap_clear = 1'b0;
  always @(negedge core_clk) begin
    if (core_rst_n && snap_go) begin
      n_snap_go++;
      last_snap_clear = snap_clear;
    end
  end
endinterface
