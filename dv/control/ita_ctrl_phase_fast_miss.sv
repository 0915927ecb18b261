// ita_ctrl_phase_fast_miss: phase "fast reads ending MISS or FULL" of the control testbench.
// Register reference, "Table access, fast path": a read of FAST_RDATA0 answers bits 31:0 of the
// row's data, OKAY, when the row read ends TBL_ERR_MISS or TBL_ERR_FULL; FAST_RDATA1..3 answer
// zero after a read that did not end TBL_OK. The owners' stand-ins answer those codes with the
// request's data (miss_data). Two tables, each a MISS and a FULL row read; the response code,
// FAST_STATUS and the other words are checked as errors; the word-0 data of the four reads is
// counted and reported in one closing message, so that this line's verdict names it alone.
class ita_ctrl_phase_fast_miss extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "fast reads ending MISS or FULL";
  endfunction

  task automatic run();
    ita_ctrl_fast_model        f;
    logic               [ 4:0] t;
    logic               [31:0] d;
    logic               [ 1:0] r;
    logic               [31:0] ed;
    logic               [ 1:0] er;
    bit                        made_row;
    int unsigned               n_bad = 0;
    int unsigned               n = 0;
    f             = env.fast;
    rsp.silent_on = 1'b0;
    rsp.miss_data = 1'b1;
    for (int k = 0; k < 2; k++) begin
      t = (k == 0) ? 5'(TBL_VLAN) : 5'(TBL_MCAST);
      for (int c = 0; c < 2; c++) begin
        env.wr(A_FAST_CTRL, {6'd0, 2'd3, 8'd1, 11'd0, t}, 4'hF, f.write(
               A_FAST_CTRL, {6'd0, 2'd3, 8'd1, 11'd0, t}, 4'hF), "fast MISS/FULL");
        d = {8'd0, (c == 0) ? 4'hE : 4'hD, 20'($urandom)};
        env.wr(A_FAST_INDEX, d, 4'hF, f.write(A_FAST_INDEX, d, 4'hF), "fast MISS/FULL");
        env.rd(A_FAST_RDATA0, d, r);
        f.read(A_FAST_RDATA0, "fast MISS/FULL", ed, er, made_row);
        n++;
        if (!made_row || f.status != ((c == 0) ? 3'(TBL_ERR_MISS) : 3'(TBL_ERR_FULL)))
          ita_ub::fail("fast MISS/FULL: the stand-in did not answer MISS or FULL");
        if (r !== er) ita_ub::fail($sformatf("fast MISS/FULL: response %0d, expected %0d", r, er));
        if (d !== ed) begin
          n_bad++;
          $display("fast MISS/FULL: table %0d status %0d: word 0 = %08h, row data %08h", t,
                   f.status, d, ed);
        end
        for (int w = 1; w < 4; w++) begin
          env.rd(A_FAST_RDATA0 + 16'(4 * w), d, r);
          f.read(A_FAST_RDATA0 + 16'(4 * w), "fast MISS/FULL", ed, er, made_row);
          if (r !== er || d !== ed)
            ita_ub::fail(
                $sformatf(
                "fast MISS/FULL: word %0d = %08h response %0d, expected %08h %0d", w, d, r, ed, er
                ));
        end
        env.rd(A_FAST_STATUS, d, r);
        f.read(A_FAST_STATUS, "fast MISS/FULL", ed, er, made_row);
        if (r !== er || d !== ed)
          ita_ub::fail($sformatf("fast MISS/FULL: FAST_STATUS = %08h, expected %08h", d, ed));
      end
    end
    rsp.miss_data = 1'b0;
    f.check_all_matched("fast MISS/FULL");
    if (n_bad != 0)
      ita_ub::finish_fail(
          $sformatf(
          "FAST_RDATA0 word 0 not the row's bits 31:0 in %0d of %0d MISS/FULL row reads", n_bad, n
          ));
  endtask
endclass
