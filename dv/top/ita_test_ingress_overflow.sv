// ita_test_ingress_overflow: the ingress aggregator's overflow drops (ingress aggregator
// chapter, "Checks and drop rules" and "FIFO sizing"). Every MAC port sends frames at 25G wire
// timing to known stations of other ports, and the testbench stops the core clock while they
// arrive: the ingress FIFOs fill and the frames that find no room are dropped as
// DROP_INGRESS_OVERFLOW. Phase 1: 60-byte frames, the core stopped for STOP_SHORT port cycles
// (about 60 frames arrive per port; the 32-entry descriptor FIFO fills first). Phase 2:
// 1518-byte frames, the core stopped for STOP_LONG port cycles (about 6 arrive; the data FIFO
// fills first). Checked: every overflow drop against the FIFOs' readiness at its beats
// (ita_ingress_words_check, bound into every ingress port); phase 1 has drops that met only a
// full descriptor FIFO, phase 2 drops that met a full data FIFO; the block's overflow counter
// equals the drops checked; the counters against the model after each phase (accounted: per
// port, the overflow drops equal the frames the block did not take); every other frame
// delivered (scoreboard).
class ita_test_ingress_overflow extends ita_test_base;
  localparam int unsigned STOP_SHORT = 600;
  localparam int unsigned STOP_LONG = 1200;
  localparam int unsigned FRAMES_SHORT = 120;
  localparam int unsigned FRAMES_LONG = 12;

  function new(ita_env env);
    super.new("ingress_overflow", env);
  endfunction

  // One phase: n frames of len bytes per port, the core clock stopped for stop port cycles
  // while they arrive; returns the overflow drops checked in it and those with a full data FIFO.
  task automatic phase(int unsigned len, int unsigned n, int unsigned stop,
                       output longint unsigned drops, output longint unsigned data_full);
    longint unsigned d0;
    longint unsigned f0;
    longint unsigned counted;
    d0 = ita_probe::n_overflow_checked;
    f0 = ita_probe::n_overflow_data_full;
    foreach (env.seq[p]) env.seq[p].fixed_len = len;
    foreach (env.ports[p]) env.send_random(p, n);
    cycles(300);
    env.ctl.core_run = 1'b0;
    repeat (stop) @(posedge env.ports[0].drv.vif.clk);
    env.ctl.core_run = 1'b1;
    env.drain();
    env.check_counters(1'b0, 1'b0);
    drops     = ita_probe::n_overflow_checked - d0;
    data_full = ita_probe::n_overflow_data_full - f0;
    counted   = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_INGRESS_OVERFLOW, 0)];
    ita_log::info($sformatf(
                  "%0d-byte frames: %0d overflow drops checked (%0d with a full data FIFO), %0d %s",
                  len,
                  drops,
                  data_full,
                  counted,
                  "counted since the reset"
                  ));
    if (counted != ita_probe::n_overflow_checked) begin
      ita_log::error($sformatf(
                     "ingress overflow counter %0d, %0d drops checked at their event",
                     counted,
                     ita_probe::n_overflow_checked
                     ));
    end
  endtask

  virtual task body();
    longint unsigned drops;
    longint unsigned data_full;
    env.install_stations(2, 0);
    foreach (env.seq[p]) begin
      env.seq[p].ipv4_udp  = 1'b1;
      env.seq[p].w_known   = 100;
      env.seq[p].w_unknown = 0;
      env.seq[p].w_cpu     = 0;
      env.seq[p].w_same    = 0;
    end
    foreach (env.ports[p]) begin
      env.ports[p].drv.pace_wire  = 1'b1;
      env.ports[p].drv.gap_pct    = 0;
      env.ports[p].sink.ready_pct = 100;
    end
    phase(60, FRAMES_SHORT, STOP_SHORT, drops, data_full);
    if (drops == data_full) begin
      ita_log::error(
          $sformatf(
          "60-byte frames: %0d overflow drops, none with only the descriptor FIFO full", drops));
    end
    phase(1518, FRAMES_LONG, STOP_LONG, drops, data_full);
    if (data_full == 0) begin
      ita_log::error($sformatf(
                     "1518-byte frames: %0d overflow drops, none with the data FIFO full", drops));
    end
  endtask
endclass
