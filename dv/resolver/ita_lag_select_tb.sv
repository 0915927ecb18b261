// ita_lag_select_tb: unit testbench of the link-aggregation groups (ita_lag_select), written
// from the load-balancing chapter ("Link aggregation"). The reference is the model's
// ita_lag_model, fed with every table write the block answers TBL_OK and every member-disable
// value. Rounds: with no frame in flight, random member entries (enable bits, MAC ports, the
// CPU port and ports past it, one port in two groups), random buckets, random disable bits and
// port enables are written; then frames of random hashes and ingress ports (MAC ports, the CPU
// port, a value past it) at a random rate and back to back. Checks, for every frame three
// cycles after it and every value of the port field: the resolved port (where its group has an
// enabled member), its egress enable, the empty flag, the ingress-group flag, the flood mask and
// every MAC port's trace-map entry (group named, group, chosen member's index) against the
// model; every table read against the model's entry; range and operation errors
// and the request's tag in every response, each two cycles after its request.
// Parameters: CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +test_name.
module ita_lag_select_tb #(
    parameter int unsigned CONFIG_SEL = 0
);
  import ita_pkg::*;
  import ita_lb_pkg::*;

  import "DPI-C" function void ita_tb_exit(int code);

  `include "ita_hash_model.sv"
  `include "ita_lag_model.sv"

  localparam ita_cfg_t CFG = (CONFIG_SEL == 0) ? ITA_CFG_EDGE_SWITCH : ITA_CFG_LAB_MIN;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned G = CFG.lag_groups;
  localparam int unsigned M = CFG.lag_members;
  localparam int unsigned B = lb_lag_buckets(CFG);
  localparam int unsigned ROUNDS = 300;

  string                                                          test_name = "ita_lag_select_tb";
  logic                                                           clk;
  logic                                                           rst_n;
  logic                                                           in_valid;
  ita_hash_t                                                      in_hash;
  ita_port_t                                                      in_src;
  logic                 [LAG_GROUPS_MAX-1:0][LAG_MEMBERS_MAX-1:0] dis;
  logic                 [   PORT_VALUES-1:0]                      egress_enable;
  logic                                                           out_valid;
  ita_hash_t                                                      out_hash;
  ita_lag_map_t                                                   out_map;
  ita_lag_trace_entry_t [ CFG.num_ports-1:0]                      out_tmap;
  ita_tbl_req_t                                                   tbl_req;
  ita_tbl_rsp_t                                                   tbl_rsp;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_lag_select #(
      .CFG(CFG)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (in_valid),
      .i_hash         (in_hash),
      .i_src_port     (in_src),
      .i_disable      (dis),
      .i_egress_enable(egress_enable),
      .o_valid        (out_valid),
      .o_hash         (out_hash),
      .o_map          (out_map),
      .o_trace_map    (out_tmap),
      .i_tbl_req      (tbl_req),
      .o_tbl_rsp      (tbl_rsp)
  );

  ita_lag_model lm;
  int           errors = 0;
  int unsigned  frames_checked = 0;
  int unsigned  resolved_checked = 0;  // member ports resolved to a chosen member
  int unsigned  empty_checked = 0;
  int unsigned  member_checked = 0;  // member ports whose chosen member's index was checked
  // Expected outputs of the frames in flight: hash and ingress port.
  ita_hash_t    exp_hash                                                                    [$];
  ita_port_t    exp_src                                                                     [$];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %s: %s", test_name, msg);
  endfunction

  // The map of one frame against the model.
  function automatic void check_map(ita_hash_t h, ita_port_t src, ita_lag_map_t map,
                                    ita_lag_trace_entry_t [CFG.num_ports-1:0] tmap);
    bit [15:0] mask;
    mask = lm.flood_mask(h, src);
    for (int unsigned v = 0; v < PORT_VALUES; v++) begin
      int q;
      int g;
      int m;
      bit empty;
      bit same;
      g     = lm.group_of(v);
      q     = lm.resolve(v, h, 1'b0);
      empty = (g >= 0) && (q < 0);
      same  = (g >= 0) ? lm.same_port(v, src) : (v == src);
      if (map.empty[v] !== empty)
        fail($sformatf("hash %h port %0d: empty %0b", h, v, map.empty[v]));
      if (map.same_src[v] !== same)
        fail($sformatf("hash %h src %0d port %0d: same %0b", h, src, v, map.same_src[v]));
      if (map.flood_ok[v] !== mask[v])
        fail($sformatf("hash %h src %0d port %0d: flood %0b", h, src, v, map.flood_ok[v]));
      // The trace map of a MAC port: the group it names and its chosen member's index.
      m = (g >= 0) ? lm.choose_member(g, h, 1'b0) : -1;
      if (v < CFG.num_ports) begin
        if (tmap[v].named !== (g >= 0) || tmap[v].group !== LAG_GROUP_W'((g >= 0) ? g : 0) ||
            tmap[v].member !== LAG_MEMBER_W'((m >= 0) ? m : 0))
          fail($sformatf(
               "hash %h port %0d: named %0b group %0d member %0d, model group %0d member %0d",
               h,
               v,
               tmap[v].named,
               tmap[v].group,
               tmap[v].member,
               g,
               m
               ));
        if (g >= 0 && m >= 0) member_checked++;
      end
      if (!empty) begin
        if (map.port[v] !== ita_port_t'(q))
          fail($sformatf("hash %h port %0d: resolved %0d, model %0d", h, v, map.port[v], q));
        if (map.enabled[v] !== egress_enable[q])
          fail($sformatf("hash %h port %0d: enable %0b", h, v, map.enabled[v]));
        if (g >= 0) resolved_checked++;
      end else begin
        empty_checked++;
      end
    end
    frames_checked++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (exp_hash.size() == 0) begin
        fail("output without a frame");
      end else begin
        ita_hash_t h;
        ita_port_t s;
        h = exp_hash.pop_front();
        s = exp_src.pop_front();
        if (out_hash !== h) fail($sformatf("hash %h out, %h in", out_hash, h));
        check_map(h, s, out_map, out_tmap);
      end
    end
  end

  // One table access; returns the response after checking its timing and tag.
  task automatic access (ita_table_e t, ita_tbl_op_e op, int unsigned index, logic [127:0] w,
                         output ita_tbl_rsp_t rsp);
    logic [TBL_TAG_W-1:0] tag;
    tag = TBL_TAG_W'($urandom());
    @(posedge clk);
    #1;
    tbl_req          = '0;
    tbl_req.valid    = 1'b1;
    tbl_req.tag      = tag;
    tbl_req.table_id = t;
    tbl_req.op       = op;
    tbl_req.index    = TBL_INDEX_W'(index);
    tbl_req.wdata    = w;
    @(posedge clk);
    #1;
    tbl_req.valid = 1'b0;
    @(posedge clk);
    #1;
    rsp = tbl_rsp;
    if (!rsp.valid) fail($sformatf("%s index %0d: no response two cycles after", t.name(), index));
    if (rsp.tag !== tag)
      fail($sformatf("%s index %0d: tag %0h, sent %0h", t.name(), index, rsp.tag, tag));
  endtask

  task automatic write_entry(ita_table_e t, int unsigned index, logic [127:0] w);
    ita_tbl_rsp_t         rsp;
    ita_tbl_rsp_t         rd;
    logic         [127:0] mask;
    mask = (t == TBL_LAG_BUCKET) ? 128'(M - 1) : 128'h1F;
    access (t, TBL_OP_WRITE, index, w, rsp);
    if (rsp.status != TBL_OK) begin
      fail($sformatf("%s index %0d write: %s", t.name(), index, rsp.status.name()));
      return;
    end
    if (t == TBL_LAG_BUCKET) lm.bucket[index] = int'(w & mask);
    else lm.member[index] = 5'(w);
    access (t, TBL_OP_READ, index, '0, rd);
    if (rd.status != TBL_OK || rd.rdata !== (w & mask))
      fail($sformatf(
           "%s index %0d reads %0h (%s), wrote %0h", t.name(), index, rd.rdata, rd.status.name(), w
           ));
  endtask

  task automatic errors_of_access();
    ita_tbl_rsp_t rsp;
    access (TBL_LAG_GROUP, TBL_OP_READ, G * M, '0, rsp);
    if (rsp.status != TBL_ERR_RANGE)
      fail($sformatf("member index past the table: %s", rsp.status.name()));
    access (TBL_LAG_BUCKET, TBL_OP_WRITE, G * B + $urandom_range(7), '1, rsp);
    if (rsp.status != TBL_ERR_RANGE)
      fail($sformatf("bucket index past the table: %s", rsp.status.name()));
    access (TBL_LAG_BUCKET, TBL_OP_INSERT, 0, '0, rsp);
    if (rsp.status != TBL_ERR_OP) fail($sformatf("insert: %s", rsp.status.name()));
  endtask

  // A random member entry: mostly MAC ports, sometimes the CPU port or a port past it.
  function automatic logic [127:0] random_member();
    int unsigned port;
    port = ($urandom_range(9) == 0) ? $urandom_range(15, NP) : $urandom_range(NP - 1);
    return 128'({1'($urandom_range(3) != 0), 4'(port)});
  endfunction

  task automatic configure();
    int unsigned n;
    n = $urandom_range(2 * M);
    for (int unsigned i = 0; i < n; i++) begin
      write_entry(TBL_LAG_GROUP, $urandom_range(G * M - 1), random_member());
    end
    n = $urandom_range(B);
    for (int unsigned i = 0; i < n; i++) begin
      write_entry(TBL_LAG_BUCKET, $urandom_range(G * B - 1), 128'($urandom_range(M - 1)));
    end
    for (int unsigned g = 0; g < LAG_GROUPS_MAX; g++) begin
      logic [7:0] bits;
      bits   = ($urandom_range(2) == 0) ? 8'($urandom()) : '0;
      dis[g] = bits;
      if (g < G) lm.disable_bits[g] = bits;
    end
    egress_enable = ($urandom_range(3) == 0) ? PORT_VALUES'($urandom()) : '1;
  endtask

  task automatic frames(int unsigned n, int unsigned pct);
    for (int unsigned i = 0; i < n; i++) begin
      @(posedge clk);
      #1;
      in_valid = ($urandom_range(99) < pct);
      in_hash = $urandom();
      in_src =
          ita_port_t'(($urandom_range(7) == 0) ? $urandom_range(NP + 1) : $urandom_range(NP - 1));
      if (in_valid) begin
        exp_hash.push_back(in_hash);
        exp_src.push_back(in_src);
      end
    end
    @(posedge clk);
    #1;
    in_valid = 1'b0;
    repeat (5) @(posedge clk);
    if (exp_hash.size() != 0) fail($sformatf("%0d frames without output", exp_hash.size()));
  endtask

  initial begin
    void'($value$plusargs("test_name=%s", test_name));
    lm            = new(CFG);
    rst_n         = 1'b0;
    in_valid      = 1'b0;
    in_hash       = '0;
    in_src        = '0;
    dis           = '0;
    egress_enable = '1;
    tbl_req       = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // Reset: no group has a member; every port stands for itself.
    frames(50, 100);
    errors_of_access();
    // A full group 0 of distinct ports, every bucket written.
    for (int unsigned m = 0; m < M; m++) write_entry(TBL_LAG_GROUP, m, 128'({1'b1, 4'(m % NP)}));
    for (int unsigned b = 0; b < B; b++) write_entry(TBL_LAG_BUCKET, b, 128'(b % M));
    frames(200, 100);
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      configure();
      frames($urandom_range(100, 20), (r % 3 == 0) ? 100 : $urandom_range(90, 10));
      if (r % 50 == 0) errors_of_access();
    end
    if (resolved_checked == 0 || empty_checked == 0 || member_checked == 0)
      fail($sformatf(
           "%0d member ports resolved, %0d empty, %0d member indices: a case not reached",
           resolved_checked,
           empty_checked,
           member_checked
           ));
    $display("%s: %0d frames, %0d member ports resolved, %0d empty, %0d member indices", test_name,
             frames_checked, resolved_checked, empty_checked, member_checked);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      ita_tb_exit(1);
    end
    $finish;
  end
endmodule
