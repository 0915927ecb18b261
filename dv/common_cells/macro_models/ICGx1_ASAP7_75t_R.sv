// ICGx1_ASAP7_75t_R: simulation model of the ASAP7 integrated clock gate of the same name
// (positive-edge, enable latched while CLK is low; SE is the scan enable).
// Latency: none. No handshake, no reset.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic enable_latch;

  always_latch begin
    if (!CLK) begin
      enable_latch = ENA || SE;
    end
  end

  assign GCLK = CLK && enable_latch;

endmodule
