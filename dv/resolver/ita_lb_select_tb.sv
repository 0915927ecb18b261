// ita_lb_select_tb: unit testbench of a load-balancing group set (ita_lb_select), written from
// the load-balancing chapter ("ECMP": tables, member choice, failover). The testbench keeps
// its own copy of the bucket and member tables, updated when a table write is answered, and
// expects every forwarding read to return the chapter's choice (ita_hash_model::choose) under
// the member-disable bits of its output cycle (they do not change while a read is in flight);
// reads go to groups without an open table access, at a random rate and back to back, while
// table reads and writes of other groups run in the cycles the reads leave. Checks: the choice
// and payload of every read, in read order (the latency is not checked); every table read against
// the copy; range and operation errors; the request's tag in every response; reads during the clear
// sweep see no enabled member. Failover: for full groups, every bucket is read, one member is
// disabled (register bit, then enable bit of its entry), every bucket is read again: only the
// buckets that chose the disabled member change.
// Parameters: GROUPS, MEMBERS, BUCKETS (Edge-switch ECMP by default). Plusargs: +test_name.
module ita_lb_select_tb #(
    parameter int unsigned GROUPS  = 512,
    parameter int unsigned MEMBERS = 16,
    parameter int unsigned BUCKETS = 64
);
  import ita_pkg::*;

  import "DPI-C" function void ita_tb_exit(int code);

  `include "ita_hash_model.sv"

  localparam int unsigned PAYLOAD_W = 16;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(MEMBERS);
  localparam int unsigned BUCKET_W = $clog2(BUCKETS);
  localparam int unsigned RSP_MAX = 40;  // cycles from a request to its response, at most

  string                                     test_name = "ita_lb_select_tb";
  logic                                      clk;
  logic                                      rst_n;
  logic                                      rd_valid;
  logic         [  GROUP_W-1:0]              rd_group;
  logic         [ BUCKET_W-1:0]              rd_bucket;
  logic         [   GROUPS-1:0][MEMBERS-1:0] disable_r;
  logic                                      out_valid;
  logic                                      out_empty;
  logic         [ MEMBER_W-1:0]              out_member;
  logic         [PAYLOAD_W-1:0]              out_payload;
  ita_tbl_req_t                              tbl_req;
  ita_tbl_rsp_t                              tbl_rsp;
  logic                                      ready;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_lb_select #(
      .TABLE_GROUP (TBL_ECMP_GROUP),
      .TABLE_BUCKET(TBL_ECMP_BUCKET),
      .GROUPS      (GROUPS),
      .MEMBERS     (MEMBERS),
      .BUCKETS     (BUCKETS),
      .PAYLOAD_W   (PAYLOAD_W)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rd_valid      (rd_valid),
      .i_rd_group      (rd_group),
      .i_rd_bucket     (rd_bucket),
      .i_member_disable(disable_r),
      .o_valid         (out_valid),
      .o_empty         (out_empty),
      .o_member        (out_member),
      .o_payload       (out_payload),
      .i_tbl_req       (tbl_req),
      .o_tbl_rsp       (tbl_rsp),
      .o_ready         (ready)
  );

  // The testbench's copy of the tables.
  int unsigned        bucket_m    [GROUPS][BUCKETS];
  logic        [16:0] member_e    [GROUPS][MEMBERS];  // {enable, payload}
  bit                 bucket_known[GROUPS][BUCKETS];

  int                 errors = 0;
  int unsigned        tbl_checked;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %s", msg);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Forwarding reads and their check three cycles later
  // ------------------------------------------------------------------------------------------

  typedef struct {
    int unsigned g;
    int unsigned b;
    bit          swept;         // issued before the sweep ended: no member enabled
    int unsigned bm;            // the bucket's member at the issue
    logic [16:0] row[MEMBERS];
  } rd_t;

  rd_t rd_q[$];
  int open_group = -1;  // the group of the open table access
  int unsigned last_member[BUCKETS];  // choices of the failover reads

  task automatic read(int unsigned g, int unsigned b);
    rd_t r;
    r.g     = g;
    r.b     = b;
    r.swept = !ready;
    r.bm    = bucket_m[g][b];
    foreach (r.row[m]) r.row[m] = member_e[g][m];
    rd_q.push_back(r);
    rd_valid  <= 1'b1;
    rd_group  <= GROUP_W'(g);
    rd_bucket <= BUCKET_W'(b);
    @(posedge clk);
  endtask

  task automatic rd_idle(int unsigned cycles);
    rd_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  int unsigned out_count;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (rd_q.size() == 0) begin
        fail("choice without a read");
      end else begin
        rd_t         r;
        logic [15:0] en;
        int          want;
        r  = rd_q.pop_front();
        en = '0;
        for (int unsigned m = 0; m < MEMBERS; m++) begin
          en[m] = !r.swept && r.row[m][16] && !disable_r[r.g][m];
        end
        want = ita_hash_model::choose(r.bm, en, MEMBERS);
        if (want < 0) begin
          if (!out_empty) fail($sformatf("group %0d bucket %0d: empty group not seen", r.g, r.b));
        end else if (out_empty) begin
          fail($sformatf("group %0d bucket %0d: empty, expected member %0d", r.g, r.b, want));
        end else if (int'(out_member) != want || out_payload !== r.row[want][15:0]) begin
          fail($sformatf(
               "group %0d bucket %0d: member %0d payload %04h, expected %0d %04h",
               r.g,
               r.b,
               out_member,
               out_payload,
               want,
               r.row[want][15:0]
               ));
        end
        if (want >= 0) last_member[r.b] <= int'(out_member);
        out_count <= out_count + 1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table access
  // ------------------------------------------------------------------------------------------

  logic [TBL_TAG_W-1:0] tag_r = '0;

  task automatic tbl(ita_table_e id, ita_tbl_op_e op, int unsigned index, logic [127:0] wdata,
                     ita_tbl_status_e want, output logic [127:0] rdata);
    int unsigned waited;
    tag_r = tag_r + 1'b1;
    tbl_req.valid    <= 1'b1;
    tbl_req.tag      <= tag_r;
    tbl_req.table_id <= id;
    tbl_req.op       <= op;
    tbl_req.index    <= TBL_INDEX_W'(index);
    tbl_req.wdata    <= wdata;
    @(posedge clk);
    tbl_req.valid <= 1'b0;
    waited = 0;
    while (!tbl_rsp.valid) begin
      @(posedge clk);
      waited++;
      if (waited > RSP_MAX + GROUPS) begin
        fail($sformatf("table %0d index %0d: no response", id, index));
        return;
      end
    end
    if (tbl_rsp.tag != tag_r) fail($sformatf("response tag %0d, request %0d", tbl_rsp.tag, tag_r));
    if (tbl_rsp.status != want) begin
      fail($sformatf(
           "table %0d op %0d index %0d: status %0d, expected %0d",
           id,
           op,
           index,
           tbl_rsp.status,
           want
           ));
    end
    rdata = tbl_rsp.rdata;
    tbl_checked++;
  endtask

  task automatic write_bucket(int unsigned g, int unsigned b, int unsigned m);
    logic [127:0] rd;
    open_group = int'(g);
    tbl(TBL_ECMP_BUCKET, TBL_OP_WRITE, g * BUCKETS + b, 128'(m), TBL_OK, rd);
    bucket_m[g][b]     = m;
    bucket_known[g][b] = 1'b1;
    open_group         = -1;
  endtask

  task automatic write_member(int unsigned g, int unsigned m, logic [16:0] e);
    logic [127:0] rd;
    open_group = int'(g);
    tbl(TBL_ECMP_GROUP, TBL_OP_WRITE, g * MEMBERS + m, 128'(e), TBL_OK, rd);
    member_e[g][m] = e;
    open_group     = -1;
  endtask

  task automatic check_tables(int unsigned g);
    logic [127:0] rd;
    for (int unsigned m = 0; m < MEMBERS; m++) begin
      tbl(TBL_ECMP_GROUP, TBL_OP_READ, g * MEMBERS + m, '0, TBL_OK, rd);
      if (rd !== 128'(member_e[g][m])) begin
        fail($sformatf("member %0d.%0d reads %0h, expected %0h", g, m, rd, member_e[g][m]));
      end
    end
    for (int unsigned b = 0; b < BUCKETS; b++) begin
      if (!bucket_known[g][b]) continue;
      tbl(TBL_ECMP_BUCKET, TBL_OP_READ, g * BUCKETS + b, '0, TBL_OK, rd);
      if (rd !== 128'(bucket_m[g][b])) begin
        fail($sformatf("bucket %0d.%0d reads %0h, expected %0d", g, b, rd, bucket_m[g][b]));
      end
    end
  endtask

  // Reads of random groups other than the one being written, until told to stop.
  bit reads_on = 1'b0;

  task automatic reader();
    forever begin
      if (reads_on && $urandom_range(0, 2) != 0) begin
        int unsigned g;
        g = $urandom_range(0, GROUPS - 1);
        if (int'(g) != open_group) begin
          read(g, $urandom_range(0, BUCKETS - 1));
          continue;
        end
      end
      rd_idle(1);
    end
  endtask

  // Groups touched by the random phase (their copy is complete: every bucket written).
  task automatic fill_group(int unsigned g, int unsigned n_enabled);
    for (int unsigned b = 0; b < BUCKETS; b++) write_bucket(g, b, $urandom_range(0, MEMBERS - 1));
    for (int unsigned m = 0; m < MEMBERS; m++) begin
      logic [16:0] e;
      e[15:0] = 16'($urandom());
      e[16]   = (m < n_enabled) ? 1'b1 : ($urandom_range(0, 1) == 1);
      write_member(g, m, e);
    end
  endtask

  task automatic failover(int unsigned g);
    int unsigned prev   [BUCKETS];
    int unsigned victim;
    victim = $urandom_range(0, MEMBERS - 1);
    // Every member enabled, buckets spread evenly.
    for (int unsigned b = 0; b < BUCKETS; b++) write_bucket(g, b, b % MEMBERS);
    for (int unsigned m = 0; m < MEMBERS; m++) write_member(g, m, {1'b1, 16'(m * 257)});
    for (int unsigned step = 0; step < 2; step++) begin
      for (int unsigned b = 0; b < BUCKETS; b++) read(g, b);
      rd_idle(6);
      foreach (prev[b]) prev[b] = last_member[b];
      if (step == 0) begin
        disable_r[g][victim] <= 1'b1;
      end else begin
        disable_r[g][victim] <= 1'b0;
        write_member(g, victim, {1'b0, 16'(victim * 257)});
      end
      @(posedge clk);
      for (int unsigned b = 0; b < BUCKETS; b++) read(g, b);
      rd_idle(6);
      for (int unsigned b = 0; b < BUCKETS; b++) begin
        if (prev[b] != victim && last_member[b] != prev[b]) begin
          fail($sformatf(
               "group %0d bucket %0d moved from member %0d to %0d (member %0d out)",
               g,
               b,
               prev[b],
               last_member[b],
               victim
               ));
        end
        if (last_member[b] == victim) fail($sformatf("bucket %0d still on member %0d", b, victim));
      end
      write_member(g, victim, {1'b1, 16'(victim * 257)});
    end
  endtask

  initial begin
    logic [127:0] rd;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "ita_lb_select_tb";
    tbl_checked = 0;
    out_count   = 0;
    foreach (bucket_m[g, b]) bucket_m[g][b] = 0;
    foreach (bucket_known[g, b]) bucket_known[g][b] = 1'b0;
    foreach (member_e[g, m]) member_e[g][m] = '0;
    rst_n     = 1'b0;
    rd_valid  = 1'b0;
    rd_group  = '0;
    rd_bucket = '0;
    disable_r = '0;
    tbl_req   = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    // Reads during the sweep see no member; a table access waits for its end.
    for (int unsigned n = 0; n < 8; n++) read($urandom_range(0, GROUPS - 1), 0);
    rd_idle(1);
    tbl(TBL_ECMP_GROUP, TBL_OP_READ, 0, '0, TBL_OK, rd);
    if (!ready) fail("table access answered during the sweep");
    if (rd !== '0) fail("member entry not cleared by the sweep");
    // Malformed accesses.
    tbl(TBL_ECMP_GROUP, TBL_OP_READ, GROUPS * MEMBERS, '0, TBL_ERR_RANGE, rd);
    tbl(TBL_ECMP_BUCKET, TBL_OP_WRITE, GROUPS * BUCKETS, '0, TBL_ERR_RANGE, rd);
    tbl(TBL_ECMP_BUCKET, TBL_OP_INSERT, 0, '0, TBL_ERR_OP, rd);
    // Random groups under reads of other groups.
    fork
      reader();
    join_none
    reads_on = 1'b1;
    for (int unsigned n = 0; n < 12; n++) begin
      int unsigned g;
      g = (n < 2) ? n * (GROUPS - 1) : $urandom_range(0, GROUPS - 1);
      fill_group(g, $urandom_range(0, MEMBERS));
      check_tables(g);
      // Member disables change under the reads (quasi-static: the choice uses the current bit).
      disable_r[$urandom_range(0, GROUPS-1)][$urandom_range(0, MEMBERS-1)] <= 1'($urandom());
    end
    reads_on = 1'b0;
    repeat (8) @(posedge clk);
    disable_r <= '0;
    @(posedge clk);
    for (int unsigned n = 0; n < 3; n++) failover($urandom_range(0, GROUPS - 1));
    repeat (8) @(posedge clk);
    if (rd_q.size() != 0) fail($sformatf("%0d reads without a choice", rd_q.size()));
    if (out_count < 1000) fail($sformatf("only %0d reads checked", out_count));
    if (errors == 0) begin
      $display("%0d reads and %0d table accesses checked", out_count, tbl_checked);
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      ita_tb_exit(1);
    end
    $finish;
  end
endmodule
