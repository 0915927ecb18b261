// ita_bufq_tb: unit testbench of the buffer manager (ita_buffer_manager), from the architecture
// chapter ("Buffer manager", "Throughput budget", "Memories") and the interfaces chapter ("Core
// packet bus", "Stored packets", "Reference counts", "Cell reads"). It plays the parser's
// pass-through (any start lane, shared words, random gaps), the queue manager (refsets of 0, 1
// or 2 copies in stored order, back-pressure) and the egress dispatcher (cell reads of every
// copy, packets interleaved so that a read can issue in every cycle, a done per copy).
// Checks: one stored record per bus packet in bus order (length, port, cells = ceil(length /
// 64), RX_ERROR for a tuser error on the last beat, BUFFER_FULL or ABORT_EXHAUSTED only while
// the buffer is held full), every byte read back as sent, no cell held by two live packets,
// o_rd_ready high and each read answered RD_LATENCY = 3 cycles later with its tag, the read
// bank's registered request reading the row in the request's cycle and not writing (the write
// goes to the other bank), and o_free_cells back to every cell after each phase.
// Free-list returns (buffer manager chapter, "Returning a cell to its free list"): leaked cells
// (a done one cell short) returned under traffic (TBL_OK) and again (TBL_ERR_FULL), free cells
// returned with the buffer quiet (TBL_ERR_FULL), a returned cell read back as its list's last
// entry; returns of the cell the allocator pops 0 to 3 cycles after the request (TBL_ERR_FULL).
// The free count is back to every cell only if every leaked cell was returned exactly once.
// The queue manager is not part of this bench (its decision join needs the resolver records).
// Configuration: parameter CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +SEED=<n> (else
// +verilator+seed+<n>), +test_name=<name> (the verdict line: PASS <name> / FAIL <name>: ...).
module ita_bufq_tb #(
    parameter int unsigned CONFIG_SEL = 0
);
  import ita_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned CW = ita_core_bits(CFG);
  localparam int unsigned CB = CFG.core_bytes;
  localparam int unsigned NL = ita_num_lanes(CFG);
  localparam int unsigned CELL_WORDS = CELL_BYTES / CB;
  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);
  localparam int unsigned RD_LATENCY = 3;
  localparam int unsigned READERS = 4;  // packets read in parallel

  import ita_ub_pkg::*;  // ita_tb_exit, ita_ub (errors, seed, verdict, time limit)

  // Name of the verdict line: +test_name=<name> from the test list, else the module name.
  string                           test_name = "ita_bufq_tb";

  logic                            clk;
  logic                            rst_n;
  logic                            bus_valid;
  logic                            bus_ready;
  logic             [      CW-1:0] bus_data;
  ita_bus_side_t                   bus_side;
  logic                            pkt_valid;
  logic                            pkt_ready;
  ita_pkt_stored_t                 pkt;
  logic                            refset_valid;
  logic                            refset_ready;
  ita_refset_t                     refset;
  logic                            done_valid;
  ita_tx_done_t                    done;
  logic                            rd_valid;
  logic                            rd_ready;
  ita_cell_rd_req_t                rd_req;
  logic                            rd_rsp_valid;
  logic             [      CW-1:0] rd_rsp_data;
  ita_cell_rd_rsp_t                rd_rsp;
  logic             [CELL_PTR_W:0] free_cells;
  ita_tbl_req_t                    tbl_req;
  ita_tbl_rsp_t                    tbl_rsp;

  // Status outputs of the unit; this bench does not check them.
  localparam int unsigned FREE_CNT_W = $clog2(NUM_CELLS / 2 + 1);
  logic [          31:0] wr_stalls;
  logic [FREE_CNT_W-1:0] bank_free [2];
  logic                  rel_ready;

  ita_ub_clock #(.HALF_PS(5)) u_clk (.o_clk(clk));

  ita_buffer_manager #(
      .CFG(CFG)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_bus_valid   (bus_valid),
      .o_bus_ready   (bus_ready),
      .i_bus_data    (bus_data),
      .i_bus_side    (bus_side),
      .o_pkt_valid   (pkt_valid),
      .i_pkt_ready   (pkt_ready),
      .o_pkt         (pkt),
      .i_refset_valid(refset_valid),
      .o_refset_ready(refset_ready),
      .i_refset      (refset),
      .i_done_valid  (done_valid),
      .i_done        (done),
      .i_rel_valid   (1'b0),
      .o_rel_ready   (rel_ready),
      .i_rel         ('0),
      .i_rd_valid    (rd_valid),
      .o_rd_ready    (rd_ready),
      .i_rd_req      (rd_req),
      .o_rd_rsp_valid(rd_rsp_valid),
      .o_rd_rsp_data (rd_rsp_data),
      .o_rd_rsp      (rd_rsp),
      .o_free_cells  (free_cells),
      .o_wr_stalls   (wr_stalls),
      .o_bank_free   (bank_free),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp)
  );

  function automatic void fail(string msg);
    ita_ub::fail(msg);
  endfunction

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ------------------------------------------------------------------------------------------
  // Packets and bus words
  // ------------------------------------------------------------------------------------------

  class frame_c;
    int unsigned id;
    byte unsigned data[];
    ita_port_t port;
    bit err;
    ita_pkt_stored_t rec;
    int unsigned copies;
    int unsigned copies_done;
    int first_slot = -1;  // the slot that reads the first copy learns the cell chain
    ita_cell_ptr_t cells[$];  // learned while the first copy is read
  endclass

  typedef struct {
    logic [CW-1:0] data;
    ita_bus_side_t side;
    int unsigned   gap;
  } bus_word_t;

  bus_word_t   words           [$];
  bus_word_t   cur;
  bit          cur_open = 1'b0;
  int unsigned cur_pos;
  int unsigned pend_gap = 0;
  frame_c      sent            [$];  // in bus order, waiting for their stored record
  int unsigned next_id = 0;

  function automatic logic [CW-1:0] random_word();
    logic [CW-1:0] w;
    for (int i = 0; i < CW / 32; i++) w[32*i+:32] = $urandom;
    return w;
  endfunction

  function automatic void emit_word();
    cur.gap  = pend_gap;
    pend_gap = 0;
    words.push_back(cur);
    cur_open = 1'b0;
  endfunction

  function automatic void open_word();
    cur.data = random_word();
    cur.side = '0;
    cur_open = 1'b1;
    cur_pos  = 0;
  endfunction

  function automatic void pack(frame_c f, bit share, int unsigned lane, int unsigned gap);
    int unsigned len;
    int unsigned b;
    len = f.data.size();
    if (share && cur_open && ((cur_pos + 7) / 8) < NL) begin
      lane = (cur_pos + 7) / 8;
    end else begin
      if (cur_open) emit_word();
      pend_gap += gap;
      open_word();
    end
    b                 = 8 * lane;
    cur.side.sop      = 1'b1;
    cur.side.sop_lane = LANE_W'(lane);
    cur.side.sop_port = f.port;
    cur.side.sop_len  = ita_len_t'(len);
    for (int unsigned i = 0; i < len; i++) begin
      cur.data[8*b+:8] = f.data[i];
      b++;
      if (i == len - 1) begin
        cur.side.eop      = 1'b1;
        cur.side.eop_byte = BYTE_IDX_W'(b - 1);
        cur.side.eop_err  = f.err;
      end
      if (b == CB) begin
        emit_word();
        if (i != len - 1) open_word();
        b = 0;
      end
    end
    cur_pos = b;
  endfunction

  function automatic frame_c new_frame(int unsigned len, int unsigned err_pct);
    frame_c f;
    f      = new();
    f.id   = next_id++;
    f.data = new[len];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    f.port = ita_port_t'($urandom_range(CFG.num_ports));
    f.err  = ($urandom_range(99) < err_pct);
    return f;
  endfunction

  int unsigned gap_pct = 20;
  int unsigned share_pct = 60;

  function automatic void add_frame(frame_c f);
    pack(f, $urandom_range(99) < share_pct, $urandom_range(NL - 1), ($urandom_range(99
         ) < gap_pct) ? $urandom_range(1, 6) : 0);
    sent.push_back(f);
  endfunction

  task automatic drive_words();
    bus_word_t   w;
    int unsigned watchdog;
    if (cur_open) emit_word();
    while (words.size() > 0) begin
      w = words.pop_front();
      repeat (w.gap) begin
        @(negedge clk);
        bus_valid <= 1'b0;
        bus_data  <= random_word();
      end
      @(negedge clk);
      bus_valid <= 1'b1;
      bus_data  <= w.data;
      bus_side  <= w.side;
      watchdog = 0;
      do begin
        @(posedge clk);
        if (++watchdog > 20000) begin
          $display("FAIL %s: bus word not taken for 20000 cycles", test_name);
          ita_tb_exit(1);
        end
      end while (!bus_ready);
    end
    @(negedge clk);
    bus_valid <= 1'b0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Stored records (queue-manager side)
  // ------------------------------------------------------------------------------------------

  int unsigned pkt_bp_pct = 10;
  bit          hold_refsets = 1'b0;  // exhaustion phase: keep every stored packet
  bit          exhaustion_ok = 1'b0;  // BUFFER_FULL / ABORT_EXHAUSTED are expected now
  frame_c      to_refset                                                               [$];
  frame_c      to_read                                                                 [$];
  int unsigned n_stored = 0;
  int unsigned n_err_abort = 0;
  int unsigned n_err_abort_cells = 0;
  int unsigned n_full_abort = 0;
  int unsigned n_exhaust_abort = 0;
  int unsigned live_cells = 0;  // cells of stored, not yet released packets

  always @(negedge clk) pkt_ready <= ($urandom_range(99) >= pkt_bp_pct);

  // An exhaustion abort is plausible when the cells the model counts as held (kept packets
  // not yet released), the packet's own cells and a margin for the packets being written
  // after it and for cells on their way back to the free lists exceed the buffer.
  localparam int unsigned EXHAUST_MARGIN = 3 * ((FRAME_MAX_BYTES + CELL_BYTES - 1) / CELL_BYTES);
  function automatic bit exhaustion_plausible(int unsigned need);
    return exhaustion_ok || (live_cells + need + EXHAUST_MARGIN >= NUM_CELLS);
  endfunction

  always @(posedge clk) begin
    if (rst_n && pkt_valid && pkt_ready) begin
      frame_c      f;
      int unsigned need;
      if (sent.size() == 0) fail("stored record without a bus packet");
      else begin
        f     = sent.pop_front();
        f.rec = pkt;
        need  = (f.data.size() + CELL_BYTES - 1) / CELL_BYTES;
        n_stored++;
        if (pkt.frame_len != ita_len_t'(f.data.size()) || pkt.src_port != f.port)
          fail($sformatf(
               "record %0d: length %0d port %0d, expected %0d %0d",
               f.id,
               pkt.frame_len,
               pkt.src_port,
               f.data.size(),
               f.port
               ));
        if (pkt.aborted) begin
          if (pkt.cell_count > need)
            fail($sformatf("aborted record %0d with %0d cells", f.id, pkt.cell_count));
          case (pkt.abort_reason)
            DROP_RX_ERROR: begin
              if (!f.err) fail($sformatf("record %0d aborted RX_ERROR without an error", f.id));
              n_err_abort++;
              if (pkt.cell_count != 0) n_err_abort_cells++;
            end
            DROP_BUFFER_FULL: begin
              if (!exhaustion_plausible(need))
                fail(
                    $sformatf(
                    "record %0d BUFFER_FULL with %0d of %0d cells held", f.id, live_cells, NUM_CELLS
                    ));
              if (pkt.cell_count != 0) fail("BUFFER_FULL record with cells");
              n_full_abort++;
            end
            DROP_ABORT_EXHAUSTED: begin
              if (!exhaustion_plausible(need))
                fail($sformatf(
                     "record %0d ABORT_EXHAUSTED with %0d of %0d cells held",
                     f.id,
                     live_cells,
                     NUM_CELLS
                     ));
              n_exhaust_abort++;
            end
            default: fail($sformatf("record %0d abort reason %s", f.id, pkt.abort_reason.name()));
          endcase
        end else begin
          if (f.err) fail($sformatf("record %0d with a tuser error not aborted", f.id));
          if (pkt.cell_count != CELL_CNT_W'(need))
            fail($sformatf("record %0d: %0d cells, expected %0d", f.id, pkt.cell_count, need));
          if (pkt.abort_reason != DROP_NONE) fail("kept record with an abort reason");
          live_cells += need;
          to_refset.push_back(f);
        end
      end
    end
  end

  // Refsets in stored order: 0 copies (dropped, freed at once), 1 or 2 copies (read).
  initial begin
    refset_valid = 1'b0;
    refset       = '0;
    forever begin
      @(negedge clk);
      if (!rst_n || hold_refsets || to_refset.size() == 0 || $urandom_range(99) < 10) begin
        refset_valid <= 1'b0;
        continue;
      end
      begin
        frame_c      f;
        int unsigned pick;
        f             = to_refset.pop_front();
        pick          = $urandom_range(99);
        f.copies      = (pick < 20) ? 0 : ((pick < 80) ? 1 : 2);
        f.copies_done = 0;
        refset_valid      <= 1'b1;
        refset.head_cell  <= f.rec.head_cell;
        refset.cell_count <= f.rec.cell_count;
        refset.copies     <= (PORT_W + 1)'(f.copies);
        do @(posedge clk); while (!refset_ready && rst_n);
        @(negedge clk);
        refset_valid <= 1'b0;
        if (!rst_n) begin
          // Reset while offered: the packet is gone with the reset.
        end else if (f.copies == 0) begin
          live_cells -= f.rec.cell_count;
        end else begin
          for (int c = 0; c < f.copies; c++) to_read.push_back(f);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Egress side: interleaved cell reads, dones
  // ------------------------------------------------------------------------------------------

  typedef struct {
    bit            busy;
    bit            wait_next;  // the next cell pointer is still in flight
    int unsigned   cell_idx;   // cell of the packet being read
    int unsigned   word;
    ita_cell_ptr_t ptr;
  } slot_t;
  slot_t       slots     [READERS];
  frame_c      slot_frame[READERS];
  int unsigned rr = 0;

  typedef struct {
    longint            cycle;
    int unsigned       slot;
    int unsigned       cell_idx;
    int unsigned       word;
    ita_cell_ptr_t     ptr;
    logic [PORT_W-1:0] tag;
  } rd_t;
  rd_t           rd_q                                                         [        $];
  ita_tx_done_t  done_q                                                       [        $];
  int unsigned   n_reads = 0;
  int unsigned   n_copies_read = 0;
  int unsigned   rd_idle_pct = 0;
  bit            cell_owner_valid                                             [NUM_CELLS];
  int unsigned   cell_owner                                                   [NUM_CELLS];
  bit            leak_on = 1'b0;  // leak the last cell of single-copy packets
  ita_cell_ptr_t leaked                                                       [        $];

  // Issue: one read per cycle from the next slot that can issue.
  always @(negedge clk) begin
    rd_valid <= 1'b0;
    rd_req   <= ita_cell_rd_req_t'($urandom);
    if (rst_n) begin
      for (int s = 0; s < READERS; s++) begin
        if (!slots[s].busy && to_read.size() != 0) begin
          slot_frame[s] = to_read.pop_front();
          if (slot_frame[s].first_slot < 0) slot_frame[s].first_slot = s;
          slots[s] = '{1'b1, 1'b0, 0, 0, slot_frame[s].rec.head_cell};
        end
      end
      if ($urandom_range(99) >= rd_idle_pct) begin
        for (int k = 0; k < READERS; k++) begin
          int unsigned s;
          s = (rr + k) % READERS;
          if (slots[s].busy && !slots[s].wait_next) begin
            rd_valid        <= 1'b1;
            rd_req.cell_ptr <= slots[s].ptr;
            rd_req.word     <= 2'(slots[s].word);
            rd_req.tag      <= PORT_W'(s);
            rd_q.push_back('{cycle, s, slots[s].cell_idx, slots[s].word, slots[s].ptr, PORT_W'(s)});
            if (slots[s].word == CELL_WORDS - 1) begin
              slots[s].wait_next = 1'b1;
              slots[s].word      = 0;
            end else begin
              slots[s].word++;
            end
            rr = s + 1;
            break;
          end
        end
      end
    end
    if (!rst_n) done_q.delete();
    if (done_q.size() != 0) begin
      done_valid <= 1'b1;
      done       <= done_q.pop_front();
    end else begin
      done_valid <= 1'b0;
      done       <= ita_tx_done_t'($urandom);
    end
  end

  // Read handshake cycle check (o_rd_ready must be high whenever a read is offered).
  always @(posedge clk) begin
    if (rst_n && rd_valid && !rd_ready) fail("o_rd_ready low: a read had to wait");
  end

  // Bank check on the bank RAMs' request ports (registered at the macro pins inside the
  // wrapper): in the cycle of a read request the bank of the cell (pointer bit 0, buffer
  // manager chapter, "Cell format") is requested to read the cell's row and not to write; the
  // writer uses the other bank for that cycle.
  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_ready) begin
      if (rd_req.cell_ptr[0] == 1'b0) begin
        if (!dut.g_bank[0].u_ram.i_en || dut.g_bank[0].u_ram.i_we ||
            dut.g_bank[0].u_ram.i_addr != rd_req.cell_ptr[CELL_PTR_W-1:1])
          fail($sformatf("bank 0 not requested to read cell %0d with its request", rd_req.cell_ptr
               ));
      end else begin
        if (!dut.g_bank[1].u_ram.i_en || dut.g_bank[1].u_ram.i_we ||
            dut.g_bank[1].u_ram.i_addr != rd_req.cell_ptr[CELL_PTR_W-1:1])
          fail($sformatf("bank 1 not requested to read cell %0d with its request", rd_req.cell_ptr
               ));
      end
    end
  end
  int unsigned n_rw_cycles = 0;  // cycles with a read in one bank and a write in the other
  always @(posedge clk) begin
    if (rst_n && ((dut.g_bank[0].u_ram.i_en && !dut.g_bank[0].u_ram.i_we &&
                   dut.g_bank[1].u_ram.i_en && dut.g_bank[1].u_ram.i_we) ||
                  (dut.g_bank[1].u_ram.i_en && !dut.g_bank[1].u_ram.i_we &&
                   dut.g_bank[0].u_ram.i_en && dut.g_bank[0].u_ram.i_we)))
      n_rw_cycles++;
  end

  // Responses: in order, RD_LATENCY after the request, data equal to the frame's bytes.
  always @(posedge clk) begin
    if (!rst_n) rd_q.delete();
    else if (rd_rsp_valid) begin
      rd_t         r;
      frame_c      f;
      int unsigned base;
      if (rd_q.size() == 0) fail("read response without a request");
      else begin
        r = rd_q.pop_front();
        f = slot_frame[r.slot];
        n_reads++;
        if (cycle != r.cycle + RD_LATENCY)
          fail($sformatf("read response %0d cycles after the request", cycle - r.cycle));
        if (rd_rsp.tag != r.tag) fail("read response tag differs");
        base = r.cell_idx * CELL_BYTES + r.word * CB;
        for (int i = 0; i < CB; i++) begin
          if (base + i < f.data.size() && rd_rsp_data[8*i+:8] != f.data[base+i]) begin
            fail($sformatf(
                 "packet %0d (%0d bytes) byte %0d: read %h, sent %h",
                 f.id,
                 f.data.size(),
                 base + i,
                 rd_rsp_data[8*i+:8],
                 f.data[base+i]
                 ));
            break;
          end
        end
        if (r.word == 0 && f.copies_done == 0 && f.first_slot == int'(r.slot)) begin
          // First copy: learn the chain and check that no live packet holds the cell.
          if (cell_owner_valid[r.ptr])
            fail($sformatf(
                 "cell %0d of packet %0d also held by packet %0d", r.ptr, f.id, cell_owner[r.ptr]));
          cell_owner_valid[r.ptr] = 1'b1;
          cell_owner[r.ptr]       = f.id;
          f.cells.push_back(r.ptr);
        end
        if (r.word == CELL_WORDS - 1) begin
          if (r.cell_idx + 1 == f.rec.cell_count) begin
            // Copy complete.
            f.copies_done++;
            n_copies_read++;
            if (leak_on && f.copies == 1 && f.rec.cell_count >= 2) begin
              // The last cell is left out of the done: it stays allocated with no owner.
              done_q.push_back('{f.rec.head_cell, f.rec.cell_count - 1'b1});
              leaked.push_back(f.cells[$]);
            end else begin
              done_q.push_back('{f.rec.head_cell, f.rec.cell_count});
            end
            if (f.copies_done == f.copies) begin
              foreach (f.cells[i]) cell_owner_valid[f.cells[i]] = 1'b0;
              live_cells -= f.rec.cell_count;
            end
            slots[r.slot].busy = 1'b0;
          end else begin
            slots[r.slot].ptr = rd_rsp.next_cell;
            slots[r.slot].cell_idx++;
            slots[r.slot].wait_next = 1'b0;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------

  task automatic wait_quiet(string label, int unsigned limit);
    int unsigned n;
    n = 0;
    while ((sent.size() != 0 || to_refset.size() != 0 || to_read.size() != 0 ||
            done_q.size() != 0 || rd_q.size() != 0 || slots[0].busy || slots[1].busy ||
            slots[2].busy || slots[3].busy || free_cells != (CELL_PTR_W + 1)'(NUM_CELLS))
           && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit)
      fail({
           $sformatf(
               "%s: not quiet after %0d cycles: %0d records, %0d refsets, ",
               label,
               limit,
               sent.size(),
               to_refset.size()
           ),
           $sformatf("%0d reads due, free cells %0d of %0d", to_read.size(), free_cells, NUM_CELLS)
           });
    else $display("%s: every cell back on the free lists (%0d free)", label, free_cells);
  endtask

  task automatic phase_random(string label, int unsigned n, int unsigned err_pct);
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned len;
      len = ($urandom_range(3) == 0) ? $urandom_range(FRAME_MIN_BYTES, 128) :
          $urandom_range(FRAME_MIN_BYTES, 1518);
      add_frame(new_frame(len, err_pct));
    end
    drive_words();
    wait_quiet(label, 200000);
  endtask

  // Minimum frames back to back, reads in every cycle: one read and one write per cycle.
  task automatic phase_min_frames(int unsigned n);
    gap_pct   = 0;
    share_pct = 100;
    for (int unsigned i = 0; i < n; i++) add_frame(new_frame($urandom_range(60, 72), 0));
    drive_words();
    wait_quiet("minimum frames", 100000);
    gap_pct   = 20;
    share_pct = 60;
  endtask

  // Hold every stored packet until the buffer is exhausted; long frames then abort in the
  // middle (ABORT_EXHAUSTED) and frames arriving with no free cell abort at the start.
  task automatic phase_exhaustion();
    int unsigned n;
    hold_refsets  = 1'b1;
    exhaustion_ok = 1'b1;
    n             = NUM_CELLS / 22 + 12;
    for (int unsigned i = 0; i < n; i++) add_frame(new_frame($urandom_range(1400, 1518), 2));
    for (int unsigned i = 0; i < 8; i++) add_frame(new_frame(FRAME_MIN_BYTES, 0));
    drive_words();
    repeat (200) @(posedge clk);
    $display("exhaustion: %0d records so far, %0d cells held, %0d free; releasing", n_stored,
             live_cells, free_cells);
    hold_refsets = 1'b0;
    wait_quiet("exhaustion", 200000);
    exhaustion_ok = 1'b0;
  endtask

  // Reset in the middle of traffic: the model forgets every packet; after reset every cell
  // must be free again and the next phase runs clean.
  task automatic phase_reset_under_traffic();
    for (int unsigned i = 0; i < 200; i++)
      add_frame(new_frame($urandom_range(FRAME_MIN_BYTES, 1518), 5));
    fork
      drive_words();
      repeat (400) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    rst_n     <= 1'b0;
    bus_valid <= 1'b0;
    repeat (5) @(negedge clk);
    sent.delete();
    to_refset.delete();
    to_read.delete();
    done_q.delete();
    words.delete();
    cur_open = 1'b0;
    pend_gap = 0;
    foreach (slots[s]) slots[s].busy = 1'b0;
    foreach (cell_owner_valid[c]) cell_owner_valid[c] = 1'b0;
    live_cells = 0;
    rst_n <= 1'b1;
    wait_quiet("after reset under traffic", 50000);
  endtask

  // ------------------------------------------------------------------------------------------
  // Table access and free-list returns
  // ------------------------------------------------------------------------------------------

  localparam int unsigned ROWS = NUM_CELLS / 2;
  localparam int unsigned FL_RET_INDEX = NUM_CELLS + 3;
  localparam int unsigned ROWS_W = $clog2(ROWS);
  logic [TBL_TAG_W-1:0] tbl_tag = '0;

  task automatic tbl_access(ita_table_e t, ita_tbl_op_e op, int unsigned index,
                            logic [TBL_DATA_W-1:0] wdata, output ita_tbl_status_e st,
                            output logic [TBL_DATA_W-1:0] rdata);
    int unsigned n;
    tbl_tag++;
    @(negedge clk);
    tbl_req <= '{
        valid: 1'b1,
        tag: tbl_tag,
        table_id: t,
        op: op,
        index: TBL_INDEX_W'(index),
        wdata: wdata
    };
    @(negedge clk);
    tbl_req <= '0;
    n = 0;
    while (!(tbl_rsp.valid && tbl_rsp.tag == tbl_tag) && n < 2000) begin
      @(posedge clk);
      #1;
      n++;
    end
    if (n >= 2000)
      fail($sformatf("table access %s %s %0d not answered", t.name(), op.name(), index));
    st    = tbl_rsp.status;
    rdata = tbl_rsp.rdata;
    // The next request comes after the response cycle (as from the control unit).
    @(posedge clk);
  endtask

  task automatic expect_ret(ita_cell_ptr_t c, ita_tbl_status_e exp, string why);
    ita_tbl_status_e                  st;
    logic            [TBL_DATA_W-1:0] d;
    tbl_access(TBL_FREE_LIST, TBL_OP_WRITE, FL_RET_INDEX, TBL_DATA_W'(c), st, d);
    if (st != exp)
      fail($sformatf("return of cell %0d (%s): %s, expected %s", c, why, st.name(), exp.name()));
  endtask

  int unsigned n_returned = 0;
  int unsigned n_refused = 0;

  // Leaks the last cell of single-copy packets during random traffic, then returns every
  // leaked cell (and each once more) while more traffic runs.
  task automatic phase_free_list_returns();
    ita_tbl_status_e                  st;
    logic            [TBL_DATA_W-1:0] d;
    int unsigned                      n_leaked;
    // Operations and indices: entries and status words are read only, the return write only.
    tbl_access(TBL_FREE_LIST, TBL_OP_READ, FL_RET_INDEX, '0, st, d);
    if (st != TBL_ERR_OP) fail($sformatf("read of the return index: %s", st.name()));
    tbl_access(TBL_FREE_LIST, TBL_OP_WRITE, 0, '0, st, d);
    if (st != TBL_ERR_OP) fail($sformatf("write of a free-list entry: %s", st.name()));
    tbl_access(TBL_FREE_LIST, TBL_OP_WRITE, NUM_CELLS, '0, st, d);
    if (st != TBL_ERR_OP) fail($sformatf("write of a status word: %s", st.name()));
    tbl_access(TBL_FREE_LIST, TBL_OP_WRITE, FL_RET_INDEX + 1, '0, st, d);
    if (st != TBL_ERR_RANGE) fail($sformatf("write past the table: %s", st.name()));
    // Every cell is free now: returns of free cells (never used or listed) are refused.
    for (int unsigned i = 0; i < 16; i++) begin
      expect_ret(ita_cell_ptr_t'($urandom_range(NUM_CELLS - 1)), TBL_ERR_FULL, "free, idle");
      n_refused++;
    end
    expect_ret(ita_cell_ptr_t'(NUM_CELLS - 1), TBL_ERR_FULL, "free, idle");
    if (free_cells != (CELL_PTR_W + 1)'(NUM_CELLS)) fail("a refused return changed the free count");
    leak_on = 1'b1;
    phase_random_no_wait((CONFIG_SEL == 0) ? 200 : 100);
    wait_sent(100000);
    leak_on  = 1'b0;
    n_leaked = leaked.size();
    $display("free-list returns: %0d cells leaked, %0d free", n_leaked, free_cells);
    if (n_leaked < 10) fail($sformatf("only %0d cells leaked", n_leaked));
    // Returns while traffic runs: each leaked cell once (accepted) and again (refused).
    fork
      phase_random_no_wait((CONFIG_SEL == 0) ? 300 : 150);
      begin
        while (leaked.size() != 0) begin
          ita_cell_ptr_t c;
          c = leaked.pop_front();
          repeat ($urandom_range(0, 20)) @(posedge clk);
          expect_ret(c, TBL_OK, "leaked");
          n_returned++;
          // Now at the tail of its bank's list: free for at least as many pops as the bank
          // has free rows, far more than the next access takes.
          if (bank_free[c[0]] > 32) begin
            expect_ret(c, TBL_ERR_FULL, "just returned");
            n_refused++;
          end
        end
      end
    join
    wait_quiet("free-list returns under traffic", 200000);
    // Quiet again: a leak and its return, read back as the last entry of its bank's list.
    leak_on = 1'b1;
    while (leaked.size() == 0) phase_random_no_wait(4);
    wait_sent(100000);
    leak_on = 1'b0;
    begin
      ita_cell_ptr_t                  c;
      logic          [TBL_DATA_W-1:0] cnt;
      repeat (200) @(posedge clk);
      while (leaked.size() != 0) begin
        c = leaked.pop_front();
        expect_ret(c, TBL_OK, "leaked, idle");
        n_returned++;
      end
      tbl_access(TBL_FREE_LIST, TBL_OP_READ, NUM_CELLS + c[0], '0, st, cnt);
      tbl_access(TBL_FREE_LIST, TBL_OP_READ, c[0] * ROWS + int'(cnt[31:0]) - 1, '0, st, d);
      if (st != TBL_OK || !d[32] || d[ROWS_W-1:0] != c[CELL_PTR_W-1:1])
        fail($sformatf(
             "returned cell %0d: last entry of bank %0d reads row %0d (listed %0d)",
             c,
             c[0],
             d[ROWS_W-1:0],
             d[32]
             ));
    end
    wait_quiet("free-list returns", 20000);
    $display("free-list returns: %0d accepted, %0d refused", n_returned, n_refused);
  endtask

  // Returns racing the allocator's pop of the same cell (buffer manager chapter, "Returning a
  // cell to its free list"): with the buffer quiet, the next cell the allocator takes (entry 0
  // of the list of the bank with more free rows) is returned while a one-cell frame arrives
  // whose cell is popped d = 0 .. 3 cycles after the return's request cycle. The cell is free
  // in the request cycle in every trial, so every return is refused (TBL_ERR_FULL); with d = 0
  // and 1 the pop comes before the list's live part is registered, and only the return's
  // compare with the pops can find the cell free.
  longint        race_pop_cycle = -1;
  ita_cell_ptr_t race_pop_cell;
  longint        race_bus_cycle = -1;
  longint        race_req_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && dut.u_alloc.o_fl_pop != 2'b00) begin
      race_pop_cycle <= cycle;
      race_pop_cell <= ita_cell_ptr_t'({
        dut.u_alloc.i_fl_row[dut.u_alloc.o_fl_pop[1]], dut.u_alloc.o_fl_pop[1]
      });
    end
    if (rst_n && bus_valid && bus_ready && bus_side.sop) race_bus_cycle <= cycle;
    if (tbl_req.valid && tbl_req.table_id == TBL_FREE_LIST && tbl_req.op == TBL_OP_WRITE)
      race_req_cycle <= cycle;
  end

  // Queues one frame of one cell (lane 0, no gap) for drive_words and returns the cell that
  // the allocator is due to take for it.
  task automatic race_frame(output ita_cell_ptr_t c);
    ita_tbl_status_e                  st;
    logic            [TBL_DATA_W-1:0] d;
    logic                             b;
    frame_c                           f;
    b = (bank_free[1] > bank_free[0]);
    tbl_access(TBL_FREE_LIST, TBL_OP_READ, int'(b) * ROWS, '0, st, d);
    if (st != TBL_OK || !d[32]) fail($sformatf("entry 0 of bank %0d: %s", b, st.name()));
    c = ita_cell_ptr_t'({d[ROWS_W-1:0], b});
    f = new_frame(CELL_BYTES, 0);
    pack(f, 1'b0, 0, 0);
    sent.push_back(f);
  endtask

  task automatic phase_return_pop_race();
    ita_cell_ptr_t c;
    int            lat;
    int unsigned   n_race = 0;
    // Calibration: the cycles from a frame's first bus word to its cell's pop, buffer quiet.
    race_frame(c);
    drive_words();
    wait_quiet("return and pop: calibration", 20000);
    lat = int'(race_pop_cycle - race_bus_cycle);
    if (race_pop_cell != c || lat < 3)
      fail($sformatf(
           "calibration: cell %0d popped %0d cycles after its word, expected cell %0d",
           race_pop_cell,
           lat,
           c
           ));
    for (int rep = 0; rep < 2; rep++) begin
      for (int d = 0; d <= 3; d++) begin
        race_frame(c);
        // The frame's packet is kept until the answer: a cell freed and pushed back meanwhile
        // would be refused by the push's compare alone.
        hold_refsets = 1'b1;
        fork
          drive_words();
          begin
            repeat (lat - d) @(negedge clk);
            expect_ret(c, TBL_ERR_FULL, $sformatf("popped %0d cycles after the request", d));
            n_race++;
          end
        join
        hold_refsets = 1'b0;
        if (race_pop_cell != c || race_pop_cycle != race_req_cycle + d)
          fail($sformatf(
               "race %0d: cell %0d popped %0d cycles after the request, planned %0d %0d",
               d,
               race_pop_cell,
               race_pop_cycle - race_req_cycle,
               c,
               d
               ));
        wait_quiet($sformatf("return and pop %0d cycles apart", d), 20000);
      end
    end
    $display("return and pop: %0d returns refused (pop 0 to 3 cycles after the request)", n_race);
  endtask

  task automatic phase_random_no_wait(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned len;
      len = ($urandom_range(3) == 0) ? $urandom_range(FRAME_MIN_BYTES, 128) :
          $urandom_range(FRAME_MIN_BYTES, 1518);
      add_frame(new_frame(len, 0));
    end
    drive_words();
  endtask

  // Every packet sent has been read and its done issued.
  task automatic wait_sent(int unsigned limit);
    int unsigned n;
    n = 0;
    while ((sent.size() != 0 || to_refset.size() != 0 || to_read.size() != 0 ||
            done_q.size() != 0 || rd_q.size() != 0 || slots[0].busy || slots[1].busy ||
            slots[2].busy || slots[3].busy) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) fail("packets still in flight");
    repeat (100) @(posedge clk);
  endtask

  initial begin
    int seed;
    // +test_name=<name> and the seed (+verilator+seed+<n> from the test list, +SEED=<n>).
    seed      = int'(ita_ub::start(test_name));
    test_name = ita_ub::test_name;
    $display("%s: seed %0d, %0d cells, %0d words per cell", test_name, seed, NUM_CELLS, CELL_WORDS);
    rst_n      = 1'b0;
    bus_valid  = 1'b0;
    bus_data   = '0;
    bus_side   = '0;
    done_valid = 1'b0;
    done       = '0;
    rd_valid   = 1'b0;
    rd_req     = '0;
    tbl_req    = '0;
    foreach (slots[s]) slots[s] = '{1'b0, 1'b0, 0, 0, '0};
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    wait_quiet("after reset", 20000);
    phase_random("random frames", (CONFIG_SEL == 0) ? 600 : 300, 0);
    phase_random("random frames with tuser errors", (CONFIG_SEL == 0) ? 400 : 200, 15);
    phase_min_frames((CONFIG_SEL == 0) ? 600 : 200);
    rd_idle_pct = 50;
    pkt_bp_pct  = 50;
    phase_random("random frames, back-pressure", 200, 10);
    rd_idle_pct = 0;
    pkt_bp_pct  = 10;
    phase_exhaustion();
    phase_random("random frames after exhaustion", 100, 10);
    phase_reset_under_traffic();
    phase_random("random frames after reset", 100, 10);
    phase_free_list_returns();
    phase_return_pop_race();
    $display("records %0d: RX_ERROR aborts %0d (%0d with cells), BUFFER_FULL %0d,", n_stored,
             n_err_abort, n_err_abort_cells, n_full_abort);
    $display("ABORT_EXHAUSTED %0d; copies read %0d, cell words read %0d, read+write cycles %0d",
             n_exhaust_abort, n_copies_read, n_reads, n_rw_cycles);
    if (n_err_abort_cells == 0) fail("no tuser-error abort after cells were allocated");
    if (n_exhaust_abort == 0) fail("no abort by buffer exhaustion in the middle of a packet");
    if (n_rw_cycles == 0) fail("never a read and a write in the same cycle");
    ita_ub::verdict();
  end

  initial ita_ub::time_limit(100ms);

endmodule
