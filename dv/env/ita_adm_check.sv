// ita_adm_check: passive checker of every admission decision, bound into the queue manager
// (admission chapter, "Rule", "Copy descriptors", "Timing of the values used"). It keeps its
// own counts Q, P, G, T (cells) and DQ, DP, DG (copy descriptors) from the outcomes it checks
// (a kept outcome charges its cells, and a copy its descriptor) and from the D1 discharges,
// and takes F from the buffer manager's free-cell count. The cells of an outcome come from the
// stored-packet record of its head cell. Each outcome of the admission tap (o_trace_adm, one
// cycle after its J stage) is judged with the counts the chapter says J reads: every charge of
// an earlier J, the discharges up to the cycle before the A stage that loaded it (A is the last
// load before J fired) and F from one of the three cycles before A. A refusal must be refused by
// the rule with those counts and the smallest of those F; a kept outcome must be admitted with
// the discharges up to J (the exact counts) and the largest of those F; in between (the
// documented late discharge and late F) either outcome passes. A copy refused as
// DROP_BUFFER_FULL must find no descriptor left but those released in the last seven cycles
// (queue manager chapter: a released descriptor is handed out five cycles later, behind the
// prefetch). Decisions within a few cycles of an admission register change are counted and
// not judged. Counts in ita_env_pkg::ita_probe. Drives nothing.
`timescale 1ps / 1ps
module ita_adm_check #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH
) (
    input logic                            clk,
    input logic                            rst_n,
    input ita_pkg::ita_adm_cfg_t           cfg,         // admission registers
    input logic                     [31:0] free_cells,  // the buffer manager's free-cell count
    input logic                            pkt_valid,   // stored-packet record taken
    input logic                            pkt_ready,
    input ita_pkg::ita_pkt_stored_t        pkt,
    input logic                            a_load,      // A stage loads a J candidate
    input logic                            dis_valid,   // D1 discharge
    input logic                     [31:0] dis_qid,
    input logic                     [31:0] dis_cells,
    input logic                            dis_copy,    // ... returns a copy descriptor
    input ita_pkg::ita_trace_adm_t         trace        // admission outcome of J, one cycle later
);
  import ita_pkg::*;

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned NCD = ita_num_copy_descs(CFG);
  localparam int unsigned HIST = 256;  // cycles of F and discharge history
  localparam int unsigned CFG_GUARD = 8;  // cycles around a register change not judged
  localparam int unsigned DESC_LAG = 7;  // cycles a released descriptor may still be on its way

  typedef struct {
    longint q;
    longint p;
    longint g;
    longint dq;
    longint dp;
    longint dg;
  } cnt_t;

  longint cyc;
  longint q_cells[NQ];
  longint p_cells[NP+1];
  longint g_cells;
  longint q_desc[NQ];
  longint p_desc[NP+1];
  longint g_desc;
  longint f_hist[HIST];
  // Discharges of the recent cycles: cycle, queue, cells, copy.
  longint dis_cyc_q[$];
  int unsigned dis_qid_q[$];
  longint dis_cells_q[$];
  bit dis_copy_q[$];
  int unsigned cells_of[int unsigned];  // head cell -> cells of its record
  longint load_cyc;  // A stage of the candidate now in J
  longint fire_load;  // A stage of the candidate that fired last cycle
  longint cfg_change;
  ita_pkg::ita_adm_cfg_t cfg_r;
  bit reset_seen = 1'b0;  // nothing is judged before the first reset

  // alpha(code) * f as the chapter computes it; -1 when the threshold is off.
  function automatic longint thr(int unsigned code, longint f);
    if (code >= 10) return -1;
    if (code >= 6) return f << (code - 6);
    return f >> (6 - code);
  endfunction

  // The cell rule for n cells into queue qid with counts c and free cells f.
  function automatic bit cell_rule(int unsigned qid, longint n, cnt_t c, longint f);
    int unsigned p;
    int unsigned k;
    longint      t;
    bit          dyn_ok;
    bit          port_ok;
    p = qid / QPP;
    k = qid % QPP;
    if (c.g + n > longint'(cfg_r.global_limit)) return 1'b0;
    if (c.q + n <= longint'(cfg_r.min_cells[k])) return 1'b1;
    t = thr(cfg_r.alpha[k], f);
    dyn_ok = (t < 0) || (c.q < t);
    port_ok = (p == NP) ? (c.p + n <= longint'(cfg_r.trap_limit))
                        : (c.p + n <= longint'(cfg_r.port_limit[p]));
    return dyn_ok && port_ok;
  endfunction

  // The descriptor rule for a copy into queue qid with counts c.
  function automatic bit desc_rule(int unsigned qid, cnt_t c);
    int unsigned p;
    int unsigned k;
    longint      t;
    p = qid / QPP;
    k = qid % QPP;
    if (c.dq < longint'(cfg_r.desc_min[k])) return 1'b1;
    t = thr(cfg_r.desc_alpha[k], longint'(NCD) - c.dg);
    return ((t < 0) || (c.dq < t)) && (c.dp < longint'(cfg_r.desc_port_limit[p]));
  endfunction

  // Counts of queue qid with the discharges of cycles >= from taken back.
  function automatic cnt_t counts(int unsigned qid, longint from);
    cnt_t        c;
    int unsigned p;
    p    = qid / QPP;
    c.q  = q_cells[qid];
    c.p  = p_cells[p];
    c.g  = g_cells;
    c.dq = q_desc[qid];
    c.dp = p_desc[p];
    c.dg = g_desc;
    foreach (dis_cyc_q[i]) begin
      if (dis_cyc_q[i] >= from) begin
        c.g += dis_cells_q[i];
        if (dis_copy_q[i]) c.dg++;
        if (dis_qid_q[i] / QPP == p) begin
          c.p += dis_cells_q[i];
          if (dis_copy_q[i]) c.dp++;
        end
        if (dis_qid_q[i] == qid) begin
          c.q += dis_cells_q[i];
          if (dis_copy_q[i]) c.dq++;
        end
      end
    end
    return c;
  endfunction

  task automatic clear();
    foreach (q_cells[i]) q_cells[i] = 0;
    foreach (p_cells[i]) p_cells[i] = 0;
    foreach (q_desc[i]) q_desc[i] = 0;
    foreach (p_desc[i]) p_desc[i] = 0;
    g_cells = 0;
    g_desc  = 0;
    dis_cyc_q.delete();
    dis_qid_q.delete();
    dis_cells_q.delete();
    dis_copy_q.delete();
    cells_of.delete();
  endtask

  // One outcome of J at cycle cyc - 1, loaded by the A stage at cycle a.
  task automatic judge(longint a);
    int unsigned qid;
    int unsigned p;
    longint      n;
    longint      f_lo;
    longint      f_hi;
    cnt_t        c_late;  // as J reads them at the latest: discharges before A
    cnt_t        c_now;  // exact: every discharge up to J
    bit          cell_may;  // the cell rule admits with the most favourable values
    bit          cell_must;  // ... and with the least favourable ones
    bit          cpu;
    string       what;
    qid = int'(trace.qid);
    p   = qid / QPP;
    cpu = (p == NP);
    if (!cells_of.exists(int'(trace.head_cell))) begin
      ita_env_pkg::ita_log::error(
          $sformatf("%m: outcome for head cell %0d with no stored record", trace.head_cell));
      return;
    end
    n = cells_of[int'(trace.head_cell)];
    if (qid >= NQ) begin
      ita_env_pkg::ita_log::error($sformatf("%m: outcome for queue %0d", qid));
      return;
    end
    if (cyc - a > HIST - 8 || cfg_change + CFG_GUARD >= a) begin
      ita_env_pkg::ita_probe::n_adm_skipped++;
      return;
    end
    f_lo = f_hist[(a-1)%HIST];
    f_hi = f_lo;
    for (longint c = a - 3; c < a - 1; c++) begin
      if (f_hist[c%HIST] < f_lo) f_lo = f_hist[c%HIST];
      if (f_hist[c%HIST] > f_hi) f_hi = f_hist[c%HIST];
    end
    c_late = counts(qid, a);
    c_now = counts(qid, cyc);
    cell_may = cell_rule(qid, n, c_now, f_hi);
    cell_must = cell_rule(qid, n, c_late, f_lo);
    what = $sformatf(
        "%s of %0d cells to queue %0d (Q %0d..%0d, P %0d..%0d, G %0d..%0d, F %0d..%0d)",
        trace.copy ? "copy" : "packet",
        n,
        qid,
        c_now.q,
        c_late.q,
        c_now.p,
        c_late.p,
        c_now.g,
        c_late.g,
        f_lo,
        f_hi
    );
    ita_env_pkg::ita_probe::n_adm_checked++;
    if (trace.kept) begin
      ita_env_pkg::ita_probe::n_adm_kept++;
      if (!cell_may)
        ita_env_pkg::ita_log::error($sformatf("%m: the cell rule forbids the %s", what));
      if (trace.copy) begin
        if (c_now.dg >= NCD)
          ita_env_pkg::ita_log::error($sformatf("%m: %s kept with every descriptor in use", what));
        else if (!desc_rule(qid, c_now))
          ita_env_pkg::ita_log::error($sformatf(
                                      {
                                        "%m: the descriptor rule forbids the %s ",
                                        "(DQ %0d, DP %0d, DG %0d)"
                                      },
                                      what,
                                      c_now.dq,
                                      c_now.dp,
                                      c_now.dg
                                      ));
      end
      if (cell_may && (!cell_must || (trace.copy && !desc_rule(qid, c_late))))
        ita_env_pkg::ita_probe::n_adm_slack++;
    end else if (trace.reason == DROP_ADMISSION || trace.reason == DROP_TRAP_OVERFLOW) begin
      ita_env_pkg::ita_probe::n_adm_refused++;
      if (cell_must)
        ita_env_pkg::ita_log::error($sformatf("%m: the cell rule admits the refused %s", what));
      else if (cell_may) ita_env_pkg::ita_probe::n_adm_slack++;
      if ((trace.reason == DROP_TRAP_OVERFLOW) != cpu)
        ita_env_pkg::ita_log::error($sformatf("%m: %s refused as %s", what, trace.reason.name()));
    end else if (trace.copy && trace.reason == DROP_COPY_ADMISSION) begin
      ita_env_pkg::ita_probe::n_adm_desc_refused++;
      if (!cell_may)
        ita_env_pkg::ita_log::error(
            $sformatf("%m: %s refused as DROP_COPY_ADMISSION, the cell rule refuses it", what));
      else if (desc_rule(qid, c_late))
        ita_env_pkg::ita_log::error($sformatf(
                                    {
                                      "%m: the descriptor rule admits the refused %s ",
                                      "(DQ %0d, DP %0d, DG %0d)"
                                    },
                                    what,
                                    c_late.dq,
                                    c_late.dp,
                                    c_late.dg
                                    ));
      else if (desc_rule(qid, c_now)) ita_env_pkg::ita_probe::n_adm_slack++;
    end else if (trace.copy && trace.reason == DROP_BUFFER_FULL) begin
      longint dg;
      ita_env_pkg::ita_probe::n_adm_desc_refused++;
      dg = c_now.dg;
      foreach (dis_cyc_q[i]) if (dis_cyc_q[i] >= cyc - DESC_LAG && dis_copy_q[i]) dg++;
      if (!cell_may)
        ita_env_pkg::ita_log::error(
            $sformatf("%m: %s refused as DROP_BUFFER_FULL, the cell rule refuses it", what));
      else if (dg < NCD)
        ita_env_pkg::ita_log::error(
            $sformatf(
            "%m: %s refused as DROP_BUFFER_FULL with %0d descriptors in use", what, c_now.dg));
    end else begin
      ita_env_pkg::ita_log::error($sformatf("%m: %s refused as %s", what, trace.reason.name()));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || !reset_seen) begin
      if (rst_n === 1'b0) reset_seen = 1'b1;
      clear();
      cyc        = 0;
      load_cyc   = 0;
      fire_load  = 0;
      cfg_change = 0;
      cfg_r      = cfg;
    end else begin
      if (cfg !== cfg_r) cfg_change = cyc;
      cfg_r            = cfg;
      f_hist[cyc%HIST] = longint'(free_cells);
      // The outcome of the J that fired in the previous cycle, before that cycle's charges.
      if (trace.valid === 1'b1) begin
        judge(fire_load);
        if (trace.kept === 1'b1 && cells_of.exists(int'(trace.head_cell))) begin
          int unsigned q;
          longint      n;
          q = int'(trace.qid);
          n = cells_of[int'(trace.head_cell)];
          q_cells[q] += n;
          p_cells[q/QPP] += n;
          g_cells += n;
          if (trace.copy) begin
            q_desc[q]++;
            p_desc[q/QPP]++;
            g_desc++;
          end
        end
      end
      if (dis_valid === 1'b1) begin
        int unsigned q;
        q = int'(dis_qid);
        q_cells[q] -= longint'(dis_cells);
        p_cells[q/QPP] -= longint'(dis_cells);
        g_cells -= longint'(dis_cells);
        if (dis_copy === 1'b1) begin
          q_desc[q]--;
          p_desc[q/QPP]--;
          g_desc--;
        end
        if (q_cells[q] < 0 || q_desc[q] < 0)
          ita_env_pkg::ita_log::error($sformatf(
                                      {
                                        "%m: queue %0d discharged below zero ",
                                        "(%0d cells, %0d descriptors)"
                                      },
                                      q,
                                      q_cells[q],
                                      q_desc[q]
                                      ));
        dis_cyc_q.push_back(cyc);
        dis_qid_q.push_back(q);
        dis_cells_q.push_back(longint'(dis_cells));
        dis_copy_q.push_back(dis_copy === 1'b1);
      end
      while (dis_cyc_q.size() > 0 && dis_cyc_q[0] < cyc - HIST) begin
        void'(dis_cyc_q.pop_front());
        void'(dis_qid_q.pop_front());
        void'(dis_cells_q.pop_front());
        void'(dis_copy_q.pop_front());
      end
      if (pkt_valid === 1'b1 && pkt_ready === 1'b1 && pkt.aborted !== 1'b1)
        cells_of[int'(pkt.head_cell)] = int'(pkt.cell_count);
      // The A stage of the candidate that fires now is the last load before this cycle.
      fire_load = load_cyc;
      if (a_load === 1'b1) load_cyc = cyc;
      cyc++;
    end
  end
endmodule
