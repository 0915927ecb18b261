// ita_bufq_admission: the admission rule of the queue manager as the admission chapter states
// it (dynamic thresholds after Choudhury and Hahne, "Dynamic queue length thresholds for
// shared-memory packet switches", with a guaranteed minimum per queue, a limit per egress
// port, a global limit and a limit for the CPU trap queues), in 64-byte cells:
//   admitted when G + n <= GLOBAL_LIMIT and (Q[q] + n <= MIN[k] or (DYN_OK and PORT_OK)),
//   DYN_OK = ALPHA[k] >= 10 or Q[q] < alpha * F, alpha * F = F << (a - 6) or F >> (6 - a),
//   PORT_OK = P[p] + n <= PORT_LIMIT[p] (MAC port), T + n <= TRAP_LIMIT (CPU port),
// with k = the queue's index within its port and F the buffer's free cells. The counters are
// charged by admitted copies and discharged by dequeues; the parameters start at the reset
// values (every limit the whole buffer, MIN 0, ALPHA 15: dynamic threshold off). Copy
// descriptors (admission chapter, "Copy descriptors"), checked for a copy with a descriptor
// left: admitted when DQ[q] < DMIN[k] or (DDYN_OK and DP[p] < DPORT_LIMIT[p]), DDYN_OK =
// DALPHA[k] >= 10 or DQ[q] < alpha * (NCD - DG); reset values DALPHA 15, DMIN 0, limits NCD.
class ita_bufq_admission;
  int unsigned nc;
  int unsigned np;
  int unsigned qpp;
  int unsigned global_limit;
  int unsigned trap_limit;
  int unsigned port_limit     [$];
  int unsigned alpha_code     [$];
  int unsigned min_cells      [$];
  int unsigned q_cells        [$];
  int unsigned p_cells        [$];
  int unsigned g_cells;
  int unsigned ncd;
  int unsigned desc_port_limit[$];  // every port, the CPU port last
  int unsigned desc_alpha     [$];
  int unsigned desc_min       [$];
  int unsigned q_descs        [$];
  int unsigned p_descs        [$];
  int unsigned g_descs;

  function new(ita_pkg::ita_cfg_t cfg);
    nc  = ita_pkg::ita_num_cells(cfg);
    np  = cfg.num_ports;
    qpp = cfg.queues_per_port;
    for (int p = 0; p < np; p++) port_limit.push_back(nc);
    for (int k = 0; k < qpp; k++) begin
      alpha_code.push_back(15);
      min_cells.push_back(0);
    end
    for (int q = 0; q < (np + 1) * qpp; q++) q_cells.push_back(0);
    for (int p = 0; p <= np; p++) p_cells.push_back(0);
    global_limit = nc;
    trap_limit   = nc;
    g_cells      = 0;
    ncd          = ita_pkg::ita_num_copy_descs(cfg);
    for (int p = 0; p <= np; p++) begin
      desc_port_limit.push_back(ncd);
      p_descs.push_back(0);
    end
    for (int k = 0; k < qpp; k++) begin
      desc_alpha.push_back(15);
      desc_min.push_back(0);
    end
    for (int q = 0; q < (np + 1) * qpp; q++) q_descs.push_back(0);
    g_descs = 0;
  endfunction

  // The copy descriptor rule for a copy to queue q.
  function bit admit_desc(int unsigned q);
    int unsigned p;
    int unsigned k;
    bit          dyn_ok;
    p = q / qpp;
    k = q % qpp;
    if (q_descs[q] < desc_min[k]) return 1'b1;
    dyn_ok = desc_alpha[k] >= 10 || longint'(q_descs[q]) < threshold(desc_alpha[k], ncd - g_descs);
    return dyn_ok && p_descs[p] < desc_port_limit[p];
  endfunction

  function void charge_desc(int unsigned q, int d);
    q_descs[q] += d;
    p_descs[q/qpp] += d;
    g_descs += d;
  endfunction

  // alpha(a) * F with the chapter's shifts (the right shift truncates).
  static function longint unsigned threshold(int unsigned a, int unsigned f);
    if (a >= 6) return longint'(f) << (a - 6);
    return longint'(f) >> (6 - a);
  endfunction

  function bit admit(int unsigned q, int unsigned n, int unsigned f);
    int unsigned p;
    int unsigned k;
    bit          dyn_ok;
    bit          port_ok;
    p = q / qpp;
    k = q % qpp;
    if (g_cells + n > global_limit) return 1'b0;
    if (q_cells[q] + n <= min_cells[k]) return 1'b1;
    dyn_ok  = alpha_code[k] >= 10 || longint'(q_cells[q]) < threshold(alpha_code[k], f);
    port_ok = (p == np) ? (p_cells[np] + n <= trap_limit) : (p_cells[p] + n <= port_limit[p]);
    return dyn_ok && port_ok;
  endfunction

  // The drop reason of a refusal for queue q.
  function ita_pkg::ita_drop_reason_e reason(int unsigned q);
    return (q / qpp == np) ? ita_pkg::DROP_TRAP_OVERFLOW : ita_pkg::DROP_ADMISSION;
  endfunction

  function void charge(int unsigned q, int unsigned n);
    q_cells[q] += n;
    p_cells[q/qpp] += n;
    g_cells += n;
  endfunction

  function void discharge(int unsigned q, int unsigned n);
    q_cells[q] -= n;
    p_cells[q/qpp] -= n;
    g_cells -= n;
  endfunction

  function void clear();
    foreach (q_cells[q]) q_cells[q] = 0;
    foreach (p_cells[p]) p_cells[p] = 0;
    g_cells = 0;
    foreach (q_descs[q]) q_descs[q] = 0;
    foreach (p_descs[p]) p_descs[p] = 0;
    g_descs = 0;
  endfunction
endclass
