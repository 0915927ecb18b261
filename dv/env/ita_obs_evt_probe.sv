// ita_obs_evt_probe: passive monitor bound into ita_observe: its six statistics-event inputs
// (interfaces chapter, "Statistics events"), as they arrive, before the unit's freeze gating.
// Reports every valid event with the testbench core cycle to ita_env_pkg::ita_obs_probe (kept
// while its log_evts is set), and the cycle of every snapshot go (the snapshot point of the
// statistics chapter: the snapshot holds the events of the cycles before it). Drives nothing.
`timescale 1ps / 1ps
module ita_obs_evt_probe (
    input logic                   clk,        // core clock
    input logic                   rst_n,      // core reset, synchronized
    input ita_pkg::ita_stat_evt_t evt_rx,     // frame entered the core bus
    input ita_pkg::ita_stat_evt_t evt_idrop,  // dropped before the bus
    input ita_pkg::ita_stat_evt_t evt_drop,   // dropped at the join
    input ita_pkg::ita_stat_evt_t evt_enq,    // copy enqueued
    input ita_pkg::ita_stat_evt_t evt_deq,    // copy dequeued
    input ita_pkg::ita_stat_evt_t evt_tx,     // frame left a port
    input logic                   snap_go     // counter snapshot go (control unit)
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && ita_env_pkg::ita_obs_probe::log_evts) begin
      if (evt_rx.valid === 1'b1)
        ita_env_pkg::ita_obs_probe::evt(ita_tb_top.core_cycle, ita_env_pkg::ita_obs_probe::EVT_RX,
                                        evt_rx);
      if (evt_idrop.valid === 1'b1)
        ita_env_pkg::ita_obs_probe::evt(ita_tb_top.core_cycle,
                                        ita_env_pkg::ita_obs_probe::EVT_IDROP, evt_idrop);
      if (evt_drop.valid === 1'b1)
        ita_env_pkg::ita_obs_probe::evt(ita_tb_top.core_cycle, ita_env_pkg::ita_obs_probe::EVT_DROP,
                                        evt_drop);
      if (evt_enq.valid === 1'b1)
        ita_env_pkg::ita_obs_probe::evt(ita_tb_top.core_cycle, ita_env_pkg::ita_obs_probe::EVT_ENQ,
                                        evt_enq);
      if (evt_deq.valid === 1'b1)
        ita_env_pkg::ita_obs_probe::evt(ita_tb_top.core_cycle, ita_env_pkg::ita_obs_probe::EVT_DEQ,
                                        evt_deq);
      if (snap_go === 1'b1) ita_env_pkg::ita_obs_probe::snap(ita_tb_top.core_cycle);
      if (evt_tx.valid === 1'b1)
        ita_env_pkg::ita_obs_probe::evt(ita_tb_top.core_cycle, ita_env_pkg::ita_obs_probe::EVT_TX,
                                        evt_tx);
    end
  end
endmodule
