// ita_test_counter_write: table writes by index of the live counters (TBL_COUNTER), the latency
// histogram's bins (TBL_HIST) and the watermarks (TBL_WATERMARK) while traffic runs
// (statistics chapter, "Table writes"; observability chapter, "Queue watermarks", "Latency
// histogram"), against the reference model. Ports 0 and 1 send 64-byte frames at line rate, the
// others random frames of every kind, with egress back-pressure and pause; meanwhile random
// values go into random counters (row writes at even indices, byte counters alone at odd ones,
// the two-bank port and reason drop counters, biased to the busy ports' rows), bins of the busy
// ports' queues and watermarks (zero and random values). Each write's answer must be the
// written value plus the increment of one cycle c of its access window (the model's count of
// the statistics events or dequeue responses presented in c), and after the drain every
// counter and written bin that value plus the model's count of the events after c, for one
// such c; never-written counters equal the model's count. A watermark write answers the
// written value maxed with the occupancy of its cycle; later reads lie in the model's range.
// Writes that meet an increment (counters) or an occupancy (watermarks) in their cycle must
// occur. Then, quiet: exact read-back of a row write, a byte-counter write that keeps the
// frame counter, a bin and a watermark, the same through the software driver
// (ita_counter_write, ita_hist_write, ita_watermark_write over DPI-C); TBL_SNAPSHOT, a snapshot
// bin and INSERT refused with TBL_ERR_OP, an index past the table with TBL_ERR_RANGE.
class ita_test_counter_write extends ita_test_obs_base;
  typedef struct {
    longint          lo;  // now before the access
    longint          hi;  // now after its answer
    longint unsigned w;   // written value
    longint unsigned r;   // the answer's value
  } ita_wr_rec_t;

  int unsigned     per_port;
  int unsigned     busy_frames;
  int unsigned     nq;
  ita_wr_rec_t     cnt_wr[int unsigned];  // counter index -> its last write
  ita_wr_rec_t     bin_n_wr[int unsigned];  // bin row -> last write, copies
  ita_wr_rec_t     bin_b_wr[int unsigned];  // bytes
  int unsigned     n_cnt_writes;
  int unsigned     n_bin_writes;
  int unsigned     n_wm_writes;
  int unsigned     n_same_cnt;
  int unsigned     n_same_bin;
  int unsigned     n_same_wm;
  longint unsigned cnt_incs[int unsigned][longint];

  function new(ita_env env, int unsigned per_port, int unsigned busy_frames);
    super.new("counter_write", env);
    this.per_port    = per_port;
    this.busy_frames = busy_frames;
    nq               = ita_pkg::ita_num_queues(env.cfg);
    n_cnt_writes     = 0;
    n_bin_writes     = 0;
    n_wm_writes      = 0;
    n_same_cnt       = 0;
    n_same_bin       = 0;
    n_same_wm        = 0;
  endfunction

  // One WRITE through TBL_CMD: its status, the answer's data and the now before and after.
  task automatic tbl_write(input int unsigned table_id, input int unsigned index,
                           input logic [127:0] wdata, output ita_pkg::ita_tbl_status_e st,
                           output logic [127:0] rdata, output longint lo, output longint hi);
    logic [ 1:0] resp;
    logic [23:0] ridx;
    lo = now();
    env.regs.tbl(ita_pkg::ita_table_e'(table_id), ita_pkg::TBL_OP_WRITE, 24'(index), wdata, 4, 4,
                 1'b0, resp, st, ridx, rdata);
    hi = now();
  endtask

  function longint unsigned rand64();
    return {$urandom, $urandom} >> $urandom_range(0, 40);
  endfunction

  // Whether one cycle c in [lo, hi] explains a write of w answered with r and a final value
  // fin, given the increments by cycle: r == w + inc(c) and fin == w + every increment from c
  // on. The candidates are each cycle with an increment in the window and each run of cycles
  // without one (same prefix, no increment of their own).
  function bit explains(ref longint unsigned incs[longint], input longint lo, input longint hi,
                        input longint unsigned w, input longint unsigned r,
                        input longint unsigned fin);
    longint unsigned total;
    longint unsigned prefix;  // increments before the candidate
    longint          last;  // the last cycle with an increment seen in the window
    total = 0;
    foreach (incs[t]) total += incs[t];
    prefix = 0;
    last   = lo - 1;
    foreach (incs[t]) begin
      if (t < lo) begin
        prefix += incs[t];
        continue;
      end
      if (t > hi) break;
      // Cycles without an increment before t.
      if (t > last + 1 && r == w && fin == w + (total - prefix)) return 1'b1;
      if (r == w + incs[t] && fin == w + (total - prefix)) return 1'b1;
      prefix += incs[t];
      last = t;
    end
    return (hi > last && r == w && fin == w + (total - prefix));
  endfunction

  // A random counter index, mostly of the busy ports 0 and 1 and of their queues.
  function int unsigned pick_counter();
    int unsigned k;
    int unsigned p;
    int unsigned q;
    k = $urandom_range(0, 99);
    p = (k < 70) ? $urandom_range(0, 1) : $urandom_range(0, env.np);
    q = p * env.qpp + $urandom_range(0, env.qpp - 1);
    if (k < 35) return ita_counter_model::port_idx(p, $urandom_range(0, 1) ? 0 : 1);
    if (k < 45) return ita_counter_model::port_idx(p, 4 + $urandom_range(0, 1));
    if (k < 55) return ita_counter_model::port_idx(p, 2 + $urandom_range(0, 1));
    if (k < 85) return ita_counter_model::queue_idx(q, $urandom_range(0, 5));
    return ita_counter_model::drop_idx($urandom_range(0, 31), $urandom_range(0, 1));
  endfunction

  task automatic write_counter();
    int unsigned                      index;
    logic                     [127:0] wd;
    logic                     [127:0] rd;
    ita_pkg::ita_tbl_status_e         st;
    longint                           lo;
    longint                           hi;
    int unsigned                      k     [$];
    longint unsigned                  v     [$];
    index = pick_counter();
    wd    = {rand64(), rand64()};
    if ($urandom_range(0, 4) == 0) wd = '0;
    tbl_write(int'(ita_pkg::TBL_COUNTER), index, wd, st, rd, lo, hi);
    n_cnt_writes++;
    if (st != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("TBL_COUNTER WRITE of 0x%03x: status %s", index, st.name()));
      return;
    end
    ita_counter_model::write_targets(index, wd, k, v);
    foreach (k[i]) begin
      cnt_wr[k[i]] = '{lo: lo, hi: hi, w: v[i], r: rd[64*i+:64]};
      if (rd[64*i+:64] != v[i]) n_same_cnt++;
    end
    if (index % 2 == 1 && rd[127:64] != '0)
      ita_log::error($sformatf(
                     "TBL_COUNTER WRITE of 0x%03x: answer bits 127:64 %0h", index, rd[127:64]));
  endtask

  task automatic write_bin();
    int unsigned                      row;
    logic                     [127:0] wd;
    logic                     [127:0] rd;
    ita_pkg::ita_tbl_status_e         st;
    longint                           lo;
    longint                           hi;
    row = ($urandom_range(0, $urandom_range(0, 1) ? 2 * env.qpp - 1 : nq - 1)) * 8 +
        $urandom_range(0, 7);
    wd = ($urandom_range(0, 2) == 0) ? '0 : {rand64(), rand64()};
    tbl_write(ita_obs_regs::TBL_HIST, row, wd, st, rd, lo, hi);
    n_bin_writes++;
    if (st != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("TBL_HIST WRITE of bin %0d: status %s", row, st.name()));
      return;
    end
    bin_n_wr[row] = '{lo: lo, hi: hi, w: wd[63:0], r: rd[63:0]};
    bin_b_wr[row] = '{lo: lo, hi: hi, w: wd[127:64], r: rd[127:64]};
    if (rd != wd) n_same_bin++;
  endtask

  task automatic write_wm();
    int unsigned                      index;
    int                               w;
    logic                     [127:0] wd;
    logic                     [127:0] rd;
    ita_pkg::ita_tbl_status_e         st;
    longint                           lo;
    longint                           hi;
    string                            s;
    unique case ($urandom_range(
        0, 3
    ))
      0:       index = 32'h100 + $urandom_range(0, 1);
      1:       index = 32'h200;
      default: index = $urandom_range(0, 2 * env.qpp - 1);
    endcase
    wd        = '0;
    wd[31:0]  = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 40);
    wd[63:32] = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 3000);
    w         = om.wm.widx(index);
    om.wm.write_begin(w);
    tbl_write(ita_obs_regs::TBL_WATERMARK, index, wd, st, rd, lo, hi);
    s = om.wm.write_end(w, wd[31:0], wd[63:32], rd[31:0], rd[63:32]);
    n_wm_writes++;
    if (st != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("TBL_WATERMARK WRITE of 0x%0x: status %s", index, st.name()));
      return;
    end
    if (s != "") ita_log::error($sformatf("TBL_WATERMARK WRITE of 0x%0x:%s", index, s));
    if (rd[63:0] != wd[63:0]) n_same_wm++;
  endtask

  // The increments of every counter by cycle, from the statistics events at the unit's inputs.
  function void build_incs();
    cnt_incs.delete();
    foreach (ita_obs_probe::evts[i]) begin
      ita_counter_model c;
      longint           t;
      c = new();
      c.stat_event(ita_obs_probe::evts[i]);
      t = ita_obs_probe::evts[i].now;
      foreach (c.cnt[k]) begin
        if (cnt_incs.exists(k) && cnt_incs[k].exists(t)) cnt_incs[k][t] += c.cnt[k];
        else cnt_incs[k][t] = c.cnt[k];
      end
    end
  endfunction

  // Every counter against the model: the written ones by their last write, the others the
  // count of every event.
  task automatic check_counters_written();
    int unsigned        idx   [$];
    logic        [63:0] dut   [int unsigned];
    int unsigned        n_bad;
    build_incs();
    for (int unsigned p = 0; p <= env.np; p++)
      for (int unsigned k = 0; k < 6; k++) idx.push_back(ita_counter_model::port_idx(p, k));
    for (int unsigned q = 0; q < nq; q++)
      for (int unsigned k = 0; k < 6; k++) idx.push_back(ita_counter_model::queue_idx(q, k));
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++)
      for (int unsigned k = 0; k < 2; k++) idx.push_back(ita_counter_model::drop_idx(r, k));
    env.read_counters(1'b0, idx, dut);
    n_bad = 0;
    foreach (idx[i]) begin
      int unsigned     k;
      longint unsigned m   [longint];
      ita_wr_rec_t     rec;
      bit              ok;
      k = idx[i];
      m.delete();
      if (cnt_incs.exists(k)) m = cnt_incs[k];
      rec = cnt_wr.exists(k) ? cnt_wr[k] : '{lo: -1, hi: -1, w: 0, r: 0};
      ok  = explains(m, rec.lo, rec.hi, rec.w, rec.r, dut[k]);
      if (!ok) begin
        n_bad++;
        if (n_bad <= 10)
          ita_log::error($sformatf(
                         "counter 0x%03x: %0d; %s",
                         k,
                         dut[k],
                         cnt_wr.exists(
                             k
                         ) ? $sformatf(
                             "written %0d in [%0d, %0d], answered %0d: no cycle of the window fits",
                             rec.w,
                             rec.lo,
                             rec.hi,
                             rec.r
                         ) : "never written, model's count differs"
                         ));
      end
    end
    ita_log::info($sformatf(
                  "%0d counters checked (%0d written), %0d differ", idx.size(), cnt_wr.size(), n_bad
                  ));
  endtask

  // Every written bin against the model.
  task automatic check_bins_written();
    int unsigned n_bad;
    n_bad = 0;
    foreach (bin_n_wr[row]) begin
      ita_pkg::ita_tbl_status_e         st;
      logic                     [127:0] d;
      longint unsigned                  mn [longint];
      longint unsigned                  mb [longint];
      om.hist.row_incs(row, mn, mb);
      orr.tbl_read(ita_obs_regs::TBL_HIST, row, st, d);
      if (st != ita_pkg::TBL_OK || !explains(
              mn, bin_n_wr[row].lo, bin_n_wr[row].hi, bin_n_wr[row].w, bin_n_wr[row].r, d[63:0]
          ) || !explains(
              mb, bin_b_wr[row].lo, bin_b_wr[row].hi, bin_b_wr[row].w, bin_b_wr[row].r, d[127:64]
          )) begin
        n_bad++;
        if (n_bad <= 10) begin
          string what;
          what = $sformatf(
              "bin %0d of queue %0d: %s %0d copies %0d bytes",
              row % 8,
              row / 8,
              st.name(),
              d[63:0],
              d[127:64]
          );
          ita_log::error($sformatf(
                         "%s; written %0d %0d in [%0d, %0d], answered %0d %0d",
                         what,
                         bin_n_wr[row].w,
                         bin_b_wr[row].w,
                         bin_n_wr[row].lo,
                         bin_n_wr[row].hi,
                         bin_n_wr[row].r,
                         bin_b_wr[row].r
                         ));
        end
      end
    end
    ita_log::info($sformatf("%0d written bins checked, %0d differ", bin_n_wr.size(), n_bad));
  endtask

  // Quiet: exact values, then the refusals.
  task automatic quiet_checks();
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] wd;
    logic                     [127:0] rd;
    logic                     [127:0] d;
    logic                     [ 63:0] v;
    longint                           lo;
    longint                           hi;
    int unsigned                      k;
    longint unsigned                  c;
    longint unsigned                  b;
    // A row write, then a byte counter alone.
    k  = ita_counter_model::queue_idx(1, 2);
    wd = {64'h1234_5678_9abc_def0, 64'h0fed_cba9_8765_4321};
    tbl_write(int'(ita_pkg::TBL_COUNTER), k, wd, st, rd, lo, hi);
    if (st != ita_pkg::TBL_OK || rd != wd)
      ita_log::error($sformatf("quiet row write of 0x%03x: %s, answer %032h", k, st.name(), rd));
    wd = {64'd0, 64'd77};
    tbl_write(int'(ita_pkg::TBL_COUNTER), k + 1, wd, st, rd, lo, hi);
    if (st != ita_pkg::TBL_OK || rd != wd)
      ita_log::error($sformatf(
                     "quiet byte counter write of 0x%03x: %s, answer %032h", k + 1, st.name(), rd));
    env.regs.counter(1'b0, k, v);
    if (v != 64'h0fed_cba9_8765_4321)
      ita_log::error($sformatf("counter 0x%03x after the byte counter's write: %0h", k, v));
    env.regs.counter(1'b0, k + 1, v);
    if (v != 64'd77) ita_log::error($sformatf("counter 0x%03x after its write: %0d", k + 1, v));
    // A bin.
    wd = {64'd5000, 64'd3};
    tbl_write(ita_obs_regs::TBL_HIST, 8 + 5, wd, st, rd, lo, hi);
    orr.tbl_read(ita_obs_regs::TBL_HIST, 8 + 5, st, d);
    if (rd != wd || d != wd)
      ita_log::error($sformatf("quiet bin write: answer %032h, read %032h", rd, d));
    // A watermark: the written value (the queue is empty), then the read restarts it.
    wd = {64'd0, 32'd1500, 32'd20};
    om.wm.write_begin(om.wm.widx(3));
    tbl_write(ita_obs_regs::TBL_WATERMARK, 3, wd, st, rd, lo, hi);
    void'(om.wm.write_end(om.wm.widx(3), 20, 1500, rd[31:0], rd[63:32]));
    if (st != ita_pkg::TBL_OK || rd != wd)
      ita_log::error($sformatf("quiet watermark write: %s, answer %032h", st.name(), rd));
    wm_read(3, "after the quiet watermark write", c, b);
    if (c != 20 || b != 1500)
      ita_log::error($sformatf("watermark 3 after its write: %0d cells %0d bytes", c, b));
    // Through the software driver: a row preset, a bin cleared, the buffer's watermark set.
    begin
      int rc;
      ita_sw_port::call(env, ita_sw_port::SW_INIT, 0, 0, 0, 0, 0, rc);
      if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_init: rc %0d", rc));
      k = ita_counter_model::port_idx(2, 0);
      ita_sw_port::call(env, ita_sw_port::SW_COUNTER_WRITE, int'(k), 1000, 64000, 0, 0, rc);
      if (rc != ita_sw_port::ITA_OK || ita_sw_out(
              0
          ) != 1000 || ita_sw_out(
              1
          ) != 0 || ita_sw_out(
              2
          ) != 64000 || ita_sw_out(
              3
          ) != 0)
        ita_log::error($sformatf(
                       "ita_counter_write(0x%03x): rc %0d, row now %0d %0d",
                       k,
                       rc,
                       ita_sw_out(
                           0
                       ),
                       ita_sw_out(
                           2
                       )
                       ));
      env.regs.counter(1'b0, k, v);
      if (v != 64'd1000) ita_log::error($sformatf("counter 0x%03x after the driver: %0d", k, v));
      env.regs.counter(1'b0, k + 1, v);
      if (v != 64'd64000)
        ita_log::error($sformatf("counter 0x%03x after the driver: %0d", k + 1, v));
      ita_sw_port::call(env, ita_sw_port::SW_HIST_WRITE, 1, 2, 0, 0, 0, rc);
      orr.tbl_read(ita_obs_regs::TBL_HIST, 8 + 2, st, d);
      if (rc != ita_sw_port::ITA_OK || d != '0)
        ita_log::error($sformatf("ita_hist_write(1, 2): rc %0d, bin now %032h", rc, d));
      om.wm.write_begin(om.wm.widx(32'h200));
      ita_sw_port::call(env, ita_sw_port::SW_WM_WRITE, 32'h200, 7, 700, 0, 0, rc);
      void'(om.wm.write_end(om.wm.widx(32'h200), 7, 700, ita_sw_out(0), ita_sw_out(1)));
      if (rc != ita_sw_port::ITA_OK || ita_sw_out(0) != 7 || ita_sw_out(1) != 700)
        ita_log::error(
            $sformatf(
            "ita_watermark_write(buffer): rc %0d, set %0d %0d", rc, ita_sw_out(0), ita_sw_out(1)));
      wm_read(32'h200, "after the driver's watermark write", c, b);
      if (c != 7 || b != 700)
        ita_log::error($sformatf("buffer watermark after its write: %0d cells %0d bytes", c, b));
    end
    // Refusals.
    orr.tbl_op(int'(ita_pkg::TBL_SNAPSHOT), ita_pkg::TBL_OP_WRITE, 0, st);
    if (st != ita_pkg::TBL_ERR_OP)
      ita_log::error($sformatf("TBL_SNAPSHOT WRITE: %s, expected TBL_ERR_OP", st.name()));
    orr.tbl_op(ita_obs_regs::TBL_HIST, ita_pkg::TBL_OP_WRITE, 32'h1000, st);
    if (st != ita_pkg::TBL_ERR_OP)
      ita_log::error($sformatf("TBL_HIST snapshot bin WRITE: %s, expected TBL_ERR_OP", st.name()));
    orr.tbl_op(int'(ita_pkg::TBL_COUNTER), ita_pkg::TBL_OP_INSERT, 0, st);
    if (st != ita_pkg::TBL_ERR_OP)
      ita_log::error($sformatf("TBL_COUNTER INSERT: %s, expected TBL_ERR_OP", st.name()));
    orr.tbl_op(int'(ita_pkg::TBL_COUNTER), ita_pkg::TBL_OP_WRITE, (env.np + 1) * 8, st);
    if (st != ita_pkg::TBL_ERR_RANGE)
      ita_log::error($sformatf(
                     "TBL_COUNTER WRITE past the ports: %s, expected TBL_ERR_RANGE", st.name()));
    orr.tbl_op(ita_obs_regs::TBL_WATERMARK, ita_pkg::TBL_OP_WRITE, 32'h300, st);
    if (st != ita_pkg::TBL_ERR_RANGE)
      ita_log::error($sformatf("TBL_WATERMARK WRITE of 0x300: %s, expected TBL_ERR_RANGE", st.name()
                     ));
  endtask

  virtual task body();
    longint unsigned bc;
    ita_obs_probe::log_evts = 1'b1;
    om.watch_occupancy(1'b1);
    env.install_stations(3, 1);
    mixed_traffic(2, 60, 1'b1);
    // The busy ports: 64-byte frames at line rate.
    for (int unsigned p = 0; p < 2; p++) begin
      env.seq[p].fixed_len = 64;
      env.seq[p].l2_only   = 1'b1;
    end
    for (int unsigned p = 0; p < env.np; p++) env.send_random(p, (p < 2) ? busy_frames : per_port);
    while (env.drivers_pending() > 0) begin
      unique case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3, 4, 5: write_counter();
        6, 7:             write_bin();
        default:          write_wm();
      endcase
    end
    egress_free();
    env.drain();
    quiet();
    ita_log::info($sformatf(
                  "%0d counter, %0d bin and %0d watermark writes under traffic; %0d, %0d, %0d %s",
                  n_cnt_writes,
                  n_bin_writes,
                  n_wm_writes,
                  n_same_cnt,
                  n_same_bin,
                  n_same_wm,
                  "of them answered above the written value (an increment of the write's cycle)"
                  ));
    check_counters_written();
    check_bins_written();
    wm_read_all("after the writes", bc);
    if (n_same_cnt == 0) ita_log::error("no counter write met an increment in its cycle");
    if (n_same_wm == 0)
      ita_log::error("no watermark write met an occupancy above the written value");
    if (n_cnt_writes < 20) ita_log::error($sformatf("only %0d counter writes", n_cnt_writes));
    quiet_checks();
  endtask
endclass
