// ita_ingress_words_check: passive checker bound into every ita_ingress_port (ingress
// aggregator chapter, "Word assembly" and "CPU inject port"): a frame of L bytes occupies
// ceil(L / core bytes) words of the data FIFO, and the inject header beat of a CPU frame is
// captured, not written. From the port's stream handshake only: per frame (accepted beats up
// to tlast; on the CPU port the first of them is the header), the data FIFO writes (o_wr_valid)
// must be at most ceil(data beats / BEATS) words; fewer when words were refused or the frame
// is oversize or discarded after a reset. A header-only CPU frame (a runt) writes no word.
// Counts the frames checked and the header-only ones in ita_env_pkg::ita_probe. Drives nothing.
`timescale 1ps / 1ps
module ita_ingress_words_check #(
    parameter bit          HAS_HDR = 1'b0,  // CPU inject port: the first beat is a header
    parameter int unsigned BEATS   = 2      // 64-bit beats per core word
) (
    input logic clk,      // port clock
    input logic rst_n,    // port reset, synchronized
    input logic tvalid,   // stream beat valid
    input logic tready,   // stream beat taken
    input logic tlast,    // last beat of a frame
    input logic wr_valid  // data FIFO write
);
  int unsigned beats_r;  // beats of the frame so far, this one excluded
  int unsigned words_r;  // data FIFO writes of the frame so far, this one excluded

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      beats_r <= 0;
      words_r <= 0;
    end else if (tvalid === 1'b1 && tready === 1'b1) begin
      int unsigned beats;
      int unsigned words;
      int unsigned data_beats;
      beats = beats_r + 1;
      words = words_r + ((wr_valid === 1'b1) ? 1 : 0);
      if (tlast === 1'b1) begin
        data_beats = HAS_HDR ? beats - 1 : beats;
        ita_env_pkg::ita_probe::n_port_frames_checked++;
        if (HAS_HDR && data_beats == 0) ita_env_pkg::ita_probe::n_hdr_only_frames++;
        if (words > (data_beats + BEATS - 1) / BEATS) begin
          ita_env_pkg::ita_log::error(
              $sformatf("%m: a frame of %0d data beats wrote %0d data FIFO words", data_beats, words
              ));
        end
        beats_r <= 0;
        words_r <= 0;
      end else begin
        beats_r <= beats;
        words_r <= words;
      end
    end else if (wr_valid === 1'b1) begin
      ita_env_pkg::ita_log::error("%m: data FIFO write without a stream beat");
    end
  end
endmodule
