// ita_obs_evt_probe: passive monitor bound into ita_observe: its six statistics-event inputs
// (interfaces chapter, "Statistics events"), as they arrive, before the unit's freeze gating.
// Reports every valid event with the testbench core cycle to ita_env_pkg::ita_obs_probe (kept
// while its log_evts is set), and the cycle of every snapshot go (the snapshot point of the
// statistics chapter: the snapshot holds the events of the cycles before it). Counts the
// frames put on the bus or dropped before it and the copies dequeued since the core reset in
// ita_env_pkg::ita_queue_occ (the drain's end condition). Checks every buffer-exhaustion drop
// (DROP_BUFFER_FULL, DROP_ABORT_EXHAUSTED) against the buffer manager chapter's "Abort path"
// (both free counts zero) and the queue manager's copy rule (no copy descriptor left): some
// cycle of the EXH_WINDOW before the drop event had no free cell or no free copy descriptor
// (ita_queue_probe). EXH_WINDOW covers the event's lag behind the refusal: the frame's
// remaining bus words (at most a maximum frame's) and the pipeline to the join (the idle-switch
// latency bound of 40 cycles and the routed lookup), with room to spare. Drives nothing.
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
  localparam longint EXH_WINDOW = 512;
  bit reset_seen = 1'b0;  // events before the first reset come from the random initial state
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen = 1'b1;
    if (reset_seen && rst_n === 1'b1 && evt_drop.valid === 1'b1
        && evt_drop.reason inside {ita_pkg::DROP_BUFFER_FULL, ita_pkg::DROP_ABORT_EXHAUSTED}) begin
      ita_env_pkg::ita_queue_occ::n_exh_drops_checked++;
      if (ita_env_pkg::ita_queue_occ::last_exhausted_cycle < 0
          || ita_tb_top.core_cycle - ita_env_pkg::ita_queue_occ::last_exhausted_cycle > EXH_WINDOW)
        ita_env_pkg::ita_log::error($sformatf(
                                    {
                                      "%s drop (port %0d) in cycle %0d with a free cell and a ",
                                      "free copy descriptor in every cycle since %0d"
                                    },
                                    evt_drop.reason.name(),
                                    int'(evt_drop.port),
                                    ita_tb_top.core_cycle,
                                    ita_tb_top.core_cycle - EXH_WINDOW
                                    ));
    end
    if (rst_n !== 1'b1) ita_env_pkg::ita_queue_occ::evt_reset();
    else
      ita_env_pkg::ita_queue_occ::evt(evt_rx.valid === 1'b1, evt_idrop.valid === 1'b1,
                                      evt_deq.valid === 1'b1);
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
