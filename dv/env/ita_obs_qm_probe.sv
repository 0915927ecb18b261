// ita_obs_qm_probe: passive monitor bound into ita_queue_manager (ports of the interfaces
// chapter: decisions, stored packets, "Queues: dequeue" with o_q_cells and o_q_bytes). Keeps
// the observability chapter's time base "now" (zero in reset, one more every core cycle, as the
// queue manager counts its enqueue timestamp) and reports to ita_env_pkg::ita_obs_probe, every
// cycle, the occupancy of every queue, and every decision taken, stored-packet record taken and
// dequeue response, with the now of its cycle. Drives nothing.
`timescale 1ps / 1ps
module ita_obs_qm_probe #(
    parameter int unsigned NQ      = 72,  // queues of the configuration
    parameter int unsigned OCC_W   = 18,  // cell occupancy width
    parameter int unsigned BYTES_W = 21   // byte occupancy width
) (
    input logic                                   clk,            // core clock
    input logic                                   rst_n,          // core reset, synchronized
    input logic                     [  OCC_W-1:0] q_cells  [NQ],  // cells per queue
    input logic                     [BYTES_W-1:0] q_bytes  [NQ],  // frame bytes per queue
    input logic                                   deq_valid,      // dequeue response
    input ita_pkg::ita_deq_desc_t                 deq,            // dequeued copy
    input logic                                   dec_valid,      // decision valid
    input logic                                   dec_ready,      // decision taken
    input ita_pkg::ita_decision_t                 dec,            // decision
    input logic                                   pkt_valid,      // stored packet valid
    input logic                                   pkt_ready,      // stored packet taken
    input ita_pkg::ita_pkt_stored_t               pkt             // stored packet
);
  longint now_r;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      now_r <= 0;
    end else begin
      ita_env_pkg::ita_obs_probe::cycle(ita_tb_top.core_cycle, now_r);
      if (ita_env_pkg::ita_obs_probe::wm != null) begin
        for (int unsigned q = 0; q < NQ; q++) begin
          ita_env_pkg::ita_obs_probe::occ(q, longint'(q_cells[q]), longint'(q_bytes[q]));
        end
        ita_env_pkg::ita_obs_probe::occ_done();
      end
      if (deq_valid === 1'b1) ita_env_pkg::ita_obs_probe::deq(deq);
      if (dec_valid === 1'b1 && dec_ready === 1'b1) ita_env_pkg::ita_obs_probe::decision(dec);
      if (pkt_valid === 1'b1 && pkt_ready === 1'b1) ita_env_pkg::ita_obs_probe::stored_pkt(pkt);
      now_r <= now_r + 1;
    end
  end
endmodule
