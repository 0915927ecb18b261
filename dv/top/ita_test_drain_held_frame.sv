// ita_test_drain_held_frame: the drain's end condition (ita_env::drain, ita_env::holding) with
// a frame that the block holds after its cells are free. Port 0 sends one 60-byte frame to a
// station of port 1 while port 1's egress MAC holds tready low for HOLD_CYCLES core cycles: the
// frame's words wait in the port's egress FIFO (egress dispatcher chapter) while its queue holds
// no cell and the buffer has every cell free. The drain runs from the frame's last ingress beat
// and must not end before the frame has left. Checked: the hold really had the queues and the
// buffer empty with the frame not delivered, for at least QUIET_CYCLES (seen from the probes at
// QUIET_CYCLES into the hold and at its end); the frame is delivered after the hold; every
// counter equals the model's (strict).
class ita_test_drain_held_frame extends ita_test_base;
  localparam longint unsigned HOLD_CYCLES = 8000;
  localparam longint unsigned QUIET_CYCLES = 4000;
  int unsigned n_seen;

  function new(ita_env env);
    super.new("drain_held_frame", env);
  endfunction

  // True while the frame waits past the buffer: no queue holds a cell, every cell is free and
  // nothing has been delivered.
  function bit held_past_buffer();
    return ita_queue_occ::queues_holding_cells == 0 && ita_queue_occ::copy_desc_in_use == 0
        && ita_queue_occ::free_cells == env.cfg.buffer_bytes / ita_pkg::CELL_BYTES
        && env.sb.n_matched == 0 && env.ports[1].tx_mon.frames == 0;
  endfunction

  task automatic hold();
    cycles(QUIET_CYCLES);
    if (held_past_buffer()) n_seen++;
    cycles(HOLD_CYCLES - QUIET_CYCLES);
    if (held_past_buffer()) n_seen++;
    env.ports[1].sink.ready_pct = 100;
  endtask

  virtual task body();
    ita_station to_p1;
    ita_frame   f;
    env.install_stations(1, 0);
    to_p1 = null;
    foreach (env.stations[i]) begin
      if (env.stations[i].port == 1 && env.stations[i].vid == 12'd1) to_p1 = env.stations[i];
    end
    env.ports[1].sink.ready_pct = 0;
    f = ita_learn_frames::make(0, ita_learn_frames::station_mac(60, 0), to_p1.mac, 12'd1, 1'b0, 60);
    env.ports[0].send(f);
    while (env.drivers_pending() != 0) cycles(10);
    n_seen = 0;
    fork
      hold();
    join_none
    env.drain();
    if (n_seen != 2) begin
      ita_log::error(
          $sformatf(
          "check did not run: the frame was held past the buffer at %0d of 2 points", n_seen));
    end
    if (env.sb.n_matched != 1)
      ita_log::error($sformatf("%0d frames delivered after the hold, expected 1", env.sb.n_matched
                     ));
    env.check_counters(1'b1, 1'b0);
  endtask
endclass
