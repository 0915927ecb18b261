// ita_edit_model_tb: the reference model's packet editor (ita_edit_model) against the scapy corpus
// dv/tests/cases/edit_corpus.hex. For every case the model's parser must find the case's header
// summary (VLAN tags, MPLS labels, L3 kind) in the input frame, and the model's editor, given the
// case's edit index, next-hop entry, router MAC, egress-port settings, DSCP rewrite, VLAN-table
// tagging and MPLS TTL model, must produce the expected frame byte for byte (scapy computes the
// IPv4 checksum over the whole header; the model updates it incrementally). A corpus that cannot
// be read, a record that does not parse, or a count that differs from the file's end line fails
// the test.
`timescale 1ps / 1ps
module ita_edit_model_tb;
  import ita_env_pkg::*;

  string       path;
  string       test_name;
  int unsigned n_cases;
  int unsigned n_bad;
  int unsigned n_hdr_bad;
  int unsigned n_top;

  // One case: the header summary and the edited frame against the corpus.
  function automatic void check_case(ita_edit_case c);
    byte unsigned               got [$];
    ita_pkg::ita_parse_result_t pr;
    int unsigned                pv;
    int unsigned                pm;
    int unsigned                pl3;
    n_cases++;
    if (c.top) n_top++;
    // The header summary as the parser and the queue manager derive it.
    pr = ita_parse_model::parse(c.in, 0, '0);
    ita_edit_model::hdr_of(pr, pv, pm, pl3);
    if (pv != c.v || pm != c.m || pl3 != c.l3 || (pr.malformed && c.l3 != ita_pkg::L3_NONE)) begin
      n_hdr_bad++;
      $display("ERROR case %0d %s: summary %0d %0d %0d (malformed %0d), corpus %0d %0d %0d",
               c.index, c.name, pv, pm, pl3, pr.malformed, c.v, c.m, c.l3);
    end
    if (c.vlan_table)
      ita_edit_model::vlan_table_edit(c.in, c.v, c.m, c.l3, c.vlan_vid, c.vlan_untagged, got,
                                      c.dscp);
    else
      ita_edit_model::edit(c.in, c.edit_idx, c.nh, c.rmac, c.untag, c.default_vid, c.v, c.m, c.l3,
                           got, c.dscp, c.uniform);
    if (!ita_edit_case::same(got, c.out)) begin
      n_bad++;
      if (n_bad <= 10) begin
        $display("ERROR case %0d %s: model %0d bytes, scapy %0d", c.index, c.name, got.size(),
                 c.out.size());
        $display("  model %s", ita_edit_case::hex(got));
        $display("  scapy %s", ita_edit_case::hex(c.out));
      end
    end
  endfunction

  initial begin
    ita_edit_case cases [$];
    string        msg;
    int           count;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "ita_edit_model_tb";
    if (!$value$plusargs("corpus=%s", path)) path = "dv/tests/cases/edit_corpus.hex";
    n_cases   = 0;
    n_bad     = 0;
    n_hdr_bad = 0;
    n_top     = 0;
    count     = -1;
    count     = ita_edit_case::load(path, cases, msg);
    if (count < 0) begin
      $display("FAIL %s: %s", test_name, msg);
      ita_tb_exit(1);
    end
    foreach (cases[i]) check_case(cases[i]);
    $display("%0d cases (%0d for the top level), %0d frames differ, %0d summaries differ", n_cases,
             n_top, n_bad, n_hdr_bad);
    if (count < 1 || count != int'(n_cases)) begin
      $display("FAIL %s: %0d cases read, the corpus ends with %0d", test_name, n_cases, count);
      ita_tb_exit(1);
    end
    if (n_bad != 0 || n_hdr_bad != 0) begin
      $display("FAIL %s: %0d edited frames and %0d header summaries differ from the corpus",
               test_name, n_bad, n_hdr_bad);
      ita_tb_exit(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end
endmodule
