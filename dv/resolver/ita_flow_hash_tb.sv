// ita_flow_hash_tb: unit testbench of the flow hash (ita_flow_hash), written from the
// load-balancing chapter ("Flow hash"). Expected values: ita_hash_model (the key field by
// field and a bytewise CRC-32), itself checked against values of Python's zlib.crc32 typed in
// below (the CRC-32 check value of "123456789" and five keys built by hand from the chapter's
// key table: IPv4 TCP with two seeds, both directions of a flow under the symmetric option,
// a frame that is not IP, IPv6 UDP under a field select); the same five frames through the
// design. Then random frames (IPv4, IPv6 and other frames, TCP, UDP, fragments) with random
// hash registers sampled with each frame, at a random rate and back to back: every hash must
// arrive LATENCY cycles after its frame and equal the model's.
// Parameters: LATENCY. Plusargs: +test_name=<name>, +frames=<n> (default 20000).
module ita_flow_hash_tb #(
    parameter int unsigned LATENCY = 5
);
  import ita_pkg::*;
  import ita_lb_pkg::*;

  import "DPI-C" function void ita_tb_exit(int code);

  `include "ita_hash_model.sv"

  string             test_name = "ita_flow_hash_tb";
  logic              clk;
  logic              rst_n;
  logic              in_valid;
  ita_parse_result_t in_parse;
  ita_vid_t          in_vid;
  ita_hash_cfg_t     in_cfg;
  logic              out_valid;
  ita_hash_t         out_hash;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_flow_hash #(
      .LATENCY(LATENCY)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_parse(in_parse),
      .i_vid  (in_vid),
      .i_cfg  (in_cfg),
      .o_valid(out_valid),
      .o_hash (out_hash)
  );

  int                 errors = 0;
  int unsigned        checked;
  logic        [31:0] expect_q   [$];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %s", msg);
  endfunction

  // Every output against the oldest expected hash; an output with none expected is an error.
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expect_q.size() == 0) begin
        fail("hash without a frame");
      end else begin
        logic [31:0] e;
        e = expect_q.pop_front();
        if (out_hash !== e) fail($sformatf("hash %08h, expected %08h", out_hash, e));
        checked <= checked + 1;
      end
    end
  end

  function automatic ita_parse_result_t ip_frame(bit v6, logic [127:0] src, logic [127:0] dst,
                                                 logic [7:0] proto, logic [15:0] sp,
                                                 logic [15:0] dp, int unsigned port);
    ita_parse_result_t pr;
    pr                     = '0;
    pr.presence[PRES_ETH]  = 1'b1;
    pr.presence[PRES_IPV4] = !v6;
    pr.presence[PRES_IPV6] = v6;
    pr.presence[PRES_TCP]  = (proto == 8'd6);
    pr.presence[PRES_UDP]  = (proto == 8'd17);
    pr.src_ip              = src;
    pr.dst_ip              = dst;
    pr.ip_proto            = proto;
    pr.l4_src_port         = sp;
    pr.l4_dst_port         = dp;
    pr.src_port            = ita_port_t'(port);
    pr.ethertype           = v6 ? ETYPE_IPV6 : ETYPE_IPV4;
    pr.smac                = 48'h0200_0000_0001;
    pr.dmac                = 48'h0200_0000_0002;
    return pr;
  endfunction

  function automatic ita_hash_cfg_t hcfg(logic [31:0] seed, logic [7:0] fields, bit sym);
    ita_hash_cfg_t c;
    c.seed      = seed;
    c.fields    = fields;
    c.symmetric = sym;
    return c;
  endfunction

  task automatic send(ita_parse_result_t pr, ita_vid_t vid, ita_hash_cfg_t cfg);
    in_valid <= 1'b1;
    in_parse <= pr;
    in_vid   <= vid;
    in_cfg   <= cfg;
    expect_q.push_back(ita_hash_model::hash(pr, vid, cfg));
    @(posedge clk);
  endtask

  // Cycles without a frame; the parse result is undefined there.
  task automatic idle(int unsigned cycles);
    in_valid <= 1'b0;
    in_parse <= ita_parse_result_t'({$bits(ita_parse_result_t) {1'bx}});
    repeat (cycles) @(posedge clk);
  endtask

  // The model against Python's zlib.crc32 (figures computed outside and typed in).
  task automatic directed();
    byte unsigned             chk[];
    ita_parse_result_t        pr;
    ita_parse_result_t        rv;
    ita_hash_cfg_t            c;
    logic              [31:0] h;
    string                    s;
    s   = "123456789";
    chk = new[s.len()];
    foreach (chk[i]) chk[i] = s[i];
    h = ita_hash_model::crc32(chk, 32'h0);
    if (h !== 32'hCBF4_3926) fail($sformatf("model CRC-32 check value %08h", h));
    // IPv4 TCP 10.0.0.1:1234 -> 10.0.0.2:80 from port 3 in VLAN 100.
    pr = ip_frame(1'b0, 128'h0A00_0001, 128'h0A00_0002, 8'd6, 16'd1234, 16'd80, 3);
    c  = hcfg(32'h1234_5678, 8'hFF, 1'b0);
    if (ita_hash_model::hash(pr, 12'd100, c) !== 32'hD6E5_CDC0) fail("model: IPv4 TCP, seed");
    send(pr, 12'd100, c);
    c = hcfg(32'h0, 8'hFF, 1'b0);
    if (ita_hash_model::hash(pr, 12'd100, c) !== 32'h6820_FB80) fail("model: IPv4 TCP, seed 0");
    send(pr, 12'd100, c);
    // Both directions under the symmetric option.
    rv = ip_frame(1'b0, 128'h0A00_0002, 128'h0A00_0001, 8'd6, 16'd80, 16'd1234, 3);
    c  = hcfg(32'hDEAD_BEEF, 8'hFF, 1'b1);
    if (ita_hash_model::hash(pr, 12'd100, c) !== 32'h1D65_1906) fail("model: symmetric");
    if (ita_hash_model::hash(rv, 12'd100, c) !== 32'h1D65_1906) fail("model: symmetric back");
    send(pr, 12'd100, c);
    send(rv, 12'd100, c);
    // A frame that is not IP: MAC addresses, EtherType 0x88CC and VLAN 7 (its port unused).
    pr           = '0;
    pr.presence  = PRES_W'(1);
    pr.smac      = 48'h0011_2233_4455;
    pr.dmac      = 48'h6677_8899_AABB;
    pr.ethertype = 16'h88CC;
    pr.src_port  = ita_port_t'(2);
    c            = hcfg(32'h0, 8'hFF, 1'b0);
    if (ita_hash_model::hash(pr, 12'd7, c) !== 32'h7B49_3484) fail("model: L2 frame");
    send(pr, 12'd7, c);
    // IPv6 UDP 2001:db8::1:5000 -> 2001:db8::2:53 from port 1, fields 0x3B (no VID, no
    // protocol bit 2 clear: 0x3B = addresses, L4 ports, ingress port).
    pr = ip_frame(
        1'b1,
        128'h2001_0DB8_0000_0000_0000_0000_0000_0001,
        128'h2001_0DB8_0000_0000_0000_0000_0000_0002,
        8'd17,
        16'd5000,
        16'd53,
        1
    );
    c = hcfg(32'hA5A5_A5A5, 8'h3B, 1'b0);
    if (ita_hash_model::hash(pr, 12'd0, c) !== 32'hD338_6C61) fail("model: IPv6 UDP, fields");
    send(pr, 12'd0, c);
    idle(1);
  endtask

  function automatic ita_parse_result_t random_frame();
    ita_parse_result_t pr;
    int unsigned       kind;
    pr = '0;
    for (int unsigned w = 0; w < $bits(ita_parse_result_t); w += 32) begin
      pr[w+:32] = $urandom();
    end
    kind                  = $urandom_range(0, 5);
    pr.presence           = '0;
    pr.presence[PRES_ETH] = 1'b1;
    if (kind <= 2) pr.presence[PRES_IPV4] = 1'b1;
    if (kind == 3 || kind == 4) pr.presence[PRES_IPV6] = 1'b1;
    if (kind <= 4) begin
      case ($urandom_range(
          0, 2
      ))
        0:       pr.presence[PRES_TCP] = 1'b1;
        1:       pr.presence[PRES_UDP] = 1'b1;
        default: ;
      endcase
    end
    pr.fragmented = ($urandom_range(0, 7) == 0);
    if (pr.presence[PRES_IPV4]) pr.src_ip[127:32] = '0;
    if (pr.presence[PRES_IPV4]) pr.dst_ip[127:32] = '0;
    return pr;
  endfunction

  initial begin
    int unsigned frames;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "ita_flow_hash_tb";
    if (!$value$plusargs("frames=%d", frames)) frames = 20000;
    checked  = 0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_parse = '0;
    in_vid   = '0;
    in_cfg   = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    directed();
    for (int unsigned n = 0; n < frames; n++) begin
      ita_hash_cfg_t c;
      c.seed      = $urandom();
      c.fields    = ($urandom_range(0, 3) == 0) ? 8'($urandom()) : 8'hFF;
      c.symmetric = 1'($urandom_range(0, 1));
      send(random_frame(), ita_vid_t'($urandom()), c);
      // Back to back in long runs, with gaps of up to LATENCY cycles between them.
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, LATENCY));
    end
    idle(LATENCY + 2);
    if (expect_q.size() != 0) fail($sformatf("%0d frames without a hash", expect_q.size()));
    if (checked < frames) fail($sformatf("%0d hashes checked of %0d", checked, frames));
    if (errors == 0) begin
      $display("%0d hashes checked", checked);
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      ita_tb_exit(1);
    end
    $finish;
  end
endmodule
