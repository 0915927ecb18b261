// ita_queue_admit: dynamic per-queue admission of the queue manager (Choudhury and Hahne,
// "Dynamic queue length thresholds for shared-memory packet switches"), with a guaranteed
// minimum per queue, a limit per egress port, a separate limit for the CPU queues and a global
// limit, all counted in cells; the same scheme for the copy descriptors of replicated copies,
// counted in descriptors (o_desc_admit).
// A (i_a_load): for every candidate (the pair forwarded, the pair trapped, the copy) the queue,
//   port and cells, the queue and port counts as the counters hold them, the charges of U and
//   of the J decision of the load cycle that they do not hold yet (one forwarded charge per
//   count), the thresholds and the limits less the cells; the late pick registers one (AND-OR).
// J (the cycle after a load, or later while the caller holds): o_admit and o_desc_admit from
//   one add per count and the comparisons. i_charge (J admits and fires) registers the charge
//   into U, with i_charge_desc for a copy.
// U: the charge reaches the counters. D (i_dis_valid): a dequeued copy's cells leave them.
// Table write of a queue's cell count (i_cw_valid, a pulse): held until two cycles in a row
// without a charge (U) or a discharge, then the queue's count becomes i_cw_cells and its port's
// and the global count change by the same difference (registered in the cycle before), so the
// sums stay exact; o_cw_done pulses in the cycle after.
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
    input logic [NQW-1:0] i_a_pair_qid,  // the candidates' queues: the pair by its dst_port
    input logic i_a_pair_trap,  // the pair is a trap (its queue_id at the CPU port): late
    input logic [NQW-1:0] i_a_copy_qid,
    input logic i_a_pick_copy,  // the candidate loaded: late, from the join's pick
    input logic [ita_pkg::CELL_CNT_W-1:0] i_a_pair_cells,  // the candidates' cells
    input logic [ita_pkg::CELL_CNT_W-1:0] i_a_copy_cells,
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
    // table write of a queue's cell count
    input logic i_cw_valid,
    input logic [NQW-1:0] i_cw_qid,
    input logic [OCC_W-1:0] i_cw_cells,
    output logic o_cw_done,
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

  // Packed arrays: an unpacked array that is reset becomes a memory in synthesis, whose flops
  // keep the reset only inside their data logic, which a gate-level run from X does not resolve.
  typedef logic [OCC_W-1:0] occ_t;
  occ_t [        NQ-1:0] q_cnt_r;
  occ_t [        NA-1:0] p_cnt_r;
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

  // Table write: the difference to the queue's count is registered in every cycle while the
  // write waits, and applied in a cycle that, like the one before it, has no charge and no
  // discharge, so the registered difference is the count's.
  logic             cw_pend_r;
  logic [  NQW-1:0] cw_qid_r;
  logic [  NAW-1:0] cw_port_r;
  logic [OCC_W-1:0] cw_cells_r;
  logic [OCC_W-1:0] cw_diff_r;
  logic             quiet;  // no charge and no discharge in this cycle
  logic             quiet_r;
  logic             cw_apply;
  logic             cw_done_r;

  assign quiet    = !u_valid_r && !i_dis_valid;
  assign cw_apply = cw_pend_r && quiet && quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_pend_r <= 1'b0;
      quiet_r   <= 1'b0;
      cw_done_r <= 1'b0;
    end else begin
      cw_pend_r <= i_cw_valid || (cw_pend_r && !cw_apply);
      quiet_r   <= quiet && !i_cw_valid;
      cw_done_r <= cw_apply;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cw_valid) begin
      cw_qid_r   <= i_cw_qid;
      cw_port_r  <= NAW'(i_cw_qid >> QPP_LOG2);
      cw_cells_r <= i_cw_cells;
    end
    cw_diff_r <= cw_cells_r - q_cnt_r[cw_qid_r];
  end

  assign o_cw_done = cw_done_r;

  for (genvar q = 0; q < NQ; q++) begin : g_q_cnt
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        q_cnt_r[q] <= '0;
      end else if (cw_apply && (cw_qid_r == NQW'(q))) begin
        q_cnt_r[q] <= cw_cells_r;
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
      end else if (cw_apply && (cw_port_r == NAW'(p))) begin
        p_cnt_r[p] <= p_cnt_r[p] + cw_diff_r;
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
    end else if (cw_apply) begin
      g_cnt_r <= g_cnt_r + cw_diff_r;
    end else begin
      g_cnt_r <= updated(g_cnt_r, u_valid_r, u_cells_r, i_dis_valid, i_dis_cells);
    end
  end

  assign o_used     = g_cnt_r;
  assign o_cpu_used = p_cnt_r[NA-1];

  // Copy descriptors held per queue, per port and in all, charged with a copy's admission (U)
  // and discharged by its dequeue.
  typedef logic [DW-1:0] desc_cnt_t;
  desc_cnt_t [NQ-1:0] dq_cnt_r;  // packed, as the cell counters
  desc_cnt_t [NA-1:0] dp_cnt_r;
  logic      [DW-1:0] dg_cnt_r;
  logic               u_desc_r;  // the charge of U takes a descriptor
  logic               dis_desc;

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

  // The candidates of the A stage: the pair at the heads at the queue of its decision's
  // dst_port, the same pair trapped (the decision's queue_id at the CPU port) and the head copy.
  // The pair's trap flag, a compare of the decision's action, chooses between the first two
  // with the pick, after the selects, instead of in front of every select line.
  localparam int unsigned CANDS = 3;
  localparam int unsigned CAND_PAIR = 0;
  localparam int unsigned CAND_TRAP = 1;
  localparam int unsigned CAND_COPY = 2;
  // Charges not yet in the counters when A reads them: U's and J's, of at most one frame each.
  localparam int unsigned FWD_W = CELL_CNT_W + 1;
  localparam int unsigned DFWD_W = 2;

  // Everything the J registers take from one candidate. The "_u" charges are U's alone, the
  // "_uj" ones U's and J's, for the case that J charges in the load cycle (i_charge).
  typedef struct packed {
    logic [NQW-1:0]          qid;
    logic [NAW-1:0]          port;
    logic [CELL_CNT_W-1:0]   cells;
    logic                    cpu;
    logic                    dyn_off;
    logic [OCC_W-1:0]        thr;
    logic [OCC_W-1:0]        q_occ;
    logic [OCC_W-1:0]        p_occ;
    logic [FWD_W-1:0]        q_fwd_u;
    logic [FWD_W-1:0]        q_fwd_uj;
    logic [FWD_W-1:0]        p_fwd_u;
    logic [FWD_W-1:0]        p_fwd_uj;
    logic signed [CMP_W-1:0] min_room;   // MIN - cells
    logic signed [CMP_W-1:0] p_room;     // port or trap limit - cells
    logic signed [CMP_W-1:0] g_room;     // global limit - cells
    logic [DW-1:0]           dq_occ;
    logic [DW-1:0]           dp_occ;
    logic [DFWD_W-1:0]       dq_fwd_u;
    logic [DFWD_W-1:0]       dq_fwd_uj;
    logic [DFWD_W-1:0]       dp_fwd_u;
    logic [DFWD_W-1:0]       dp_fwd_uj;
    logic [DW-1:0]           dmin;
    logic [DW-1:0]           dlimit;
    logic [DTHR_W-1:0]       dthr;
    logic [DTHR_W-1:0]       dthr_less;  // ... of one descriptor less
    logic                    ddyn_off;
  } adm_cand_t;

  localparam int unsigned CAND_W = $bits(adm_cand_t);

  logic [CELL_PTR_W:0] free_r;  // the buffer manager's count, registered here
  logic [CANDS-1:0] c_pick;  // the candidate loaded, one-hot
  logic [NQW-1:0] c_qid[CANDS];  // the candidate's queue
  logic [CELL_CNT_W-1:0] c_cells[CANDS];  // its cells
  logic [NAW-1:0] c_port[CANDS];
  logic c_cpu[CANDS];
  logic [QUEUE_W-1:0] c_queue[CANDS];
  logic [ALPHA_W-1:0] c_alpha[CANDS];
  logic [ALPHA_W-1:0] c_dalpha[CANDS];
  logic [LIM_W-1:0] c_plimit[CANDS];
  logic c_u_q_hit[CANDS];  // U's charge is to its queue
  logic c_u_p_hit[CANDS];  // ... to its port
  logic c_j_q_hit[CANDS];  // J's record is for its queue
  logic c_j_p_hit[CANDS];  // ... for its port
  adm_cand_t cand[CANDS];
  adm_cand_t a_sel;  // the picked candidate
  logic [FWD_W-1:0] u_fwd;  // U's charge
  logic [FWD_W-1:0] a_g_fwd_u;
  logic [FWD_W-1:0] a_g_fwd_uj;
  logic [DW-1:0] a_dg_occ;
  logic [DW-1:0] a_dfree;
  logic [DW-1:0] a_dfree_less;  // ... after one more descriptor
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
  logic [FWD_W-1:0] j_q_fwd_r;  // charges of U and J not yet in the counters
  logic [FWD_W-1:0] j_p_fwd_r;
  logic [FWD_W-1:0] j_g_fwd_r;
  logic signed [CMP_W-1:0] j_min_room_r;  // MIN - cells
  logic signed [CMP_W-1:0] j_p_room_r;  // port or trap limit - cells
  logic signed [CMP_W-1:0] j_g_room_r;  // global limit - cells
  // Copy descriptors
  logic [DW-1:0] j_dq_occ_r;
  logic [DW-1:0] j_dp_occ_r;
  logic [DW-1:0] j_dmin_r;
  logic [DW-1:0] j_dlimit_r;
  logic [DTHR_W-1:0] j_dthr_r;
  logic [DTHR_W-1:0] j_dthr_less_r;
  logic j_dg_fwd_r;  // the J decision of the load cycle took a descriptor
  logic j_ddyn_off_r;
  logic [DFWD_W-1:0] j_dq_fwd_r;  // descriptor charges of U and J not yet in the counters
  logic [DFWD_W-1:0] j_dp_fwd_r;

  always_ff @(posedge i_clk) begin
    free_r <= i_free_cells;
  end

  // alpha * free: a shift left or right of the free count by the code's distance from 1.
  function automatic logic [OCC_W-1:0] cell_thr(logic [ALPHA_W-1:0] code,
                                                logic [CELL_PTR_W:0] free);
    if (code >= ALPHA_W'(ALPHA_ONE)) begin
      return OCC_W'(free) << (code - ALPHA_W'(ALPHA_ONE));
    end
    return OCC_W'(free) >> (ALPHA_W'(ALPHA_ONE) - code);
  endfunction

  // The same for the unused descriptor pool (at most 2 ** (ALPHA_MAX - ALPHA_ONE) times it).
  function automatic logic [DTHR_W-1:0] desc_thr(logic [ALPHA_W-1:0] code, logic [DW-1:0] free);
    if (code >= ALPHA_W'(ALPHA_ONE)) begin
      return DTHR_W'(free) << (code - ALPHA_W'(ALPHA_ONE));
    end
    return DTHR_W'(free) >> (ALPHA_W'(ALPHA_ONE) - code);
  endfunction

  // U's charge, and the global counts' forwarded charges; the unused descriptor pool as A sees
  // it (with U's charge, for the thresholds shifted here): the same for both candidates.
  assign u_fwd              = u_valid_r ? FWD_W'(u_cells_r) : '0;
  assign a_g_fwd_u          = u_fwd;
  assign a_g_fwd_uj         = u_fwd + FWD_W'(j_cells_r);
  assign a_dg_occ           = dg_cnt_r + DW'(u_desc_r);
  assign a_dfree            = DW'(NCD) - a_dg_occ;
  assign a_dfree_less       = a_dfree - DW'(a_dfree != '0);

  assign c_qid[CAND_PAIR]   = i_a_pair_qid;
  assign c_qid[CAND_TRAP]   = NQW'(((NA - 1) << QPP_LOG2) | (32'(i_a_pair_qid) & (QPP - 1)));
  assign c_qid[CAND_COPY]   = i_a_copy_qid;
  assign c_cells[CAND_PAIR] = i_a_pair_cells;
  assign c_cells[CAND_TRAP] = i_a_pair_cells;
  assign c_cells[CAND_COPY] = i_a_copy_cells;
  assign c_pick[CAND_PAIR]  = !i_a_pick_copy && !i_a_pair_trap;
  assign c_pick[CAND_TRAP]  = !i_a_pick_copy && i_a_pair_trap;
  assign c_pick[CAND_COPY]  = i_a_pick_copy;

  // The pick arrives late (from the stored-packet input through the join's arbiter): every
  // value the J registers take is formed for every candidate beside it. A count is taken as
  // its counter holds it (an NQ:1 or NA:1 select and nothing after it); the charges of U and
  // J that it does not hold yet are formed apart (compares of registered queue indices and
  // one small add) and added in J.
  for (genvar c = 0; c < CANDS; c++) begin : g_cand
    assign c_port[c] = NAW'(c_qid[c] >> QPP_LOG2);
    assign c_queue[c] = QUEUE_W'(32'(c_qid[c]) & (QPP - 1));
    assign c_cpu[c] = (c_port[c] == NAW'(NA - 1));
    assign c_alpha[c] = i_cfg.alpha[c_queue[c]];
    assign c_dalpha[c] = i_cfg.desc_alpha[c_queue[c]];
    assign c_u_q_hit[c] = (u_qid_r == c_qid[c]);
    assign c_j_q_hit[c] = (j_qid_r == c_qid[c]);
    assign c_u_p_hit[c] = (u_port_r == c_port[c]);
    assign c_j_p_hit[c] = (j_port_r == c_port[c]);
    assign c_plimit[c] = c_cpu[c] ? i_cfg.trap_limit : i_cfg.port_limit[c_port[c][$clog2(
        MAX_PORTS
    )-1:0]];

    always_comb begin
      cand[c] = '0;
      cand[c].qid = c_qid[c];
      cand[c].port = c_port[c];
      cand[c].cells = c_cells[c];
      cand[c].cpu = c_cpu[c];
      cand[c].dyn_off = (c_alpha[c] > ALPHA_W'(ALPHA_MAX));
      cand[c].thr = cell_thr(c_alpha[c], free_r);
      cand[c].q_occ = q_cnt_r[c_qid[c]];
      cand[c].p_occ = p_cnt_r[c_port[c]];
      cand[c].q_fwd_u = c_u_q_hit[c] ? u_fwd : '0;
      cand[c].q_fwd_uj = cand[c].q_fwd_u + (c_j_q_hit[c] ? FWD_W'(j_cells_r) : '0);
      cand[c].p_fwd_u = c_u_p_hit[c] ? u_fwd : '0;
      cand[c].p_fwd_uj = cand[c].p_fwd_u + (c_j_p_hit[c] ? FWD_W'(j_cells_r) : '0);
      cand[c].min_room = $signed(CMP_W'(i_cfg.min_cells[c_queue[c]])) - $signed(CMP_W'(c_cells[c]));
      cand[c].p_room = $signed(CMP_W'(c_plimit[c])) - $signed(CMP_W'(c_cells[c]));
      cand[c].g_room = $signed(CMP_W'(i_cfg.global_limit)) - $signed(CMP_W'(c_cells[c]));
      cand[c].dq_occ = dq_cnt_r[c_qid[c]];
      cand[c].dp_occ = dp_cnt_r[c_port[c]];
      cand[c].dq_fwd_u = DFWD_W'(u_desc_r && c_u_q_hit[c]);
      cand[c].dq_fwd_uj = cand[c].dq_fwd_u + DFWD_W'(c_j_q_hit[c]);
      cand[c].dp_fwd_u = DFWD_W'(u_desc_r && c_u_p_hit[c]);
      cand[c].dp_fwd_uj = cand[c].dp_fwd_u + DFWD_W'(c_j_p_hit[c]);
      cand[c].dmin = i_cfg.desc_min[c_queue[c]];
      cand[c].dlimit = i_cfg.desc_port_limit[c_port[c]];
      // The thresholds of the unused pool as A sees it and of one descriptor less (J takes the
      // second when the J decision of the load cycle took a descriptor: a 2:1 select, no add).
      cand[c].dthr = desc_thr(c_dalpha[c], a_dfree);
      cand[c].dthr_less = desc_thr(c_dalpha[c], a_dfree_less);
      cand[c].ddyn_off = (c_dalpha[c] > ALPHA_W'(ALPHA_MAX));
    end
  end

  // The pick as an AND-OR of the results: synthesis merges operators of one kind that feed
  // one multiplexer into one operator after a multiplexer of their inputs, which would put the
  // late pick back in front of the selects and adds; an AND-OR it does not merge.
  always_comb begin
    a_sel = '0;
    for (int c = 0; c < CANDS; c++) begin
      a_sel = adm_cand_t'(a_sel | ({CAND_W{c_pick[c]}} & cand[c]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_a_load) begin
      j_qid_r       <= a_sel.qid;
      j_port_r      <= a_sel.port;
      j_cells_r     <= a_sel.cells;
      j_cpu_r       <= a_sel.cpu;
      j_dyn_off_r   <= a_sel.dyn_off;
      j_thr_r       <= a_sel.thr;
      j_q_occ_r     <= a_sel.q_occ;
      j_p_occ_r     <= a_sel.p_occ;
      j_g_occ_r     <= g_cnt_r;
      j_min_room_r  <= a_sel.min_room;
      j_p_room_r    <= a_sel.p_room;
      j_g_room_r    <= a_sel.g_room;
      j_q_fwd_r     <= i_charge ? a_sel.q_fwd_uj : a_sel.q_fwd_u;
      j_p_fwd_r     <= i_charge ? a_sel.p_fwd_uj : a_sel.p_fwd_u;
      j_g_fwd_r     <= i_charge ? a_g_fwd_uj : a_g_fwd_u;
      j_dq_occ_r    <= a_sel.dq_occ;
      j_dp_occ_r    <= a_sel.dp_occ;
      j_dmin_r      <= a_sel.dmin;
      j_dlimit_r    <= a_sel.dlimit;
      j_dthr_r      <= a_sel.dthr;
      j_dthr_less_r <= a_sel.dthr_less;
      j_dg_fwd_r    <= i_charge_desc;
      j_ddyn_off_r  <= a_sel.ddyn_off;
      j_dq_fwd_r    <= i_charge_desc ? a_sel.dq_fwd_uj : a_sel.dq_fwd_u;
      j_dp_fwd_r    <= i_charge_desc ? a_sel.dp_fwd_uj : a_sel.dp_fwd_u;
    end
  end

  // ------------------------------------------------------------------------------------------
  // J stage: the rule
  // ------------------------------------------------------------------------------------------

  // Every compare of the rule is the sign of one three-operand sum of J registers (a count,
  // the forwarded charge and a limit or threshold: a carry-save level and one carry chain),
  // not an add of the charge followed by a compare: the rule ends in o_admit and
  // o_desc_admit, which the caller's J outcome carries to the buffer manager's reference-set
  // offer in the same cycle. RULE_W holds every such sum with its sign.
  localparam int unsigned RULE_W = ((CMP_W > DTHR_W) ? CMP_W : DTHR_W) + 2;

  logic [ OCC_W-1:0] q_occ;  // Q with the forwarded charge (trace tap)
  logic [RULE_W-1:0] g_rest;  // global room less G and the charge
  logic [RULE_W-1:0] min_rest;  // MIN room less Q and the charge
  logic [RULE_W-1:0] thr_over;  // Q and the charge less the threshold
  logic [RULE_W-1:0] p_rest;  // port room less P and the charge
  logic              global_ok;
  logic              min_ok;
  logic              dyn_ok;
  logic              port_ok;

  assign q_occ     = j_q_occ_r + OCC_W'(j_q_fwd_r);
  assign g_rest    = RULE_W'(j_g_room_r) - RULE_W'(j_g_occ_r) - RULE_W'(j_g_fwd_r);
  assign min_rest  = RULE_W'(j_min_room_r) - RULE_W'(j_q_occ_r) - RULE_W'(j_q_fwd_r);
  assign thr_over  = RULE_W'(j_q_occ_r) + RULE_W'(j_q_fwd_r) - RULE_W'(j_thr_r);
  assign p_rest    = RULE_W'(j_p_room_r) - RULE_W'(j_p_occ_r) - RULE_W'(j_p_fwd_r);
  assign global_ok = !g_rest[RULE_W-1];
  assign min_ok    = !min_rest[RULE_W-1];
  assign dyn_ok    = j_dyn_off_r || thr_over[RULE_W-1];
  assign port_ok   = !p_rest[RULE_W-1];
  assign o_admit   = global_ok && (min_ok || (dyn_ok && port_ok));

  // Copy descriptors: the same rule, strict compares of counts against the limits (the sign of
  // count + charge - limit).
  logic [DTHR_W-1:0] dthr;
  logic [RULE_W-1:0] dmin_over;
  logic [RULE_W-1:0] dthr_over;
  logic [RULE_W-1:0] dlimit_over;
  logic              ddyn_ok;

  assign dthr         = j_dg_fwd_r ? j_dthr_less_r : j_dthr_r;
  assign dmin_over    = RULE_W'(j_dq_occ_r) + RULE_W'(j_dq_fwd_r) - RULE_W'(j_dmin_r);
  assign dthr_over    = RULE_W'(j_dq_occ_r) + RULE_W'(j_dq_fwd_r) - RULE_W'(dthr);
  assign dlimit_over  = RULE_W'(j_dp_occ_r) + RULE_W'(j_dp_fwd_r) - RULE_W'(j_dlimit_r);
  assign ddyn_ok      = j_ddyn_off_r || dthr_over[RULE_W-1];
  assign o_desc_admit = dmin_over[RULE_W-1] || (ddyn_ok && dlimit_over[RULE_W-1]);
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

  // A count write is applied only where no charge or discharge changes a count, and comes
  // alone.
  property p_cw_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) cw_apply |-> !u_valid_r && !i_dis_valid;
  endproperty
  a_cw_quiet :
  assert property (p_cw_quiet)
  else $error("%m: cell-count write applied with a charge or discharge");

  property p_cw_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_cw_valid |-> !cw_pend_r;
  endproperty
  a_cw_alone :
  assert property (p_cw_alone)
  else $error("%m: cell-count write while one waits");

  property p_charge_after_load;
    @(posedge i_clk) disable iff (!i_rst_n) i_charge |-> o_admit;
  endproperty
  a_charge_after_load :
  assert property (p_charge_after_load)
  else $error("%m: charge of a refused copy");
`endif

endmodule
