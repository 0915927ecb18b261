// ita_axis_knobs_pkg: the settings of one ita_axis_if link (role, pacing, tready and pause
// generation, monitor options), set by the agent classes and read by the interface's
// processes at every edge of the link's clock. They live in a class object that the interface
// holds, not in interface variables that the classes write through the virtual interface: the
// simulator compares every variable written through a virtual interface with its previous
// value in every evaluation of its scheduler (integration chapter, "Continuous integration").
`timescale 1ps / 1ps
package ita_axis_knobs_pkg;
  class ita_axis_knobs;
    // Role.
    bit          src_en        = 1'b0;
    bit          snk_en        = 1'b0;
    // Monitor: the first beat of a frame is a header beat (CPU streams); with hdr_only_ok a
    // header beat with tlast is a frame of 0 bytes (the CPU inject stream, where the block
    // drops it as a runt), not a protocol error (the trap stream).
    bit          hdr_first     = 1'b0;
    bit          hdr_only_ok   = 1'b0;
    // Source: 25G wire pacing, byte-times added to every frame's wire time, and hold (no new
    // frame starts).
    bit          pace_wire     = 1'b1;
    int unsigned pace_extra    = 0;
    bit          hold          = 1'b0;
    // Sink: tready probability, pause generation, wire pacing of tready.
    int unsigned ready_pct     = 100;
    bit          pause_en      = 1'b0;
    bit          force_pause   = 1'b0;
    bit          snk_pace_wire = 1'b0;
    int unsigned pause_on_min  = 200;
    int unsigned pause_on_max  = 2000;
    int unsigned pause_off_min = 200;
    int unsigned pause_off_max = 4000;
    // Monitor: the cycles the port may take to see pause.
    int unsigned pause_lag     = 1;
  endclass
endpackage
