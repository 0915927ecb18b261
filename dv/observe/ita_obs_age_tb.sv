// ita_obs_age_tb: unit testbench of the age tracker (ita_obs_age), written from the
// observability chapter ("Latency histogram", "Age of the queued copies"). The bench keeps its
// own 64-bit time; the design sees its low 24 bits as i_now and as the copies' timestamps. Per
// queue, the bench queues copies: the timestamp is the join's cycle, the enqueue event comes
// 0 to 20 cycles later; copies leave in order by dequeue responses and by stop-and-flush drop
// events (DROP_QUEUE_FLUSH, no verdict), mixed with drop events of other reasons (ignored).
// Time runs cycle by cycle while events flow and jumps forward while the queues only wait
// (to the last cycle of each epoch of 2^23 cycles in turn, so that every epoch start passes
// through the design), so copies wait from a few cycles to more than four times 2^24 cycles,
// many of them close to 2^24 on either side. Check: the verdict two cycles after each
// dequeue is aged exactly when the copy's true wait (64-bit) is 2^24 cycles or more.
// Parameters: CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +test_name=<name>.
module ita_obs_age_tb #(
    parameter int unsigned CONFIG_SEL = 1
);
  import ita_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam longint unsigned WRAP = 64'd1 << TIMESTAMP_W;
  localparam longint unsigned EPOCH = 64'd1 << (TIMESTAMP_W - 1);
  localparam int unsigned ROUNDS = 400;

  import "DPI-C" function void ita_tb_exit(int code);

  logic clk;
  logic rst_n;
  ita_stat_evt_t evt_enq;
  ita_stat_evt_t evt_drop;
  logic deq_valid;
  ita_deq_desc_t deq;
  ita_timestamp_t now;
  logic aged_valid;
  logic aged;

  string test_name = "ita_obs_age_tb";
  int errors = 0;
  longint unsigned t = 0;  // the bench's time, in core cycles
  longint unsigned queued[NQ][$];  // join cycles of the queued copies
  longint unsigned pending_ts[$];  // joins whose enqueue event is still to come
  int unsigned pending_q[$];
  longint unsigned pending_at[$];  // cycle of that enqueue event
  bit cur_exp;  // expected verdict of this cycle's dequeue
  int force_lag = -1;  // the enqueue event's lag of the next join
  int unsigned n_edge = 0;  // directed epoch-start cases
  int unsigned n_deq = 0;
  int unsigned n_aged = 0;
  int unsigned n_near = 0;  // waits within 2^20 cycles of 2^24
  int unsigned n_flush = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_obs_age #(
      .CFG(CFG)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_evt_enq   (evt_enq),
      .i_evt_drop  (evt_drop),
      .i_deq_valid (deq_valid),
      .i_deq       (deq),
      .i_now       (now),
      .o_aged_valid(aged_valid),
      .o_aged      (aged)
  );

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR t=%0d: %s", t, msg);
  endfunction

  // The verdict of the dequeue two cycles back, at the rising edge.
  bit exp_d[2];
  bit exp_v[2];
  always @(posedge clk) begin
    if (rst_n) begin
      if (aged_valid !== exp_v[1])
        fail($sformatf("aged_valid %b, expected %b", aged_valid, exp_v[1]));
      else if (exp_v[1] && aged !== exp_d[1])
        fail($sformatf("verdict %b, expected %b (dequeue %0d)", aged, exp_d[1], n_deq));
      exp_v[1] = exp_v[0];
      exp_d[1] = exp_d[0];
      exp_v[0] = deq_valid;
      exp_d[0] = cur_exp;
    end
  end

  // One cycle: the inputs of cycle t are driven after the falling edge.
  task automatic drive_cycle(bit do_join, int unsigned jq, bit do_leave, int unsigned lq, bit flush,
                             bit other_drop);
    @(negedge clk);
    now       = ita_timestamp_t'(t);
    evt_enq   = '0;
    evt_drop  = '0;
    deq_valid = 1'b0;
    deq       = ita_deq_desc_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    // A join now; its enqueue event 0 to 20 cycles later.
    if (do_join) begin
      pending_ts.push_back(t);
      pending_q.push_back(jq);
      pending_at.push_back(t + ((force_lag >= 0) ? force_lag : $urandom_range(20)));
    end
    // A copy leaves from the cycle after its enqueue event.
    if (do_leave && queued[lq].size() > 0) begin
      longint unsigned ts;
      longint unsigned wait_c;
      ts     = queued[lq].pop_front();
      wait_c = t - ts;
      if (flush) begin
        evt_drop.valid   = 1'b1;
        evt_drop.has_qid = 1'b1;
        evt_drop.qid     = ita_qid_t'(lq);
        evt_drop.reason  = DROP_QUEUE_FLUSH;
        n_flush++;
      end else begin
        deq_valid     = 1'b1;
        deq.qid       = ita_qid_t'(lq);
        deq.timestamp = ita_timestamp_t'(ts);
        cur_exp       = (wait_c >= WRAP);
        n_deq++;
        if (wait_c >= WRAP) n_aged++;
        if (wait_c + (64'd1 << 20) >= WRAP && wait_c <= WRAP + (64'd1 << 20)) n_near++;
      end
    end else if (other_drop) begin
      evt_drop.valid   = 1'b1;
      evt_drop.has_qid = 1'b1;
      evt_drop.qid     = ita_qid_t'($urandom_range(NQ - 1));
      evt_drop.reason  = DROP_ADMISSION;
    end
    if (pending_at.size() > 0 && pending_at[0] <= t) begin
      evt_enq.valid   = 1'b1;
      evt_enq.has_qid = 1'b1;
      evt_enq.qid     = ita_qid_t'(pending_q[0]);
      queued[pending_q[0]].push_back(pending_ts[0]);
      void'(pending_ts.pop_front());
      void'(pending_q.pop_front());
      void'(pending_at.pop_front());
    end
    t++;
  endtask

  // Time passes with no event: to target, stopping on the last cycle of every epoch and the
  // first of the next, so the design sees each epoch start.
  task automatic wait_until(longint unsigned target);
    // The enqueue events still to come are sent first: an event lags its join by at most 20
    // cycles (the chapter's premise is a lag below 2^21).
    while (pending_at.size() > 0) drive_cycle(0, 0, 0, 0, 0, 0);
    while (t < target) begin
      longint unsigned last;
      last = (t | (EPOCH - 1));  // the last cycle of the current epoch
      if (last > target) last = target;
      if (last > t + 1) t = last - 1;  // the cycle before: one quiet cycle, then the last
      drive_cycle(0, 0, 0, 0, 0, 0);
    end
  endtask

  task automatic flow (int unsigned n, int unsigned join_pct, int unsigned leave_pct);
    repeat (n) begin
      drive_cycle($urandom_range(99) < join_pct, $urandom_range(NQ - 1), $urandom_range(99
                  ) < leave_pct, $urandom_range(NQ - 1), $urandom_range(99) < 10, $urandom_range(99
                  ) < 5);
    end
  endtask

  // Drains one queue's copies at once.
  task automatic drain_queue(int unsigned q);
    while (queued[q].size() > 0) drive_cycle(0, 0, 1, q, $urandom_range(99) < 10, 0);
  endtask

  // Epoch starts: a copy joins 5 cycles before an epoch start and its enqueue event comes 10
  // cycles later, in the next epoch; it is dequeued from 6 cycles before to 5 cycles after a
  // wait of 2^24, so the verdict turns at 2^24 while the copy's epoch by its event moves from
  // 2 to 3 with the dequeue's own epoch start (the rule of epoch 3 with the enqueue lag).
  task automatic phase_epoch_starts(int unsigned n);
    for (int unsigned r = 0; r < n; r++) begin
      int unsigned     q;
      longint unsigned b;
      longint unsigned t_join;
      q = r % NQ;
      drain_queue(q);
      b = (t | (EPOCH - 1)) + 1;
      if (b < t + 100) b += EPOCH;
      wait_until(b - 5);
      t_join    = t;
      force_lag = 10;
      drive_cycle(1, q, 0, 0, 0, 0);
      force_lag = -1;
      while (pending_at.size() > 0) drive_cycle(0, 0, 0, 0, 0, 0);
      wait_until(t_join + WRAP + 64'(r % 12) - 6);
      drive_cycle(0, 0, 1, q, 0, 0);
      n_edge++;
    end
  endtask

  initial begin
    void'($value$plusargs("test_name=%s", test_name));
    rst_n     = 1'b0;
    evt_enq   = '0;
    evt_drop  = '0;
    deq_valid = 1'b0;
    deq       = '0;
    now       = '0;
    exp_v     = '{0, 0};
    exp_d     = '{0, 0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    t     = 0;
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      longint unsigned hold;
      // Copies join several queues.
      flow (200, 60, 5);
      // A wait: short, near 2^24 on either side, near 2^23 multiples, or several wraps.
      case ($urandom_range(
          5
      ))
        0:       hold = $urandom_range(5000);
        1:       hold = WRAP - 64'($urandom_range(3000));
        2:       hold = WRAP + 64'($urandom_range(3000));
        3:       hold = EPOCH * 64'($urandom_range(3, 1)) + 64'($urandom_range(3000)) - 1500;
        4:       hold = WRAP * 64'($urandom_range(4, 1)) + 64'($urandom_range(1 << 22));
        default: hold = 64'($urandom_range(1 << 24)) + 64'($urandom_range(1 << 24));
      endcase
      wait_until(t + hold);
      // Some queues drained at once, the rest leave while new copies join.
      for (int unsigned q = 0; q < NQ; q++) if ($urandom_range(2) == 0) drain_queue(q);
      flow (300, 20, 50);
    end
    phase_epoch_starts(48);
    for (int unsigned q = 0; q < NQ; q++) drain_queue(q);
    repeat (4) drive_cycle(0, 0, 0, 0, 0, 0);
    $display("%0d dequeues (%0d aged, %0d within 2^20 of 2^24, %0d at epoch starts),", n_deq,
             n_aged, n_near, n_edge);
    $display("%0d flushed, %0d cycles", n_flush, t);
    if (n_aged < 100 || n_deq - n_aged < 100 || n_near < 50)
      fail($sformatf(
           "too few aged (%0d), young (%0d) or near (%0d) dequeues", n_aged, n_deq - n_aged, n_near
           ));
    if (errors == 0) begin
      $display("PASS %s", test_name);
      ita_tb_exit(0);
    end
    $display("FAIL %s: %0d errors", test_name, errors);
    ita_tb_exit(1);
  end
endmodule
