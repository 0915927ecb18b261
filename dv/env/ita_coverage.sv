// ita_coverage: functional coverage of the environment, read from the --coverage-user data.
// Header stacks (VLAN tags, MPLS labels, L3, extension headers, L4, malformed cause) by frame
// size and ingress port; drop reasons and trap reasons; back-pressure and pause while a frame
// was in flight; packet start lanes and shared words on the parser's input bus (from the
// bound probe). The header stacks are sampled from the model's verdicts; the fates from what
// the block did: the resolver's decision of every packet the parser took (its drop and trap
// reason) and, for the reasons decided after the resolver (ingress overflow, buffer full,
// admission, exhaustion, trap overflow, flush), the block's drop counters at every counter
// check; back-pressure and pause per egress frame from the sink's counts during that frame;
// a collision's back-pressure from the egress ports' state in its cycle. Every bin of every
// point is required (make coverage), or excluded with its reason (dv/cov/cover_exclusions.txt).
class ita_coverage;
  int unsigned np;

  covergroup cg_stack with function sample (
      int unsigned n_vlan,
      int unsigned n_mpls,
      int unsigned l3,
      int unsigned n_ext,
      int unsigned l4,
      int unsigned mal,
      int unsigned size,
      int unsigned port
  );
    cp_vlan: coverpoint n_vlan {bins v[] = {[0 : 2]};}
    cp_mpls: coverpoint n_mpls {bins m[] = {[0 : 2]};}
    cp_l3: coverpoint l3 {bins none = {0}; bins ipv4 = {1}; bins ipv6 = {2};}
    cp_ext: coverpoint n_ext {bins e[] = {[0 : 2]};}
    cp_l4: coverpoint l4 {bins none = {0}; bins tcp = {1}; bins udp = {2};}
    cp_mal: coverpoint mal {bins cause[] = {[0 : 7]};}
    cp_size: coverpoint size {
      bins min = {60};
      bins short_range = {[61 : 127]};
      bins mid_range = {[128 : 511]};
      bins long_range = {[512 : 1023]};
      bins max_range = {[1024 : 1521]};
      bins max = {1522};
    }
    cp_port: coverpoint port {bins p[] = {[0 : 8]};}
    x_l3_l4_size: cross cp_l3, cp_l4, cp_size;
    x_l2_l3: cross cp_vlan, cp_mpls, cp_l3;
    x_ext_l4: cross cp_ext, cp_l4;
    x_port_l3: cross cp_port, cp_l3;
  endgroup

  covergroup cg_fate with function sample (
      int unsigned drop_reason, int unsigned trap_reason, bit delivered
  );
    cp_drop: coverpoint drop_reason {bins r[] = {[0 : 25]};}
    cp_trap: coverpoint trap_reason {bins t[] = {[0 : 13]};}
    cp_delivered: coverpoint delivered;
  endgroup

  covergroup cg_egress with function sample (int unsigned port, bit backpressure, bit paused);
    cp_port: coverpoint port {bins p[] = {[0 : 8]};}
    cp_bp: coverpoint backpressure;
    cp_pause: coverpoint paused;
    x_port_bp: cross cp_port, cp_bp;
    x_port_pause: cross cp_port, cp_pause;
  endgroup

  covergroup cg_bus with function sample (int unsigned lane, bit shared, int unsigned port);
    cp_lane: coverpoint lane {bins l[] = {[0 : 7]};}
    cp_shared: coverpoint shared;
    cp_port: coverpoint port {bins p[] = {[0 : 8]};}
    x_lane_shared: cross cp_lane, cp_shared;
  endgroup

  // Same-stage header collisions in one bus word (parser stage 0-8), and whether an egress
  // port held a beat back (tready low) or was paused in the cycle of the collision.
  covergroup cg_collision with function sample (int unsigned stage, bit egress_bp);
    cp_stage: coverpoint stage {bins s[] = {[0 : 8]};}
    cp_bp: coverpoint egress_bp;
    x_stage_bp: cross cp_stage, cp_bp;
  endgroup

  function new(int unsigned np);
    this.np      = np;
    cg_stack     = new();
    cg_fate      = new();
    cg_egress    = new();
    cg_bus       = new();
    cg_collision = new();
  endfunction

  function void sample_expect(ita_expect e);
    ita_pkg::ita_parse_result_t pr;
    int unsigned                n_vlan;
    int unsigned                n_mpls;
    int unsigned                l3;
    int unsigned                n_ext;
    int unsigned                l4;
    pr = e.pr;
    if (e.parsed) begin
      n_vlan = pr.presence[ita_pkg::PRES_VLAN0] + pr.presence[ita_pkg::PRES_VLAN1];
      n_mpls = pr.presence[ita_pkg::PRES_MPLS0] + pr.presence[ita_pkg::PRES_MPLS1];
      l3     = pr.presence[ita_pkg::PRES_IPV4] ? 1 : (pr.presence[ita_pkg::PRES_IPV6] ? 2 : 0);
      n_ext  = pr.presence[ita_pkg::PRES_EXT0] + pr.presence[ita_pkg::PRES_EXT1];
      l4     = pr.presence[ita_pkg::PRES_TCP] ? 1 : (pr.presence[ita_pkg::PRES_UDP] ? 2 : 0);
      cg_stack.sample(n_vlan, n_mpls, l3, n_ext, l4, pr.malformed_cause, e.in.len(),
                      e.ingress_port);
    end
  endfunction

  // The block's decision on one packet (resolver output, bound probe).
  function void sample_decision(ita_pkg::ita_decision_t d);
    cg_fate.sample(d.drop_reason, d.trap_reason, d.action != ita_pkg::ACT_DROP);
  endfunction

  // A drop reason the block counted (drop counter read by the counter check).
  function void sample_counted_drop(int unsigned reason);
    cg_fate.sample(reason, 0, 1'b0);
  endfunction
endclass
