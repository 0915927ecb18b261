// ita_parser_tb: unit testbench of the header parser (ita_parser), written from the header
// parser chapter and the interfaces chapter ("Core packet bus", "Parse results").
// Drives the scapy corpus (dv/tests/cases/parser_corpus.hex: frames and their expected parse
// results) onto the core bus by the packet-convey rules: a packet starts on any 8-byte lane,
// the next packet shares the word of the previous one's tail at its first free lane, random
// idle cycles between packets, random garbage in lanes outside packets. Checks every parse
// result (src_port, frame_len, inject, tag and rx_error from the bus; every other field from
// scapy), the pass-through (every word unchanged and in order), one word (one packet at 60
// bytes in Edge-switch) accepted per cycle on every stream, shared words included (the
// chapter's "Shared words: one extractor per packet": no word is held; the testbench counts the
// words that carry the same header type for two packets, where the requirements' rule would
// allow a hold), the same streams under pass-through and result back-pressure, reset under
// traffic, and the latency on an idle parser: from the input handshake of each packet's last
// parse word to o_result_valid (must equal ita_parse_latency) and, for the full stacks, from
// the sop word (printed; with +latency_limit=<n> a check, the requirement for Edge-switch
// being 10). With +perf: a backlog of the corpus frames of 60 to 128 bytes, shared words at
// every lane, printing the FIGURE lines parser_holds_without_same_type_collision and
// parser_accept_per_cycle_shared_words for make perf.
// Configuration: parameter CONFIG_SEL (0 Edge-switch, 1 Lab-min), set with -G at build time;
// REG_MASK_SEL, when given, builds the parser with that stage-register mask instead of the
// configuration's (the checker's constant-latency assertion follows it).
// Plusargs: +SEED=<n> (else +verilator+seed+<n>), +CORPUS=<file>, +test_name=<name> (the
// verdict line, last: PASS <name> / FAIL <name>: <reason>).
module ita_parser_tb #(
    parameter int unsigned CONFIG_SEL   = 0,
    parameter int unsigned REG_MASK_SEL = 32'hFFFF_FFFF  // all ones: the configuration's mask
);
  import ita_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned CW = ita_core_bits(CFG);
  localparam int unsigned CB = CFG.core_bytes;
  localparam int unsigned NL = ita_num_lanes(CFG);
  localparam int unsigned REG_MASK = (REG_MASK_SEL == 32'hFFFF_FFFF) ? CFG.parser_reg_mask
                                                                     : REG_MASK_SEL;
  localparam int unsigned LATENCY_REQUIREMENT = 10;  // full-stack latency, Edge-switch

  import ita_ub_pkg::*;  // ita_tb_exit, ita_ub (errors, seed, verdict, time limit)

  // Name of the verdict line: +test_name=<name> from the test list, else the module name.
  string                      test_name = "ita_parser_tb";

  // ------------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // ------------------------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;
  logic                       bus_in_valid;
  logic                       bus_in_ready;
  logic              [CW-1:0] bus_in_data;
  ita_bus_side_t              bus_in_side;
  logic                       bus_out_valid;
  logic                       bus_out_ready;
  logic              [CW-1:0] bus_out_data;
  ita_bus_side_t              bus_out_side;
  logic                       result_valid;
  logic                       result_ready;
  ita_parse_result_t          result;

  ita_ub_clock #(.HALF_PS(5)) u_clk (.o_clk(clk));

  ita_parser #(
      .CFG     (CFG),
      .REG_MASK(REG_MASK)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_bus_valid   (bus_in_valid),
      .o_bus_ready   (bus_in_ready),
      .i_bus_data    (bus_in_data),
      .i_bus_side    (bus_in_side),
      .o_bus_valid   (bus_out_valid),
      .i_bus_ready   (bus_out_ready),
      .o_bus_data    (bus_out_data),
      .o_bus_side    (bus_out_side),
      .o_result_valid(result_valid),
      .i_result_ready(result_ready),
      .o_result      (result)
  );

  // ------------------------------------------------------------------------------------------
  // Corpus
  // ------------------------------------------------------------------------------------------

  class corpus_pkt;
    string             name;
    byte unsigned      data                                                            [];
    ita_parse_result_t exp;  // src_port, frame_len and inject are set per transmission
  endclass

  corpus_pkt   corpus                                             [$];
  int unsigned n_checked = 0;  // results compared with the corpus

  function automatic void fail(string msg);
    ita_ub::fail(msg);
  endfunction

  task automatic load_corpus(string path);
    int                fd;
    string             tok;
    int                idx;
    int                len;
    int                code;
    int                count;
    logic      [127:0] v     [70];
    corpus_pkt         p;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open corpus %s", test_name, path);
      ita_tb_exit(1);
    end
    count = -1;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", tok);
      if (code != 1) break;
      if (tok == "#") begin
        code = $fgets(tok, fd);
      end else if (tok == "pkt") begin
        p    = new();
        code = $fscanf(fd, "%d %s %d", idx, p.name, len);
        if (code != 3 || len < FRAME_MIN_BYTES || len > FRAME_MAX_BYTES) break;
        p.data = new[len];
        for (int i = 0; i < len; i++) begin
          code      = $fscanf(fd, "%h", v[0]);
          p.data[i] = v[0][7:0];
        end
        code = $fscanf(fd, "%s", tok);
        if (tok != "exp") break;
        // presence, 11 offsets, payload, dmac, smac, ethertype, 2x4 vlan, 2x4 mpls, 2 ips,
        // proto, ttl, tos, checksum, length, sport, dport, flags, malformed, cause, frag
        for (int i = 0; i < 43; i++) begin
          code = $fscanf(fd, "%h", v[i]);
          if (code != 1) begin
            $display("FAIL %s: corpus record %0d unreadable", test_name, idx);
            ita_tb_exit(1);
          end
        end
        p.exp          = '0;
        p.exp.presence = v[0][PRES_W-1:0];
        for (int i = 0; i < PRES_W; i++) p.exp.hdr_offset[i] = v[1+i][7:0];
        p.exp.payload_offset = v[12][7:0];
        p.exp.dmac           = v[13][47:0];
        p.exp.smac           = v[14][47:0];
        p.exp.ethertype      = v[15][15:0];
        for (int t = 0; t < 2; t++) begin
          p.exp.vlan[t].pcp   = v[16+4*t][2:0];
          p.exp.vlan[t].dei   = v[17+4*t][0];
          p.exp.vlan[t].vid   = v[18+4*t][11:0];
          p.exp.vlan[t].qinq  = v[19+4*t][0];
          p.exp.mpls[t].label = v[24+4*t][19:0];
          p.exp.mpls[t].tc    = v[25+4*t][2:0];
          p.exp.mpls[t].bos   = v[26+4*t][0];
          p.exp.mpls[t].ttl   = v[27+4*t][7:0];
        end
        p.exp.src_ip          = v[32];
        p.exp.dst_ip          = v[33];
        p.exp.ip_proto        = v[34][7:0];
        p.exp.ip_ttl          = v[35][7:0];
        p.exp.ip_tos          = v[36][7:0];
        p.exp.ipv4_checksum   = v[37][15:0];
        p.exp.ip_length       = v[38][15:0];
        p.exp.l4_src_port     = v[39][15:0];
        p.exp.l4_dst_port     = v[40][15:0];
        p.exp.tcp_flags       = v[41][7:0];
        p.exp.malformed       = v[42][0];
        code                  = $fscanf(fd, "%h %h %h %h", v[43], v[44], v[45], v[46]);
        p.exp.malformed_cause = ita_malformed_e'(v[43][3:0]);
        p.exp.fragmented      = v[44][0];
        p.exp.depth_exceeded  = v[45][0];
        p.exp.ipv4_cksum_bad  = v[46][0];
        if (code != 4) begin
          $display("FAIL %s: corpus record %0d has no parse-depth or checksum flag", test_name,
                   idx);
          ita_tb_exit(1);
        end
        corpus.push_back(p);
      end else if (tok == "end") begin
        code = $fscanf(fd, "%d", count);
        break;
      end else begin
        break;
      end
    end
    $fclose(fd);
    if (count < 1 || count != corpus.size()) begin
      $display("FAIL %s: corpus %s: read %0d packets, trailer says %0d", test_name, path,
               corpus.size(), count);
      ita_tb_exit(1);
    end
    $display("corpus: %0d packets from %s", corpus.size(), path);
  endtask

  // ------------------------------------------------------------------------------------------
  // Word packing (packet-convey rules) and the collision model
  // ------------------------------------------------------------------------------------------

  typedef struct {
    logic [CW-1:0] data;
    ita_bus_side_t side;
    int unsigned   gap;      // idle cycles before the word
    int            last_of;  // transmission whose last parse word this is, else -1
  } bus_word_t;

  bus_word_t words[$];
  bus_word_t cur;
  bit cur_open = 1'b0;
  int unsigned cur_pos;  // next free byte of the open word
  int unsigned pend_gap;
  int unsigned n_same_type;  // shared words that carry the same header type for two packets
  int unsigned n_shared;
  int unsigned shared_lanes[NL];  // shared words by the second packet's start lane
  // Open packet of the current word (for the same-type count).
  int unsigned open_lane;
  int unsigned open_len;
  int open_txn;

  // Fixed part of each header (chapter "Terms") by ita_pres_e index: ETH, VLAN0, VLAN1,
  // MPLS0, MPLS1, IPV4, IPV6, EXT0, EXT1, TCP, UDP; and its header type (one per stage kind).
  localparam int unsigned FIXED_BYTES[PRES_W] = '{14, 4, 4, 4, 4, 20, 40, 8, 8, 20, 8};
  localparam int unsigned HDR_KIND[PRES_W] = '{0, 1, 1, 2, 2, 3, 4, 5, 5, 6, 7};

  function automatic logic [CW-1:0] random_word();
    logic [CW-1:0] w;
    for (int i = 0; i < CW / 32; i++) w[32*i+:32] = $urandom;
    return w;
  endfunction

  // Header kinds of a packet with bytes of their fixed part in packet offsets [lo, hi).
  function automatic logic [7:0] kinds_in(ita_parse_result_t e, int unsigned lo, int unsigned hi);
    logic        [7:0] kinds;
    int unsigned       off;
    kinds = '0;
    for (int h = 0; h < PRES_W; h++) begin
      if (!e.presence[h]) continue;
      off = e.hdr_offset[h];
      if (off < hi && off + FIXED_BYTES[h] > lo) kinds[HDR_KIND[h]] = 1'b1;
    end
    return kinds;
  endfunction

  // One word carries the same header type for the open packet's tail and the new packet's
  // head (the requirements' hold condition), from the expected results of both.
  function automatic bit same_type(int unsigned lane_b, ita_parse_result_t e_b);
    int unsigned word_a;
    int unsigned t0;
    word_a = (8 * open_lane + open_len - 1) / CB;
    t0     = word_a * CB - 8 * open_lane;
    return (kinds_in(txns[open_txn].exp, t0, open_len) & kinds_in(e_b, 0, CB - 8 * lane_b)) != 0;
  endfunction

  bit cur_last_of_set = 1'b0;
  int cur_last_of;

  function automatic void emit_word();
    cur.gap  = pend_gap;
    pend_gap = 0;
    if (cur_last_of_set) cur.last_of = cur_last_of;
    else cur.last_of = -1;
    cur_last_of_set = 1'b0;
    words.push_back(cur);
    cur_open = 1'b0;
  endfunction

  function automatic void open_word();
    cur.data = random_word();
    cur.side = '0;
    cur_open = 1'b1;
    cur_pos  = 0;
  endfunction

  // Transmission record: expected result, sop-handshake cycle and the result's cycle.
  typedef struct {
    ita_parse_result_t exp;
    string             name;
    longint            sop_cycle;
    longint            last_cycle;  // input handshake of the last parse word
    longint            res_cycle;
  } txn_t;
  txn_t        txns                                                        [$];
  int unsigned txn_next;  // next transmission whose sop word is handshaken
  int unsigned res_next;  // next transmission whose result is expected

  // Appends one packet. share: start in the open word at its first free lane when there is
  // one; otherwise the open word is sent and the packet starts at lane (after gap idle cycles).
  function automatic void pack(corpus_pkt p, bit share, int unsigned lane, int unsigned gap);
    int unsigned len;
    int unsigned b;
    int unsigned last_byte;
    txn_t        t;
    len       = p.data.size();
    last_byte = ((len < PARSE_DEPTH_BYTES) ? len : PARSE_DEPTH_BYTES) - 1;
    if (share && cur_open && ((cur_pos + 7) / 8) < NL) begin
      lane = (cur_pos + 7) / 8;
      n_shared++;
      shared_lanes[lane]++;
      if (same_type(lane, p.exp)) n_same_type++;
    end else begin
      if (cur_open) emit_word();
      pend_gap += gap;
      open_word();
    end
    t.exp           = p.exp;
    t.exp.src_port  = ita_port_t'($urandom_range(CFG.num_ports));
    t.exp.frame_len = ita_len_t'(len);
    t.exp.inject    = '0;
    if (t.exp.src_port == ita_port_t'(CFG.num_ports)) begin
      t.exp.inject.injected = 1'b1;
      t.exp.inject.bypass   = 1'($urandom);
      t.exp.inject.trace    = 1'($urandom);
      t.exp.inject.dst_port = ita_port_t'($urandom_range(CFG.num_ports - 1));
      t.exp.inject.queue_id = ita_queue_t'($urandom_range(CFG.queues_per_port - 1));
    end
    // Tags count up per packet from a random start; one packet in eight has a tuser error,
    // known at its start (sop_err) and at its end (eop_err).
    t.exp.tag      = next_tag;
    next_tag       = next_tag + 1'b1;
    t.exp.rx_error = 1'($urandom_range(7) == 0);
    t.name         = p.name;
    t.sop_cycle    = -1;
    t.last_cycle   = -1;
    t.res_cycle    = -1;
    txns.push_back(t);
    open_txn            = txns.size() - 1;
    b                   = 8 * lane;
    cur.side.sop        = 1'b1;
    cur.side.sop_lane   = LANE_W'(lane);
    cur.side.sop_port   = t.exp.src_port;
    cur.side.sop_len    = ita_len_t'(len);
    cur.side.sop_inject = t.exp.inject;
    cur.side.sop_tag    = t.exp.tag;
    cur.side.sop_err    = t.exp.rx_error;
    open_lane           = lane;
    open_len            = len;
    for (int unsigned i = 0; i < len; i++) begin
      cur.data[8*b+:8] = p.data[i];
      b++;
      if (i == last_byte) begin
        cur_last_of_set = 1'b1;
        cur_last_of     = txns.size() - 1;
      end
      if (i == len - 1) begin
        cur.side.eop      = 1'b1;
        cur.side.eop_byte = BYTE_IDX_W'(b - 1);
        cur.side.eop_err  = t.exp.rx_error;
      end
      if (b == CB) begin
        emit_word();
        if (i != len - 1) open_word();
        b = 0;
      end
    end
    cur_pos = b;
  endfunction

  function automatic void flush_words();
    if (cur_open) emit_word();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Driver, back-pressure, monitors
  // ------------------------------------------------------------------------------------------

  longint cycle = 0;
  ita_pkt_tag_t next_tag;
  int lastw_q[$];  // per word sent: the transmission it ends the parse of, or -1
  longint n_offer_cycles;  // cycles with a word offered to the parser
  int unsigned bp_bus_pct = 0;  // percentage of cycles with i_bus_ready low
  int unsigned bp_res_pct = 0;  // percentage of cycles with i_result_ready low
  longint first_accept;
  longint last_accept;
  int unsigned n_accept;
  bit in_reset_flush = 1'b0;

  // Expected pass-through words.
  typedef struct {
    logic [CW-1:0] data;
    ita_bus_side_t side;
  } pt_word_t;
  pt_word_t pt_exp[$];

  always @(posedge clk) cycle <= cycle + 1;

  // Back-pressure, changed at the falling edge.
  always @(negedge clk) begin
    bus_out_ready <= ($urandom_range(99) >= bp_bus_pct);
    result_ready  <= ($urandom_range(99) >= bp_res_pct);
  end

  task automatic drive_words();
    bus_word_t   w;
    int unsigned watchdog;
    while (words.size() > 0) begin
      w = words.pop_front();
      repeat (w.gap) begin
        @(negedge clk);
        bus_in_valid <= 1'b0;
        bus_in_data  <= random_word();
        bus_in_side  <= ita_bus_side_t'(random_word());
      end
      @(negedge clk);
      bus_in_valid <= 1'b1;
      bus_in_data  <= w.data;
      bus_in_side  <= w.side;
      lastw_q.push_back(w.last_of);
      watchdog = 0;
      do begin
        @(posedge clk);
        watchdog++;
        if (watchdog > 10000) begin
          $display("FAIL %s: input word not taken for 10000 cycles", test_name);
          ita_tb_exit(1);
        end
      end while (!bus_in_ready);
    end
    @(negedge clk);
    bus_in_valid <= 1'b0;
  endtask

  // Input handshakes: expected pass-through words, sop cycles.
  always @(posedge clk) begin
    if (rst_n && bus_in_valid) n_offer_cycles++;
    if (rst_n && bus_in_valid && bus_in_ready) begin
      pt_exp.push_back('{bus_in_data, bus_in_side});
      if (lastw_q.size() != 0) begin
        int k;
        k = lastw_q.pop_front();
        if (k >= 0 && k < txns.size()) txns[k].last_cycle = cycle;
      end
      if (n_accept == 0) first_accept = cycle;
      last_accept = cycle;
      n_accept++;
      if (bus_in_side.sop) begin
        if (txn_next >= txns.size()) fail("sop handshake without a transmission");
        else begin
          txns[txn_next].sop_cycle = cycle;
          txn_next++;
        end
      end
    end
  end

  // Pass-through: every word unchanged and in order.
  always @(posedge clk) begin
    if (rst_n && bus_out_valid && bus_out_ready) begin
      if (pt_exp.size() == 0) fail("pass-through word without an input word");
      else begin
        pt_word_t e;
        e = pt_exp.pop_front();
        if (e.data !== bus_out_data || e.side !== bus_out_side)
          fail($sformatf("pass-through word differs: side %h, expected %h", bus_out_side, e.side));
      end
    end
  end

  // Results: first valid cycle (latency) and the checked handshake.
  bit result_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) result_seen <= 1'b0;
    else if (result_valid) begin
      if (!result_seen && res_next < txns.size()) txns[res_next].res_cycle = cycle;
      result_seen <= !result_ready;
      if (result_ready) begin
        if (res_next >= txn_next) fail("result without a packet taken");
        else begin
          check_result(res_next, result);
          res_next++;
        end
      end
    end
  end

  function automatic void check_result(int unsigned k, ita_parse_result_t got);
    ita_parse_result_t e;
    string             d;
    e = txns[k].exp;
    n_checked++;
    if (got === e) return;
    d = "";
    if (got.src_port !== e.src_port)
      d = {d, $sformatf(" src_port %h/%h", got.src_port, e.src_port)};
    if (got.frame_len !== e.frame_len)
      d = {d, $sformatf(" frame_len %0d/%0d", got.frame_len, e.frame_len)};
    if (got.inject !== e.inject) d = {d, $sformatf(" inject %h/%h", got.inject, e.inject)};
    if (got.tag !== e.tag || got.rx_error !== e.rx_error)
      d = {d, $sformatf(" tag %h/%h rx_error %0d/%0d", got.tag, e.tag, got.rx_error, e.rx_error)};
    if (got.presence !== e.presence)
      d = {d, $sformatf(" presence %h/%h", got.presence, e.presence)};
    for (int i = 0; i < PRES_W; i++)
    if (got.hdr_offset[i] !== e.hdr_offset[i])
      d = {d, $sformatf(" hdr_offset[%0d] %0d/%0d", i, got.hdr_offset[i], e.hdr_offset[i])};
    if (got.payload_offset !== e.payload_offset)
      d = {d, $sformatf(" payload_offset %0d/%0d", got.payload_offset, e.payload_offset)};
    if (got.dmac !== e.dmac || got.smac !== e.smac) d = {d, " mac"};
    if (got.ethertype !== e.ethertype)
      d = {d, $sformatf(" ethertype %h/%h", got.ethertype, e.ethertype)};
    if (got.vlan !== e.vlan) d = {d, $sformatf(" vlan %h/%h", got.vlan, e.vlan)};
    if (got.mpls !== e.mpls) d = {d, $sformatf(" mpls %h/%h", got.mpls, e.mpls)};
    if (got.src_ip !== e.src_ip || got.dst_ip !== e.dst_ip) d = {d, " ip addresses"};
    if (got.ip_proto !== e.ip_proto)
      d = {d, $sformatf(" ip_proto %h/%h", got.ip_proto, e.ip_proto)};
    if (got.ip_ttl !== e.ip_ttl || got.ip_tos !== e.ip_tos) d = {d, " ttl/tos"};
    if (got.ipv4_checksum !== e.ipv4_checksum) d = {d, " ipv4_checksum"};
    if (got.ip_length !== e.ip_length)
      d = {d, $sformatf(" ip_length %h/%h", got.ip_length, e.ip_length)};
    if (got.l4_src_port !== e.l4_src_port || got.l4_dst_port !== e.l4_dst_port)
      d = {d, " l4 ports"};
    if (got.tcp_flags !== e.tcp_flags) d = {d, " tcp_flags"};
    if (got.malformed !== e.malformed || got.malformed_cause !== e.malformed_cause)
      d = {
        d,
        $sformatf(
            " malformed %0d cause %0d / %0d cause %0d",
            got.malformed,
            got.malformed_cause,
            e.malformed,
            e.malformed_cause
        )
      };
    if (got.fragmented !== e.fragmented)
      d = {d, $sformatf(" fragmented %0d/%0d", got.fragmented, e.fragmented)};
    if (got.depth_exceeded !== e.depth_exceeded)
      d = {d, $sformatf(" depth_exceeded %0d/%0d", got.depth_exceeded, e.depth_exceeded)};
    if (got.ipv4_cksum_bad !== e.ipv4_cksum_bad)
      d = {d, $sformatf(" ipv4_cksum_bad %0d/%0d", got.ipv4_cksum_bad, e.ipv4_cksum_bad)};
    fail($sformatf("result %0d (%s) differs (got/expected):%s", k, txns[k].name, d));
  endfunction

  // Waits until every taken packet has its result and the pass-through is drained.
  task automatic wait_drained(int unsigned limit);
    int unsigned n;
    n = 0;
    while ((res_next < txns.size() || pt_exp.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit)
      fail($sformatf(
           "not drained after %0d cycles: %0d of %0d results, %0d words pending",
           limit,
           res_next,
           txns.size(),
           pt_exp.size()
           ));
    repeat (4) @(posedge clk);
  endtask

  task automatic do_reset(int unsigned cycles);
    @(negedge clk);
    rst_n        <= 1'b0;
    bus_in_valid <= 1'b0;
    repeat (cycles) @(negedge clk);
    txns.delete();
    pt_exp.delete();
    words.delete();
    lastw_q.delete();
    cur_open        = 1'b0;
    cur_last_of_set = 1'b0;
    txn_next        = 0;
    res_next        = 0;
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);
  endtask

  function automatic void start_phase();
    txns.delete();
    txn_next       = 0;
    res_next       = 0;
    n_accept       = 0;
    n_same_type    = 0;
    n_shared       = 0;
    n_offer_cycles = 0;
    pend_gap       = 0;
    foreach (shared_lanes[l]) shared_lanes[l] = 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------

  // Every corpus packet alone on an idle parser, at a random lane: result and latency. The
  // latency from the last parse word is the chapter's ita_parse_latency for every packet; the
  // one from the sop word is reported for the full stacks (the requirement's figure).
  task automatic phase_isolated(output int unsigned lat_last, output int unsigned lat_full);
    int unsigned lat;
    int unsigned expect_last;
    expect_last = ita_parse_pkg::ita_parse_latency(REG_MASK);
    start_phase();
    bp_bus_pct = 0;
    bp_res_pct = 0;
    lat_last   = 0;
    lat_full   = 0;
    foreach (corpus[i]) begin
      pack(corpus[i], 1'b0, $urandom_range(NL - 1), 40);
      flush_words();
      drive_words();
    end
    wait_drained(2000);
    foreach (txns[k]) begin
      if (txns[k].res_cycle < 0 || txns[k].sop_cycle < 0 || txns[k].last_cycle < 0) begin
        fail($sformatf("packet %0d (%s): no latency measured", k, txns[k].name));
        continue;
      end
      lat = int'(txns[k].res_cycle - txns[k].last_cycle);
      if (lat != expect_last)
        fail($sformatf(
             "packet %0d (%s): latency %0d from its last parse word, expected %0d",
             k,
             txns[k].name,
             lat,
             expect_last
             ));
      lat_last = lat;
      lat      = int'(txns[k].res_cycle - txns[k].sop_cycle);
      if (txns[k].name.substr(0, 4) == "full_" && lat > lat_full) lat_full = lat;
    end
  endtask

  // Back-to-back 60-byte frames at lane 0 (no shared word, no collision), no back-pressure:
  // a word in every cycle, so one packet per cycle in Edge-switch.
  task automatic phase_line_rate();
    int unsigned n_pkts;
    int unsigned n_words;
    longint      res_first;
    longint      res_last;
    start_phase();
    bp_bus_pct = 0;
    bp_res_pct = 0;
    n_pkts     = 0;
    foreach (corpus[i]) begin
      if (corpus[i].data.size() != FRAME_MIN_BYTES) continue;
      pack(corpus[i], 1'b0, 0, 0);
      n_pkts++;
    end
    flush_words();
    n_words = words.size();
    drive_words();
    wait_drained(2000);
    if (n_accept != n_words || last_accept - first_accept + 1 != n_words)
      fail($sformatf(
           "line rate: %0d words taken in %0d cycles, expected one per cycle",
           n_accept,
           last_accept - first_accept + 1
           ));
    res_first = txns[0].res_cycle;
    res_last  = txns[txns.size()-1].res_cycle;
    if (res_last - res_first + 1 != longint'(n_words - n_words / n_pkts + 1))
      fail($sformatf(
           "line rate: %0d results over %0d cycles, expected one per %0d cycles",
           n_pkts,
           res_last - res_first + 1,
           n_words / n_pkts
           ));
    $display("line rate: %0d packets of 60 bytes in %0d words, taken in %0d cycles", n_pkts,
             n_words, last_accept - first_accept + 1);
  endtask

  // Packed stream (shared words), optional back-pressure: every result and word checked; with
  // no back-pressure and no gaps the words must be taken one per cycle (no word is held).
  task automatic phase_stream(string label, int unsigned reps, bit min_frames,
                              int unsigned share_pct, int unsigned gap_pct, int unsigned bus_pct,
                              int unsigned res_pct);
    int unsigned n_words;
    longint      span;
    corpus_pkt   sel     [$];
    start_phase();
    bp_bus_pct = bus_pct;
    bp_res_pct = res_pct;
    foreach (corpus[i])
      if (!min_frames || corpus[i].data.size() == FRAME_MIN_BYTES) sel.push_back(corpus[i]);
    for (int r = 0; r < reps; r++) begin
      sel.shuffle();
      foreach (sel[i]) begin
        bit          share;
        int unsigned gap;
        share = ($urandom_range(99) < share_pct);
        gap   = ($urandom_range(99) < gap_pct) ? $urandom_range(1, 4) : 0;
        pack(sel[i], share, (min_frames && i == 0) ? 1 : $urandom_range(NL - 1), gap);
      end
    end
    flush_words();
    n_words = words.size();
    drive_words();
    wait_drained(20000);
    span = last_accept - first_accept + 1;
    $display("%s: %0d packets, %0d words, %0d shared, %0d same-type, taken in %0d cycles", label,
             txns.size(), n_words, n_shared, n_same_type, span);
    if (bus_pct == 0 && res_pct == 0 && gap_pct == 0 && span != longint'(n_words))
      fail($sformatf(
           "%s: %0d words taken in %0d cycles, expected one per cycle", label, n_words, span));
  endtask

  // Directed: the requirements' corner case of a same-type header collision in one word while
  // egress applies back-pressure. 60-byte frames starting in the last lane: each ends at byte
  // 51 of its second word, so the next starts in the same word in the last lane, and that word
  // carries Ethernet bytes of both packets (the first one's bytes 8..13, the second one's 0..7).
  // Every shared word is a same-type word; the pass-through and the results are back-pressured.
  task automatic phase_same_type_backpressure();
    corpus_pkt sel[$];
    start_phase();
    bp_bus_pct = 50;
    bp_res_pct = 30;
    foreach (corpus[i]) if (corpus[i].data.size() == FRAME_MIN_BYTES) sel.push_back(corpus[i]);
    sel.shuffle();
    foreach (sel[i]) pack(sel[i], i != 0, NL - 1, 0);
    flush_words();
    drive_words();
    wait_drained(20000);
    $display("same-type collisions under back-pressure: %0d packets, %0d shared, %0d same-type",
             txns.size(), n_shared, n_same_type);
    if (CB == 64 && (n_shared != sel.size() - 1 || n_same_type != n_shared))
      fail("same-type phase: not every word carried the same header type for two packets");
    if (res_next != txns.size()) fail("same-type phase: results missing");
  endtask

  // make perf: a backlog of the corpus frames of 60 to 128 bytes (every header stack of the
  // corpus in that range), every packet sharing the previous one's last word where it has free
  // lanes, so shared words occur at every lane; no back-pressure, no gaps. The hold cycles
  // that the requirements' rule cannot explain are the cycles beyond one per word less the
  // words that carry the same header type for two packets.
  task automatic phase_perf(int unsigned reps);
    int unsigned n_words;
    longint      span;
    longint      holds;
    longint      bad_holds;
    real         accept;
    corpus_pkt   sel       [$];
    string       lanes;
    bit          all_lanes;
    start_phase();
    bp_bus_pct = 0;
    bp_res_pct = 0;
    foreach (corpus[i]) if (corpus[i].data.size() <= 128) sel.push_back(corpus[i]);
    for (int r = 0; r < reps; r++) begin
      sel.shuffle();
      foreach (sel[i]) pack(sel[i], 1'b1, 0, 0);
    end
    flush_words();
    n_words = words.size();
    drive_words();
    wait_drained(20000);
    span      = last_accept - first_accept + 1;
    holds     = span - longint'(n_words);
    bad_holds = (holds > longint'(n_same_type)) ? holds - longint'(n_same_type) : 0;
    accept    = real'(n_accept) / real'(n_offer_cycles);
    lanes     = "";
    all_lanes = 1'b1;
    for (int l = 1; l < NL; l++) begin
      lanes = {lanes, $sformatf(" %0d", shared_lanes[l])};
      if (shared_lanes[l] == 0) all_lanes = 1'b0;
    end
    $display("perf backlog: %0d packets of 60..128 bytes from %0d corpus frames, %0d words, %0d",
             txns.size(), sel.size(), n_words, n_shared);
    $display("perf backlog: shared (by lane 1..%0d:%s), %0d same-type, %0d hold cycles", NL - 1,
             lanes, n_same_type, holds);
    if (!all_lanes) fail("perf backlog: a lane without a shared word");
    $display("FIGURE parser_holds_without_same_type_collision %0d cycles target 0 %s", bad_holds,
             (bad_holds == 0) ? "PASS" : "FAIL");
    $display("FIGURE parser_accept_per_cycle_shared_words %0.3f words/cycle target >=0.99 %s",
             accept, (accept >= 0.99) ? "PASS" : "FAIL");
  endtask

  // Reset in the middle of a packed stream under back-pressure, then a checked stream.
  task automatic phase_reset_under_traffic();
    start_phase();
    bp_bus_pct = 20;
    bp_res_pct = 20;
    foreach (corpus[i]) pack(corpus[i], 1'b1, $urandom_range(NL - 1), 0);
    flush_words();
    fork
      drive_words();
      begin
        repeat (150) @(posedge clk);
      end
    join_any
    disable fork;
    do_reset(5);
    start_phase();
    phase_stream("after reset", 1, 1'b0, 70, 10, 10, 10);
  endtask

  initial begin
    int          seed;
    string       path;
    int unsigned lat_last;
    int unsigned lat_full;
    int unsigned latency_limit;
    // +test_name=<name> and the seed (+verilator+seed+<n> from the test list, +SEED=<n>).
    seed              = int'(ita_ub::start(test_name));
    test_name         = ita_ub::test_name;
    ita_ub::max_print = 20;
    if (!$value$plusargs("CORPUS=%s", path)) path = "dv/tests/cases/parser_corpus.hex";
    // +latency_limit=<cycles> turns the printed full-stack latency into a check.
    if (!$value$plusargs("latency_limit=%d", latency_limit)) latency_limit = 0;
    $display("%s: seed %0d, core %0d bytes", test_name, seed, CB);
    rst_n         = 1'b0;
    bus_in_valid  = 1'b0;
    bus_in_data   = '0;
    bus_in_side   = '0;
    bus_out_ready = 1'b1;
    result_ready  = 1'b1;
    load_corpus(path);
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    next_tag = ita_pkt_tag_t'($urandom);
    if ($test$plusargs("perf")) begin
      phase_perf(4);
    end else begin
      phase_isolated(lat_last, lat_full);
      $display("latency: %0d core cycles from the last parse word to o_result_valid (every packet)",
               lat_last);
      $display("latency: full stack at most %0d core cycles from the sop word; requirement",
               lat_full);
      $display("latency: (Edge-switch) <= %0d", LATENCY_REQUIREMENT);
      phase_line_rate();
      phase_stream("shared 60-byte stream", 3, 1'b1, 100, 0, 0, 0);
      phase_stream("shared 60-byte stream, back-pressure", 3, 1'b1, 100, 0, 40, 40);
      phase_same_type_backpressure();
      phase_stream("packed stream", 2, 1'b0, 70, 0, 0, 0);
      phase_stream("random stream, back-pressure", 3, 1'b0, 60, 20, 30, 30);
      phase_stream("random stream, heavy result back-pressure", 1, 1'b0, 80, 5, 5, 90);
      phase_reset_under_traffic();
    end

    if (latency_limit != 0 && lat_full > latency_limit)
      fail($sformatf(
           "full-stack latency %0d core cycles exceeds the limit of %0d", lat_full, latency_limit));
    $display("results checked against the corpus: %0d", n_checked);
    if (!$test$plusargs("perf") && n_checked < corpus.size())
      fail("fewer results checked than corpus packets");
    ita_ub::verdict();
  end

  initial ita_ub::time_limit(50ms);

endmodule
