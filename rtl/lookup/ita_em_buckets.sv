// ita_em_buckets: the bucket memory of the exact-match engine. Two sub-tables (one per hash)
// of em_sub_buckets(CFG) rows of four entries, each held in two one-port RAMs (a copy for the
// destination lookup and probes, a copy for the source lookup), so that one packet reads four
// rows in one cycle. Writes from the control sequencer are deposited in one pending register
// per sub-table: the deposit is visible to every read from its own cycle on, through the
// forwarding compare; the RAM write of both copies happens in the first idle slot (a cycle
// without a read), so no read ever sees a row half written.
// After reset a sweep writes every row to zero, one row of each RAM per cycle, whether or not
// reads are offered; reads during the sweep return empty rows. Every RAM pin comes from a
// register loaded in stage 0 with the next cycle's enable, address and write data.
// Latency: rows one cycle after i_rd_valid (pipeline stage 1 to stage 2).
// Handshakes: i_dep_valid[s] only while o_pend_busy[s] is low; reads never stall.
module ita_em_buckets
  import ita_em_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG   = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       BKT_W = em_bucket_w(CFG)
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // reads: destination and source rows of both sub-tables (stage 1), rows out (stage 2)
    input  logic                                            i_rd_valid,
    input  logic                                            i_rd_valid_next,   // in stage 0
    input  logic    [EM_COPIES-1:0][EM_SUBS-1:0][BKT_W-1:0] i_rd_bucket,
    input  logic    [EM_COPIES-1:0][EM_SUBS-1:0][BKT_W-1:0] i_rd_bucket_next,  // in stage 0
    output em_row_t [EM_COPIES-1:0][EM_SUBS-1:0]            o_row,
    // deposits from the control sequencer, one row per sub-table
    input  logic    [  EM_SUBS-1:0]                         i_dep_valid,
    input  logic    [  EM_SUBS-1:0][  BKT_W-1:0]            i_dep_bucket,
    input  em_row_t [  EM_SUBS-1:0]                         i_dep_row,
    output logic    [  EM_SUBS-1:0]                         o_pend_busy,
    // status
    output logic                                            o_init_done
);

  localparam int unsigned SUB_BUCKETS = em_sub_buckets(CFG);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (SUB_BUCKETS < 2 || (1 << BKT_W) != SUB_BUCKETS) begin : g_check_geometry
    $error("%m: %0d buckets per sub-table must be a power of two of at least 2", SUB_BUCKETS);
  end

  // ------------------------------------------------------------------------------------------
  // Clear sweep after reset
  // ------------------------------------------------------------------------------------------

  logic             init_active_r;
  logic [BKT_W-1:0] init_ptr_r;
  logic             init_last;
  logic [BKT_W-1:0] init_ptr_nxt;

  assign init_last    = (init_ptr_r == BKT_W'(SUB_BUCKETS - 1));
  assign init_ptr_nxt = init_active_r ? init_ptr_r + 1'b1 : init_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_ptr_r    <= '0;
    end else if (init_active_r) begin
      init_active_r <= !init_last;
      init_ptr_r    <= init_ptr_r + 1'b1;
    end
  end

  assign o_init_done = !init_active_r;

  // ------------------------------------------------------------------------------------------
  // Pending writes
  // ------------------------------------------------------------------------------------------

  logic    [EM_SUBS-1:0]            pend_valid_r;
  logic    [EM_SUBS-1:0]            pend_valid_nxt;
  logic    [EM_SUBS-1:0][BKT_W-1:0] pend_bucket_r;
  em_row_t [EM_SUBS-1:0]            pend_row_r;
  logic    [EM_SUBS-1:0]            drain;
  logic    [EM_SUBS-1:0]            drain_r;
  logic    [EM_SUBS-1:0]            drain_nxt;
  logic                             init_active_nxt;

  // A pending row goes to the RAMs in a cycle without a read (the RAMs are one-port); the
  // sweep has the RAMs to itself, and the sequencer deposits nothing before it ends. The
  // decision is taken one cycle ahead, from the read in stage 0 and the pending state of the
  // next cycle, so that the RAM enables and address selects come straight from a register.
  assign init_active_nxt = init_active_r && !init_last;
  assign drain           = drain_r;
  assign drain_nxt       = pend_valid_nxt & {EM_SUBS{!i_rd_valid_next && !init_active_nxt}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else begin
      drain_r <= drain_nxt;
    end
  end

  always_comb begin
    for (int unsigned sub = 0; sub < EM_SUBS; sub++) begin
      pend_valid_nxt[sub] = pend_valid_r[sub];
      if (i_dep_valid[sub]) begin
        pend_valid_nxt[sub] = 1'b1;
      end else if (drain[sub]) begin
        pend_valid_nxt[sub] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      pend_valid_r <= pend_valid_nxt;
    end
  end

  for (genvar sub = 0; sub < EM_SUBS; sub++) begin : g_pend_data
    always_ff @(posedge i_clk) begin
      if (i_dep_valid[sub]) begin
        pend_bucket_r[sub] <= i_dep_bucket[sub];
        pend_row_r[sub]    <= i_dep_row[sub];
      end
    end
  end

  assign o_pend_busy = pend_valid_r;

  // ------------------------------------------------------------------------------------------
  // RAMs and read-after-write forwarding
  // ------------------------------------------------------------------------------------------

  // A read in stage 1 that addresses a pending row, or the row deposited in the same cycle,
  // takes the pending register in stage 2 (a deposit loads the register at the edge that ends
  // its cycle, so it holds the deposited row in stage 2). The register cannot change between
  // a read's stage 1 and stage 2: it takes a deposit only while empty, it is full from the
  // cycle after a deposit until its drain, and a later deposit lands two cycles after the
  // drain at the earliest. A read after the drain finds the row in the RAM.
  logic [EM_COPIES-1:0][EM_SUBS-1:0] fwd_r;
  logic                              rd_blank_r;  // the stage-2 read was not performed

  always_ff @(posedge i_clk) begin
    rd_blank_r <= init_active_r;
  end

  // Write data of each sub-table's two RAMs, registered: the next cycle's sweep zeros or the
  // pending row as it will be then (a deposit of this cycle drains in the next idle slot at
  // the earliest). Loaded only for a write; in the reset cycle with the sweep's first row.
  logic                  sweep_nxt;  // the next cycle belongs to the sweep
  em_row_t [EM_SUBS-1:0] ram_wdata_r;

  assign sweep_nxt = !i_rst_n || init_active_nxt;

  for (genvar sub = 0; sub < EM_SUBS; sub++) begin : g_wdata
    always_ff @(posedge i_clk) begin
      if (sweep_nxt) begin
        ram_wdata_r[sub] <= '0;
      end else if (drain_nxt[sub]) begin
        ram_wdata_r[sub] <= i_dep_valid[sub] ? i_dep_row[sub] : pend_row_r[sub];
      end
    end
  end

  for (genvar copy = 0; copy < EM_COPIES; copy++) begin : g_copy
    for (genvar sub = 0; sub < EM_SUBS; sub++) begin : g_sub
      logic                ram_en_r;
      logic                ram_we_r;
      logic    [BKT_W-1:0] ram_addr_r;
      logic    [BKT_W-1:0] ram_addr_nxt;
      em_row_t             ram_rdata;

      // The next cycle's pins, from the sweep, the drain decided a cycle ahead and the read
      // in stage 0; the pending bucket as it will be (this cycle's deposit included).
      always_comb begin
        if (init_active_nxt) begin
          ram_addr_nxt = init_ptr_nxt;
        end else if (drain_nxt[sub]) begin
          ram_addr_nxt = i_dep_valid[sub] ? i_dep_bucket[sub] : pend_bucket_r[sub];
        end else begin
          ram_addr_nxt = i_rd_bucket_next[copy][sub];
        end
      end

      // Reset loads the sweep's first write (row 0).
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ram_en_r   <= 1'b1;
          ram_we_r   <= 1'b1;
          ram_addr_r <= '0;
        end else begin
          ram_en_r   <= init_active_nxt || i_rd_valid_next || drain_nxt[sub];
          ram_we_r   <= init_active_nxt || drain_nxt[sub];
          ram_addr_r <= ram_addr_nxt;
        end
      end

      ita_ram_1p #(
          .DEPTH  (SUB_BUCKETS),
          .WIDTH  (EM_ROW_W),
          .LATENCY(1)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (ram_en_r),
          .i_we   (ram_we_r),
          .i_addr (ram_addr_r),
          .i_wdata(ram_wdata_r[sub]),
          .o_rdata(ram_rdata)
      );

      logic fwd_pend;
      logic fwd_dep;

      assign fwd_pend = pend_valid_r[sub] && (pend_bucket_r[sub] == i_rd_bucket[copy][sub]);
      assign fwd_dep  = i_dep_valid[sub] && (i_dep_bucket[sub] == i_rd_bucket[copy][sub]);

      always_ff @(posedge i_clk) begin
        fwd_r[copy][sub] <= fwd_pend || fwd_dep;
      end

      assign o_row[copy][sub] = rd_blank_r ? '0 : (fwd_r[copy][sub] ? pend_row_r[sub] : ram_rdata);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic rd_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_done_r <= 1'b0;
    end else begin
      rd_done_r <= i_rd_valid && !init_active_r;
    end
  end

  // Logical table: a deposit is part of it from its own cycle on. A read in stage 1 must
  // return, in stage 2, the logical row of its read cycle (a deposit in that cycle included),
  // whether it came from the RAM or from the pending register.
  em_row_t             shadow_r   [  EM_SUBS][SUB_BUCKETS];
  em_row_t             expected_r [EM_COPIES][    EM_SUBS];
  logic    [BKT_W-1:0] rd_bucket_r[EM_COPIES][    EM_SUBS];

  always_ff @(posedge i_clk) begin
    for (int unsigned sub = 0; sub < EM_SUBS; sub++) begin
      if (init_active_r) begin
        shadow_r[sub][init_ptr_r] <= '0;
      end else if (i_dep_valid[sub]) begin
        shadow_r[sub][i_dep_bucket[sub]] <= i_dep_row[sub];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned copy = 0; copy < EM_COPIES; copy++) begin
      for (int unsigned sub = 0; sub < EM_SUBS; sub++) begin
        expected_r[copy][sub] <= (i_dep_valid[sub] && i_dep_bucket[sub] == i_rd_bucket[copy][sub])
                                 ? i_dep_row[sub] : shadow_r[sub][i_rd_bucket[copy][sub]];
        rd_bucket_r[copy][sub] <= i_rd_bucket[copy][sub];
      end
    end
  end

  for (genvar copy = 0; copy < EM_COPIES; copy++) begin : g_check_copy
    for (genvar sub = 0; sub < EM_SUBS; sub++) begin : g_check_sub
      property p_forwarding_correct;
        @(posedge i_clk) disable iff (!i_rst_n)
        rd_done_r |-> (o_row[copy][sub] == expected_r[copy][sub]);
      endproperty
      a_forwarding_correct :
      assert property (p_forwarding_correct)
      else $error("%m: read of copy %0d sub-table %0d differs from the logical row", copy, sub);

      // The pending register still holds the bucket the stage-1 compare matched.
      property p_forwarded_row_stable;
        @(posedge i_clk) disable iff (!i_rst_n)
        fwd_r[copy][sub] && rd_done_r |-> (pend_bucket_r[sub] == rd_bucket_r[copy][sub]);
      endproperty
      a_forwarded_row_stable :
      assert property (p_forwarded_row_stable)
      else $error("%m: pending row changed under a forwarded read");
    end
  end

  // Each pin register holds what the stage-1 selects of its cycle would give: the sweep, else
  // the drain of the pending row, else the stage-1 read.
  for (genvar copy = 0; copy < EM_COPIES; copy++) begin : g_check_pins_copy
    for (genvar sub = 0; sub < EM_SUBS; sub++) begin : g_check_pins_sub
      property p_pins_registered;
        @(posedge i_clk) disable iff (!i_rst_n)
        (g_copy[copy].g_sub[sub].ram_en_r == (init_active_r || i_rd_valid || drain[sub]))
        && (g_copy[copy].g_sub[sub].ram_we_r == (init_active_r || drain[sub]))
        && (!g_copy[copy].g_sub[sub].ram_en_r || (g_copy[copy].g_sub[sub].ram_addr_r ==
            (init_active_r ? init_ptr_r
             : (drain[sub] ? pend_bucket_r[sub] : i_rd_bucket[copy][sub]))))
        && (!g_copy[copy].g_sub[sub].ram_we_r
            || (ram_wdata_r[sub] == (init_active_r ? '0 : pend_row_r[sub])));
      endproperty
      a_pins_registered :
      assert property (p_pins_registered)
      else
        $error(
            "%m: RAM pins of copy %0d sub-table %0d differ from their cycle's select", copy, sub
        );
    end
  end

  for (genvar sub = 0; sub < EM_SUBS; sub++) begin : g_check_dep
    property p_deposit_when_free;
      @(posedge i_clk) disable iff (!i_rst_n)
      i_dep_valid[sub] |-> !pend_valid_r[sub] && !init_active_r;
    endproperty
    a_deposit_when_free :
    assert property (p_deposit_when_free)
    else $error("%m: deposit into a busy pending register or during the sweep");

    // The drain decided a cycle ahead is the one of its own cycle: a pending row, no read, no
    // sweep.
    property p_drain_in_idle_slot;
      @(posedge i_clk) disable iff (!i_rst_n)
      drain[sub] == (pend_valid_r[sub] && !i_rd_valid && !init_active_r);
    endproperty
    a_drain_in_idle_slot :
    assert property (p_drain_in_idle_slot)
    else $error("%m: drain differs from its cycle (pending row, no read, no sweep)");
  end
`endif

endmodule
