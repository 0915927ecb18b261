// ita_queue_admit: dynamic per-queue admission of the queue manager (Choudhury and Hahne,
// "Dynamic queue length thresholds for shared-memory packet switches"), with a guaranteed
// minimum per queue, a limit per egress port, a separate limit for the CPU queues and a global
// limit, all counted in cells; the same scheme for the copy descriptors of replicated copies,
// counted in descriptors (o_desc_admit).
// A (i_a_load): the candidate's queue, port and cells; its queue, port and global counts (with
//   the charge of the U stage forwarded), the threshold alpha * free, and the limits less the
//   cells needed are registered. The charge of the J decision of the load cycle is registered
//   beside them when it names the same queue, port or (always) the global count.
// J (the cycle after a load, or later while the caller holds): o_admit and o_desc_admit from
//   one add per count and the comparisons. i_charge (J admits and fires) registers the charge
//   into U, with i_charge_desc for a copy.
// U: the charge reaches the counters. D (i_dis_valid): a dequeued copy's cells leave them.
// Latency: o_admit is combinational from the A registers; counts update one cycle after i_charge
// and after i_dis_valid. No handshake.
module ita_queue_admit #(
    parameter  ita_pkg::ita_cfg_t CFG   = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NQ    = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       NQW   = $clog2(NQ),
    localparam int unsigned       OCC_W = ita_pkg::CELL_PTR_W + 4
) (
    input logic i_clk,
    input logic i_rst_n,
    // configuration and buffer state
    input ita_pkg::ita_adm_cfg_t i_cfg,
    input logic [ita_pkg::CELL_PTR_W:0] i_free_cells,
    // A stage: candidate
    input logic i_a_load,
    input logic [NQW-1:0] i_a_pair_qid,  // the two candidates' queues
    input logic [NQW-1:0] i_a_copy_qid,
    input logic i_a_pick_copy,  // the candidate loaded: late, from the join's pick
    input logic [ita_pkg::CELL_CNT_W-1:0] i_a_cells,
    // J stage
    output logic o_admit,  // from the A registers
    output logic o_cpu,  // a CPU queue
    output logic [OCC_W-1:0] o_q_occ,  // Q[q] as the rule compares it (trace tap)
    output logic [OCC_W-1:0] o_thr,  // alpha * F (trace tap)
    output logic o_dyn_off,  // the dynamic threshold is off (trace tap)
    input logic i_charge,  // J admitted and fired
    output logic o_desc_admit,  // a copy may take a descriptor (from the A registers)
    input logic i_charge_desc,  // ... and took one (with i_charge)
    // discharge of a dequeued copy
    input logic i_dis_valid,
    input logic [NQW-1:0] i_dis_qid,
    input logic [ita_pkg::CELL_CNT_W-1:0] i_dis_cells,
    input logic i_dis_copy,  // the dequeued entry returns a copy descriptor
    // occupancy
    output logic [OCC_W-1:0] o_q_cells[NQ],
    output logic [OCC_W-1:0] o_used,
    output logic [OCC_W-1:0] o_cpu_used
);

  import ita_pkg::*;

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_LOG2 = $clog2(QPP);
  localparam int unsigned NAW = $clog2(NA);
  localparam int unsigned LIM_W = CELL_PTR_W + 1;
  // Signed width for "limit - cells" and the compared sums.
  localparam int unsigned CMP_W = OCC_W + 1;
  // Alpha codes: 2 ** (code - ALPHA_ONE); codes above ALPHA_MAX switch the threshold off.
  localparam int unsigned ALPHA_ONE = 6;
  localparam int unsigned ALPHA_MAX = 9;
  localparam int unsigned NCD = ita_num_copy_descs(CFG);
  localparam int unsigned DW = ADM_DESC_W;
  // alpha * FD: up to 2 ** (ALPHA_MAX - ALPHA_ONE) times the pool.
  localparam int unsigned DTHR_W = DW + ALPHA_MAX - ALPHA_ONE;

  if (QPP > MAX_QUEUES_PER_PORT || NP > MAX_PORTS) begin : g_check_cfg
    $error("%m: configuration larger than the admission registers");
  end
  if ((ita_num_cells(CFG) * MAX_COPIES) >= (1 << OCC_W)) begin : g_check_width
    $error("%m: occupancy counters of %0d bits too narrow", OCC_W);
  end
  if (NCD >= (1 << DW)) begin : g_check_desc_width
    $error("%m: descriptor counters of %0d bits too narrow for %0d", DW, NCD);
  end

  // ------------------------------------------------------------------------------------------
  // Counters
  // ------------------------------------------------------------------------------------------

  logic [     OCC_W-1:0] q_cnt_r   [NQ];
  logic [     OCC_W-1:0] p_cnt_r   [NA];
  logic [     OCC_W-1:0] g_cnt_r;
  // U stage: the charge of the last J
  logic                  u_valid_r;
  logic [       NQW-1:0] u_qid_r;
  logic [       NAW-1:0] u_port_r;
  logic [CELL_CNT_W-1:0] u_cells_r;
  logic [       NAW-1:0] dis_port;

  assign dis_port = NAW'(i_dis_qid >> QPP_LOG2);

  // A counter may take a charge and a discharge in one cycle: one three-term update.
  function automatic logic [OCC_W-1:0] updated(logic [OCC_W-1:0] count, logic add,
                                               logic [CELL_CNT_W-1:0] add_cells, logic sub,
                                               logic [CELL_CNT_W-1:0] sub_cells);
    return count + (add ? OCC_W'(add_cells) : '0) - (sub ? OCC_W'(sub_cells) : '0);
  endfunction

  for (genvar q = 0; q < NQ; q++) begin : g_q_cnt
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        q_cnt_r[q] <= '0;
      end else begin
        q_cnt_r[q] <= updated(
            q_cnt_r[q],
            u_valid_r && (u_qid_r == NQW'(q)),
            u_cells_r,
            i_dis_valid && (i_dis_qid == NQW'(q)),
            i_dis_cells
        );
      end
    end
    assign o_q_cells[q] = q_cnt_r[q];
  end

  for (genvar p = 0; p < NA; p++) begin : g_p_cnt
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        p_cnt_r[p] <= '0;
      end else begin
        p_cnt_r[p] <= updated(
            p_cnt_r[p],
            u_valid_r && (u_port_r == NAW'(p)),
            u_cells_r,
            i_dis_valid && (dis_port == NAW'(p)),
            i_dis_cells
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_cnt_r <= '0;
    end else begin
      g_cnt_r <= updated(g_cnt_r, u_valid_r, u_cells_r, i_dis_valid, i_dis_cells);
    end
  end

  assign o_used     = g_cnt_r;
  assign o_cpu_used = p_cnt_r[NA-1];

  // Copy descriptors held per queue, per port and in all, charged with a copy's admission (U)
  // and discharged by its dequeue.
  logic [DW-1:0] dq_cnt_r                                        [NQ];
  logic [DW-1:0] dp_cnt_r                                        [NA];
  logic [DW-1:0] dg_cnt_r;
  logic          u_desc_r;  // the charge of U takes a descriptor
  logic          dis_desc;

  assign dis_desc = i_dis_valid && i_dis_copy;

  function automatic logic [DW-1:0] desc_updated(logic [DW-1:0] count, logic add, logic sub);
    return count + DW'(add) - DW'(sub);
  endfunction

  for (genvar q = 0; q < NQ; q++) begin : g_dq_cnt
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dq_cnt_r[q] <= '0;
      end else begin
        dq_cnt_r[q] <= desc_updated(dq_cnt_r[q], u_desc_r && (u_qid_r == NQW'(q)),
                                    dis_desc && (i_dis_qid == NQW'(q)));
      end
    end
  end

  for (genvar p = 0; p < NA; p++) begin : g_dp_cnt
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dp_cnt_r[p] <= '0;
      end else begin
        dp_cnt_r[p] <= desc_updated(dp_cnt_r[p], u_desc_r && (u_port_r == NAW'(p)),
                                    dis_desc && (dis_port == NAW'(p)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dg_cnt_r <= '0;
    end else begin
      dg_cnt_r <= desc_updated(dg_cnt_r, u_desc_r, dis_desc);
    end
  end

  // ------------------------------------------------------------------------------------------
  // A stage: select and register
  // ------------------------------------------------------------------------------------------

  logic [CELL_PTR_W:0] free_r;  // the buffer manager's count, registered here
  logic [NQW-1:0] a_qid;  // the loaded candidate's queue
  logic [OCC_W-1:0] a_q_cnt;  // its cell count
  logic [DW-1:0] a_dq_cnt;  // its descriptor count
  logic a_u_q_hit;  // U's charge is to its queue
  logic a_j_q_hit;  // J's record is for its queue
  logic [NAW-1:0] a_port;
  logic [QUEUE_W-1:0] a_queue;
  logic a_cpu;
  logic [ALPHA_W-1:0] a_alpha;
  logic [OCC_W-1:0] a_thr;
  logic [LIM_W-1:0] a_plimit;
  logic [OCC_W-1:0] a_q_occ;
  logic [OCC_W-1:0] a_p_occ;
  logic [OCC_W-1:0] a_g_occ;
  // J registers
  logic [NQW-1:0] j_qid_r;
  logic [NAW-1:0] j_port_r;
  logic [CELL_CNT_W-1:0] j_cells_r;
  logic j_cpu_r;
  logic j_dyn_off_r;
  logic [OCC_W-1:0] j_thr_r;
  logic [OCC_W-1:0] j_q_occ_r;
  logic [OCC_W-1:0] j_p_occ_r;
  logic [OCC_W-1:0] j_g_occ_r;
  logic [CELL_CNT_W-1:0] j_q_fwd_r;  // charge of the J decision of the load cycle
  logic [CELL_CNT_W-1:0] j_p_fwd_r;
  logic [CELL_CNT_W-1:0] j_g_fwd_r;
  logic signed [CMP_W-1:0] j_min_room_r;  // MIN - cells
  logic signed [CMP_W-1:0] j_p_room_r;  // port or trap limit - cells
  logic signed [CMP_W-1:0] j_g_room_r;  // global limit - cells
  // Copy descriptors
  logic [DW-1:0] a_dq_occ;
  logic [DW-1:0] a_dp_occ;
  logic [DW-1:0] a_dg_occ;
  logic [ALPHA_W-1:0] a_dalpha;
  logic [DW-1:0] a_dfree;
  logic [DTHR_W-1:0] a_dthr;
  logic [DTHR_W-1:0] a_dthr_less;  // ... of one descriptor less
  logic [DW-1:0] j_dq_occ_r;
  logic [DW-1:0] j_dp_occ_r;
  logic [DW-1:0] j_dmin_r;
  logic [DW-1:0] j_dlimit_r;
  logic [DTHR_W-1:0] j_dthr_r;
  logic [DTHR_W-1:0] j_dthr_less_r;
  logic j_dg_fwd_r;  // the J decision of the load cycle took a descriptor
  logic j_ddyn_off_r;
  logic j_dq_fwd_r;  // descriptor charge of the J decision of the load cycle
  logic j_dp_fwd_r;

  always_ff @(posedge i_clk) begin
    free_r <= i_free_cells;
  end

  // The pick arrives late (from the stored-packet input through the join's arbiter): the NQ:1
  // selects of the queue and descriptor counts, and the compares with U's queue, are made for
  // both candidates beside it, and the pick chooses between their results.
  assign a_qid     = i_a_pick_copy ? i_a_copy_qid : i_a_pair_qid;
  assign a_q_cnt   = i_a_pick_copy ? q_cnt_r[i_a_copy_qid] : q_cnt_r[i_a_pair_qid];
  assign a_dq_cnt  = i_a_pick_copy ? dq_cnt_r[i_a_copy_qid] : dq_cnt_r[i_a_pair_qid];
  assign a_u_q_hit = i_a_pick_copy ? (u_qid_r == i_a_copy_qid) : (u_qid_r == i_a_pair_qid);
  assign a_j_q_hit = i_a_pick_copy ? (j_qid_r == i_a_copy_qid) : (j_qid_r == i_a_pair_qid);

  assign a_port    = NAW'(a_qid >> QPP_LOG2);
  assign a_queue   = QUEUE_W'(32'(a_qid) & (QPP - 1));
  assign a_cpu     = (a_port == NAW'(NA - 1));
  assign a_alpha   = i_cfg.alpha[a_queue];
  assign a_plimit  = a_cpu ? i_cfg.trap_limit : i_cfg.port_limit[a_port[$clog2(MAX_PORTS)-1:0]];

  // alpha * free: a shift left or right of the free count by the code's distance from 1.
  always_comb begin
    if (a_alpha >= ALPHA_W'(ALPHA_ONE)) begin
      a_thr = OCC_W'(free_r) << (a_alpha - ALPHA_W'(ALPHA_ONE));
    end else begin
      a_thr = OCC_W'(free_r) >> (ALPHA_W'(ALPHA_ONE) - a_alpha);
    end
  end

  // Descriptors: counts with U's charge, the unused pool and its alpha multiple (at most
  // 2 ** (ALPHA_MAX - ALPHA_ONE) times the pool).
  assign a_dalpha = i_cfg.desc_alpha[a_queue];
  assign a_dq_occ = a_dq_cnt + DW'(u_desc_r && a_u_q_hit);
  assign a_dp_occ = dp_cnt_r[a_port] + DW'(u_desc_r && (u_port_r == a_port));
  assign a_dg_occ = dg_cnt_r + DW'(u_desc_r);
  assign a_dfree  = DW'(NCD) - a_dg_occ;

  // The threshold of the unused pool as A sees it, and of one descriptor less: J takes the
  // second when the J decision of the load cycle took a descriptor (a 2:1 select, no add).
  function automatic logic [DTHR_W-1:0] desc_thr(logic [ALPHA_W-1:0] code, logic [DW-1:0] free);
    if (code >= ALPHA_W'(ALPHA_ONE)) begin
      return DTHR_W'(free) << (code - ALPHA_W'(ALPHA_ONE));
    end
    return DTHR_W'(free) >> (ALPHA_W'(ALPHA_ONE) - code);
  endfunction

  assign a_dthr = desc_thr(a_dalpha, a_dfree);
  assign a_dthr_less = desc_thr(a_dalpha, a_dfree - DW'(a_dfree != '0));

  // Counts with the charge of the U stage, which reaches the counters only at the end of this
  // cycle.
  assign a_q_occ = a_q_cnt + ((u_valid_r && a_u_q_hit) ? OCC_W'(u_cells_r) : '0);
  assign a_p_occ = p_cnt_r[a_port] + ((u_valid_r && (u_port_r == a_port)) ? OCC_W'(u_cells_r) : '0);
  assign a_g_occ = g_cnt_r + (u_valid_r ? OCC_W'(u_cells_r) : '0);

  always_ff @(posedge i_clk) begin
    if (i_a_load) begin
      j_qid_r       <= a_qid;
      j_port_r      <= a_port;
      j_cells_r     <= i_a_cells;
      j_cpu_r       <= a_cpu;
      j_dyn_off_r   <= (a_alpha > ALPHA_W'(ALPHA_MAX));
      j_thr_r       <= a_thr;
      j_q_occ_r     <= a_q_occ;
      j_p_occ_r     <= a_p_occ;
      j_g_occ_r     <= a_g_occ;
      j_min_room_r  <= $signed(CMP_W'(i_cfg.min_cells[a_queue])) - $signed(CMP_W'(i_a_cells));
      j_p_room_r    <= $signed(CMP_W'(a_plimit)) - $signed(CMP_W'(i_a_cells));
      j_g_room_r    <= $signed(CMP_W'(i_cfg.global_limit)) - $signed(CMP_W'(i_a_cells));
      j_q_fwd_r     <= (i_charge && a_j_q_hit) ? j_cells_r : '0;
      j_p_fwd_r     <= (i_charge && (j_port_r == a_port)) ? j_cells_r : '0;
      j_g_fwd_r     <= i_charge ? j_cells_r : '0;
      j_dq_occ_r    <= a_dq_occ;
      j_dp_occ_r    <= a_dp_occ;
      j_dmin_r      <= i_cfg.desc_min[a_queue];
      j_dlimit_r    <= i_cfg.desc_port_limit[a_port];
      j_dthr_r      <= a_dthr;
      j_dthr_less_r <= a_dthr_less;
      j_dg_fwd_r    <= i_charge_desc;
      j_ddyn_off_r  <= (a_dalpha > ALPHA_W'(ALPHA_MAX));
      j_dq_fwd_r    <= i_charge_desc && a_j_q_hit;
      j_dp_fwd_r    <= i_charge_desc && (j_port_r == a_port);
    end
  end

  // ------------------------------------------------------------------------------------------
  // J stage: the rule
  // ------------------------------------------------------------------------------------------

  logic [OCC_W-1:0] q_occ;
  logic [OCC_W-1:0] p_occ;
  logic [OCC_W-1:0] g_occ;
  logic             global_ok;
  logic             min_ok;
  logic             dyn_ok;
  logic             port_ok;

  assign q_occ     = j_q_occ_r + OCC_W'(j_q_fwd_r);
  assign p_occ     = j_p_occ_r + OCC_W'(j_p_fwd_r);
  assign g_occ     = j_g_occ_r + OCC_W'(j_g_fwd_r);
  assign global_ok = $signed(CMP_W'(g_occ)) <= j_g_room_r;
  assign min_ok    = $signed(CMP_W'(q_occ)) <= j_min_room_r;
  assign dyn_ok    = j_dyn_off_r || (q_occ < j_thr_r);
  assign port_ok   = $signed(CMP_W'(p_occ)) <= j_p_room_r;
  assign o_admit   = global_ok && (min_ok || (dyn_ok && port_ok));

  // Copy descriptors: the same rule, strict compares of counts against the limits.
  logic [    DW-1:0] dq_occ;
  logic [    DW-1:0] dp_occ;

  logic [DTHR_W-1:0] dthr;
  logic              ddyn_ok;

  assign dq_occ       = j_dq_occ_r + DW'(j_dq_fwd_r);
  assign dp_occ       = j_dp_occ_r + DW'(j_dp_fwd_r);
  assign dthr         = j_dg_fwd_r ? j_dthr_less_r : j_dthr_r;
  assign ddyn_ok      = j_ddyn_off_r || (DTHR_W'(dq_occ) < dthr);
  assign o_desc_admit = (dq_occ < j_dmin_r) || (ddyn_ok && (dp_occ < j_dlimit_r));
  assign o_cpu        = j_cpu_r;
  assign o_q_occ      = q_occ;
  assign o_thr        = j_thr_r;
  assign o_dyn_off    = j_dyn_off_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u_valid_r <= 1'b0;
      u_desc_r  <= 1'b0;
    end else begin
      u_valid_r <= i_charge;
      u_desc_r  <= i_charge && i_charge_desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_charge) begin
      u_qid_r   <= j_qid_r;
      u_port_r  <= j_port_r;
      u_cells_r <= j_cells_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The global count is the sum of the port counts, and no count goes below zero.
  logic [OCC_W+3:0] port_sum;
  always_comb begin
    port_sum = '0;
    for (int p = 0; p < NA; p++) port_sum += (OCC_W + 4)'(p_cnt_r[p]);
  end

  property p_global_sum;
    @(posedge i_clk) disable iff (!i_rst_n) port_sum == (OCC_W + 4)'(g_cnt_r);
  endproperty
  a_global_sum :
  assert property (p_global_sum)
  else $error("%m: global cell count %0d differs from the sum of the ports", g_cnt_r);

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_dis_valid |-> (32'(q_cnt_r[i_dis_qid]) +
                     ((u_valid_r && (u_qid_r == i_dis_qid)) ? 32'(u_cells_r) : 0))
                    >= 32'(i_dis_cells);
  endproperty
  a_no_underflow :
  assert property (p_no_underflow)
  else $error("%m: queue %0d discharges more cells than it holds", i_dis_qid);

  // Descriptors: the global count is the sum of the port counts, no count goes below zero or
  // above the pool, and a descriptor is charged only for an admitted copy.
  logic [DW+3:0] dport_sum;
  always_comb begin
    dport_sum = '0;
    for (int p = 0; p < NA; p++) dport_sum += (DW + 4)'(dp_cnt_r[p]);
  end

  property p_desc_sum;
    @(posedge i_clk) disable iff (!i_rst_n)
    (dport_sum == (DW + 4)'(dg_cnt_r)) && (32'(dg_cnt_r) <= NCD);
  endproperty
  a_desc_sum :
  assert property (p_desc_sum)
  else $error("%m: %0d copy descriptors counted, ports sum to %0d", dg_cnt_r, dport_sum);

  property p_desc_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    dis_desc |-> (32'(dq_cnt_r[i_dis_qid]) + 32'(u_desc_r && (u_qid_r == i_dis_qid))) >= 1;
  endproperty
  a_desc_no_underflow :
  assert property (p_desc_no_underflow)
  else $error("%m: queue %0d returns a copy descriptor it does not hold", i_dis_qid);

  property p_desc_charge;
    @(posedge i_clk) disable iff (!i_rst_n) i_charge_desc |-> i_charge && o_desc_admit;
  endproperty
  a_desc_charge :
  assert property (p_desc_charge)
  else $error("%m: descriptor charge of a copy not admitted");

  property p_charge_after_load;
    @(posedge i_clk) disable iff (!i_rst_n) i_charge |-> o_admit;
  endproperty
  a_charge_after_load :
  assert property (p_charge_after_load)
  else $error("%m: charge of a refused copy");
`endif

endmodule
