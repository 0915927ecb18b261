// ita_ingress_words_check: passive checker bound into every ita_ingress_port (ingress
// aggregator chapter, "Word assembly" and "CPU inject port"): a frame of L bytes occupies
// ceil(L / core bytes) words of the data FIFO, and the inject header beat of a CPU frame is
// captured, not written. From the port's stream handshake only: per frame (accepted beats up
// to tlast; on the CPU port the first of them is the header), the data FIFO writes (o_wr_valid)
// must be at most ceil(data beats / BEATS) words; fewer when words were refused or the frame
// is oversize or discarded after a reset. A header-only CPU frame (a runt) writes no word.
// A frame dropped as DROP_INGRESS_OVERFLOW (ingress aggregator chapter, "Checks and drop
// rules") must have met a full FIFO: the data FIFO not ready at a beat that ends one of its
// words (every BEATS-th data beat and the last), a FIFO in reset in any cycle from its first
// beat to its last, or the descriptor FIFO not ready at its last beat. Counts the frames
// checked, the header-only ones, the overflow drops checked and those of them that met a full
// data FIFO or a FIFO reset in ita_env_pkg::ita_probe.
// Drives nothing.
`timescale 1ps / 1ps
module ita_ingress_words_check #(
    parameter bit          HAS_HDR = 1'b0,  // CPU inject port: the first beat is a header
    parameter int unsigned BEATS   = 2      // 64-bit beats per core word
) (
    input logic                      clk,            // port clock
    input logic                      rst_n,          // port reset, synchronized
    input logic                      tvalid,         // stream beat valid
    input logic                      tready,         // stream beat taken
    input logic                      tlast,          // last beat of a frame
    input logic                      wr_valid,       // data FIFO write
    input logic                      wr_ready,       // data FIFO can take a word
    input logic                      desc_ready,     // descriptor FIFO can take a descriptor
    input logic                      fifo_in_reset,  // either FIFO in reset
    input logic                      wr_drop,        // the frame ending with this beat is dropped
    input ita_pkg::ita_drop_reason_e reason          // and why
);
  int unsigned beats_r;  // beats of the frame so far, this one excluded
  int unsigned words_r;  // data FIFO writes of the frame so far, this one excluded
  bit          full_r;  // the frame so far met a full data FIFO or a FIFO in reset

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      beats_r <= 0;
      words_r <= 0;
      full_r  <= 1'b0;
    end else if (tvalid === 1'b1 && tready === 1'b1) begin
      int unsigned beats;
      int unsigned words;
      int unsigned data_beats;
      bit          word_end;
      bit          full;
      beats      = beats_r + 1;
      words      = words_r + ((wr_valid === 1'b1) ? 1 : 0);
      data_beats = HAS_HDR ? beats - 1 : beats;
      word_end   = data_beats > 0 && (tlast === 1'b1 || data_beats % BEATS == 0);
      full       = full_r || fifo_in_reset === 1'b1 || (word_end && wr_ready !== 1'b1);
      if (tlast === 1'b1) begin
        if (wr_drop === 1'b1 && reason == ita_pkg::DROP_INGRESS_OVERFLOW) begin
          ita_env_pkg::ita_probe::n_overflow_checked++;
          if (full) ita_env_pkg::ita_probe::n_overflow_data_full++;
          if (!full && desc_ready === 1'b1)
            ita_env_pkg::ita_log::error(
                $sformatf(
                "%m: a frame of %0d beats dropped as an overflow with room in both FIFOs", beats));
        end
        ita_env_pkg::ita_probe::n_port_frames_checked++;
        if (HAS_HDR && data_beats == 0) ita_env_pkg::ita_probe::n_hdr_only_frames++;
        if (words > (data_beats + BEATS - 1) / BEATS) begin
          ita_env_pkg::ita_log::error(
              $sformatf("%m: a frame of %0d data beats wrote %0d data FIFO words", data_beats, words
              ));
        end
        beats_r <= 0;
        words_r <= 0;
        full_r  <= 1'b0;
      end else begin
        beats_r <= beats;
        words_r <= words;
        full_r  <= full;
      end
    end else begin
      if (wr_valid === 1'b1) begin
        ita_env_pkg::ita_log::error("%m: data FIFO write without a stream beat");
      end
      // A FIFO reset between two beats of a frame also loses its words.
      if (beats_r > 0 && fifo_in_reset === 1'b1) full_r <= 1'b1;
    end
  end
endmodule
