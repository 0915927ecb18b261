// ita_edit_tail_probe: passive counter bound into ita_edit_out (packet editor chapter, "Slot
// pipeline", stage T): per port, the tail entries that reach the port's output register and
// whether each was written into the egress FIFO or dropped; of the dropped ones, those with the
// FIFO in reset and those dropped after the reset's release, in a drop interval that the tail
// entry ends. Into ita_probe::n_tail_written, n_tail_dropped, n_tail_in_reset, n_tail_drop_end;
// for the watched port (ita_probe::watch_port) also the times of its FIFO reset's edges.
// Drives nothing.
`timescale 1ps / 1ps
module ita_edit_tail_probe #(
    parameter int unsigned NA = 9
) (
    input logic          clk,          // core clock
    input logic          rst_n,        // core reset, synchronized
    input logic [NA-1:0] tail_here,    // the port's tail entry is in its output register
    input logic [NA-1:0] discarding,   // the port's frame is being dropped
    input logic [NA-1:0] fifo_in_rst,  // the port's egress FIFO is in reset
    input logic [NA-1:0] fifo_write    // the FIFO write of the cycle
);
  logic [NA-1:0] fifo_in_rst_q = '0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && ita_env_pkg::ita_probe::watch_port >= 0) begin
      int w;
      w = ita_env_pkg::ita_probe::watch_port;
      if (fifo_in_rst[w] === 1'b1 && fifo_in_rst_q[w] !== 1'b1)
        ita_env_pkg::ita_probe::watch_fifo_rst_rise_t.push_back($realtime);
      if (fifo_in_rst[w] === 1'b0 && fifo_in_rst_q[w] === 1'b1)
        ita_env_pkg::ita_probe::watch_fifo_rst_fall_t.push_back($realtime);
    end
    fifo_in_rst_q <= fifo_in_rst;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int p = 0; p < NA; p++) begin
        if (tail_here[p] === 1'b1) begin
          if (fifo_write[p] === 1'b1) begin
            ita_env_pkg::ita_probe::n_tail_written[p]++;
          end else begin
            ita_env_pkg::ita_probe::n_tail_dropped[p]++;
            if (fifo_in_rst[p] === 1'b1) ita_env_pkg::ita_probe::n_tail_in_reset[p]++;
            else if (discarding[p] === 1'b1) ita_env_pkg::ita_probe::n_tail_drop_end[p]++;
          end
        end
      end
    end
  end
endmodule
