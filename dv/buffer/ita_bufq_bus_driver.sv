// ita_bufq_bus_driver: plays the parser's pass-through into the buffer manager. Packets come
// from a mailbox in bus order; each is packed by the packet-convey rules of the interfaces
// chapter ("Core packet bus"): it starts on a random lane, or, with share_pct, at the first
// free lane after the previous packet's tail in the same word (a shared word); a packet that
// starts a word may be preceded by idle cycles (gap_pct). A packet, once started, is sent
// without idle words. Tags count up by one per packet. The model hears of each packet when it
// is packed (bus order). valid/ready: a word is held until taken.
class ita_bufq_bus_driver;
  virtual ita_bufq_if     vif;
  ita_pkg::ita_cfg_t      cfg;
  mailbox #(ita_bufq_pkt) in_mb;
  ita_bufq_model          model;
  int unsigned            share_pct = 60;
  int unsigned            gap_pct   = 20;
  int unsigned            gap_max   = 6;
  int unsigned            cb_bytes;
  int unsigned            nl;
  longint unsigned        n_words   = 0;
  longint unsigned        n_stall   = 0;  // cycles with a word offered and not taken

  typedef struct {
    logic [511:0]           data;
    ita_pkg::ita_bus_side_t side;
    int unsigned            gap;
    ita_bufq_pkt            sop_pkt;
  } word_t;

  word_t                 words   [$];
  word_t                 cur;
  bit                    cur_open     = 1'b0;
  int unsigned           cur_pos      = 0;
  ita_pkg::ita_pkt_tag_t next_tag     = '0;
  bit                    offered      = 1'b0;
  int unsigned           gap_left     = 0;

  function new(virtual ita_bufq_if vif, ita_pkg::ita_cfg_t cfg, mailbox#(ita_bufq_pkt) in_mb,
               ita_bufq_model model);
    this.vif   = vif;
    this.cfg   = cfg;
    this.in_mb = in_mb;
    this.model = model;
    cb_bytes   = cfg.core_bytes;
    nl         = ita_pkg::ita_num_lanes(cfg);
  endfunction

  function logic [511:0] random_word();
    logic [511:0] w;
    for (int i = 0; i < 16; i++) w[32*i+:32] = $urandom;
    return w;
  endfunction

  function void open_word();
    cur.data    = random_word();
    cur.side    = '0;
    cur.gap     = 0;
    cur.sop_pkt = null;
    cur_open    = 1'b1;
    cur_pos     = 0;
  endfunction

  function void emit_word();
    words.push_back(cur);
    cur_open = 1'b0;
  endfunction

  // Packs one packet behind the words already queued.
  function void pack(ita_bufq_pkt p);
    int unsigned lane;
    int unsigned b;
    bit          share;
    share = cur_open && ((cur_pos + 7) / 8) < nl && $urandom_range(99) < share_pct;
    if (share) begin
      lane = (cur_pos + 7) / 8;
    end else begin
      if (cur_open) emit_word();
      open_word();
      lane = $urandom_range(nl - 1);
      if ($urandom_range(99) < gap_pct) cur.gap = $urandom_range(gap_max, 1);
    end
    p.tag             = next_tag;
    p.dec.tag         = next_tag;
    next_tag          = next_tag + 1'b1;
    b                 = 8 * lane;
    cur.side.sop      = 1'b1;
    cur.side.sop_lane = ita_pkg::LANE_W'(lane);
    cur.side.sop_port = p.port;
    cur.side.sop_len  = ita_pkg::ita_len_t'(p.len());
    cur.side.sop_tag  = p.tag;
    cur.side.sop_err  = p.err;
    cur.sop_pkt       = p;
    for (int unsigned i = 0; i < p.len(); i++) begin
      cur.data[8*b+:8] = p.data[i];
      b++;
      if (i == p.len() - 1) begin
        cur.side.eop      = 1'b1;
        cur.side.eop_byte = ita_pkg::BYTE_IDX_W'(b - 1);
        cur.side.eop_err  = p.err;
      end
      if (b == cb_bytes) begin
        emit_word();
        if (i != p.len() - 1) open_word();
        b = 0;
      end
    end
    cur_pos = b;
    if (b == 0) cur_open = 1'b0;
    model.on_bus_packet(p);
  endfunction

  // Drops everything queued (a reset of the block).
  function void flush();
    ita_bufq_pkt p;
    words.delete();
    cur_open = 1'b0;
    offered  = 1'b0;
    gap_left = 0;
    while (in_mb.try_get(
        p
    )) begin
    end
  endfunction

  function bit idle();
    return words.size() == 0 && !cur_open && in_mb.num() == 0 && !offered;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if (vif.cb.rst_n !== 1'b1) begin
        vif.cb.bus_valid <= 1'b0;
        offered = 1'b0;
        continue;
      end
      if (offered) begin
        if (vif.cb.bus_ready === 1'b1) begin
          if (words[0].sop_pkt != null) words[0].sop_pkt.sop_sent = 1'b1;
          void'(words.pop_front());
          n_words++;
          offered = 1'b0;
        end else begin
          n_stall++;
        end
      end
      // Keep two words ahead, so that a following packet can share the open word.
      while (words.size() < 2) begin
        ita_bufq_pkt p;
        if (!in_mb.try_get(p)) break;
        pack(p);
      end
      if (words.size() == 0 && cur_open) emit_word();
      if (!offered && words.size() != 0) begin
        if (words[0].gap > 0) begin
          words[0].gap--;
        end else begin
          offered = 1'b1;
        end
      end
      vif.cb.bus_valid <= offered;
      if (offered) begin
        vif.cb.bus_data <= words[0].data;
        vif.cb.bus_side <= words[0].side;
      end else begin
        vif.cb.bus_data <= random_word();
      end
    end
  endtask
endclass
