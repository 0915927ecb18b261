// ita_em_op_in: operation intake of the exact-match control (ita_em_ctrl). Latches a TBL_MAC
// or TBL_MAC_HIT request (other table ids are not this unit's) until it starts, and decodes
// it: the entry to write, the CAM entry an index names, the first state of the operation and,
// for an access that needs no probe (a range or op error, a CAM read or write, a hit-bit access
// of a CAM entry), its answer. A request that arrives while another still waits replaces it
// (the control unit has timed the first one out). TBL_OP_ABORT drops a waiting request and is
// answered by the sequencer's owner (o_abort_now); one that meets the access started or
// running in the sequencer is passed on (o_abort_run). While the sequencer is idle it starts one
// operation: a waiting access first, else a queued learn or an age step, alternating when
// both wait; and it loads the operation record from the request, the learn or the step.
// Latency: a request is pending from the cycle after its pulse; start and decode are
// combinational, the operation record is registered at the start.
// Handshakes: i_tbl_req pulse; o_start_learn pops the learn queue; the sequencer answers every
// started access with one response pulse (checked here against i_rsp_valid).
module ita_em_op_in
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  ita_cfg_t    CFG   = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned N_CAM = CFG.mac_cam_entries,
    localparam int unsigned CAM_W = em_cam_w(CFG)
) (
    input logic i_clk,
    input logic i_rst_n,
    // table requests from the control unit
    input ita_tbl_req_t i_tbl_req,
    // queued learns and age steps
    input logic i_learn_valid,
    input ita_learn_req_t i_learn,
    input logic i_age_valid,
    input logic [MAC_INDEX_W-1:0] i_age_index,
    // the sequencer
    input logic i_idle,  // the sequencer can start an operation
    input logic i_tbl_running,  // the sequencer runs a table access (its answer included)
    output logic o_abort_now,  // pulse: an abort to answer at once (nothing of it runs)
    output logic o_abort_run,  // pulse: an abort of the access that starts or runs
    input logic i_rsp_valid,  // the sequencer's response pulse (assertions only)
    output logic o_start_tbl,
    output logic o_start_learn,
    output logic o_start_age,
    output em_op_t o_op,  // the operation record, loaded at the start
    output logic [CAM_W-1:0] o_req_cam_index,  // the CAM entry the request's index names
    output ita_mac_entry_t o_req_entry,  // wdata as an entry
    output ita_mac_entry_t o_req_cam_entry,  // the CAM entry the index names
    output em_state_e o_first,  // first state of the operation
    output ita_tbl_rsp_t o_first_rsp,  // its answer when it needs no probe
    output ita_mac_entry_t o_age_cam_entry,  // the CAM entry an age step indexes
    // CAM contents
    input ita_mac_entry_t [N_CAM-1:0] i_cam_entries
);

  localparam int unsigned N_ENT = CFG.mac_entries;
  localparam int unsigned CPU_PORT = ita_cpu_port(CFG);

  function automatic logic [TBL_DATA_W-1:0] entry_data(ita_mac_entry_t entry);
    return TBL_DATA_W'(entry);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Request capture
  // ------------------------------------------------------------------------------------------

  logic         tbl_mine;
  logic         tbl_abort;  // TBL_OP_ABORT of the access that timed out
  logic         req_pend_r;
  ita_tbl_req_t req_r;

  assign tbl_abort = i_tbl_req.valid && (i_tbl_req.op == TBL_OP_ABORT)
                  && ((i_tbl_req.table_id == TBL_MAC) || (i_tbl_req.table_id == TBL_MAC_HIT));
  assign tbl_mine  = i_tbl_req.valid && (i_tbl_req.op != TBL_OP_ABORT)
                  && ((i_tbl_req.table_id == TBL_MAC) || (i_tbl_req.table_id == TBL_MAC_HIT));
  assign o_abort_run = tbl_abort && (o_start_tbl || i_tbl_running);
  assign o_abort_now = tbl_abort && !o_start_tbl && !i_tbl_running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pend_r <= 1'b0;
    end else begin
      req_pend_r <= tbl_mine || (req_pend_r && !o_start_tbl && !o_abort_now);
    end
  end

  always_ff @(posedge i_clk) begin
    if (tbl_mine) begin
      req_r <= i_tbl_req;
    end
  end

  assign o_req_cam_index = req_r.index[CAM_W-1:0];

  // ------------------------------------------------------------------------------------------
  // Operation start and record
  // ------------------------------------------------------------------------------------------

  logic age_turn_r;  // an age step goes before a waiting learn

  assign o_start_tbl     = i_idle && req_pend_r;
  assign o_start_learn   = i_idle && !req_pend_r && i_learn_valid && !(i_age_valid && age_turn_r);
  assign o_start_age     = i_idle && !req_pend_r && i_age_valid && (!i_learn_valid || age_turn_r);
  assign o_age_cam_entry = i_cam_entries[i_age_index[CAM_W-1:0]];

  // Learns and age steps alternate while both wait.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_turn_r <= 1'b0;
    end else if (o_start_learn) begin
      age_turn_r <= 1'b1;
    end else if (o_start_age) begin
      age_turn_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_start_tbl) begin
      o_op.learn     <= 1'b0;
      o_op.age       <= 1'b0;
      o_op.hit       <= (req_r.table_id == TBL_MAC_HIT);
      o_op.code      <= req_r.op;
      o_op.direct    <= (req_r.op == TBL_OP_READ) || (req_r.op == TBL_OP_WRITE);
      o_op.index     <= req_r.index[MAC_INDEX_W-1:0];
      o_op.entry     <= o_req_entry;
      o_op.hit_value <= req_r.wdata[0];
      o_op.tag       <= req_r.tag;
      // An insert always places a valid entry.
      if (req_r.op == TBL_OP_INSERT) begin
        o_op.entry.valid <= 1'b1;
      end
    end else if (o_start_learn) begin
      o_op.learn           <= 1'b1;
      o_op.age             <= 1'b0;
      o_op.hit             <= 1'b0;
      o_op.code            <= TBL_OP_INSERT;
      o_op.direct          <= 1'b0;
      o_op.index           <= '0;
      o_op.entry.valid     <= 1'b1;
      o_op.entry.is_static <= 1'b0;
      o_op.entry.key       <= i_learn.key;
      o_op.entry.port      <= i_learn.port;
      o_op.entry.mcast     <= 1'b0;
      o_op.entry.group     <= '0;
      o_op.entry.mirror    <= 1'b0;
      o_op.hit_value       <= 1'b0;
    end else if (o_start_age) begin
      o_op.learn     <= 1'b0;
      o_op.age       <= 1'b1;
      o_op.hit       <= 1'b1;
      o_op.code      <= TBL_OP_READ;
      o_op.direct    <= 1'b1;
      o_op.index     <= i_age_index;
      o_op.entry     <= '0;
      o_op.hit_value <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------

  logic req_in_range;
  logic req_is_cam;
  logic req_port_bad;  // an entry to place names a port past the CPU port

  assign req_in_range = (req_r.index < TBL_INDEX_W'(N_ENT + N_CAM));
  assign req_is_cam = (req_r.index >= TBL_INDEX_W'(N_ENT));
  assign o_req_cam_entry = i_cam_entries[req_r.index[CAM_W-1:0]];
  assign o_req_entry = req_r.wdata[$bits(ita_mac_entry_t)-1:0];
  assign req_port_bad    = (32'(o_req_entry.port) > CPU_PORT)
                        && ((req_r.op == TBL_OP_INSERT)
                            || (req_r.op == TBL_OP_WRITE && o_req_entry.valid));

  always_comb begin
    o_first            = EM_ST_RESPOND;
    o_first_rsp        = '0;
    o_first_rsp.status = TBL_OK;
    o_first_rsp.index  = req_r.index;
    o_first_rsp.tag    = req_r.tag;
    if (req_r.table_id == TBL_MAC_HIT) begin
      if (!(req_r.op inside {TBL_OP_READ, TBL_OP_WRITE})) begin
        o_first_rsp.status = TBL_ERR_OP;
      end else if (!req_in_range) begin
        o_first_rsp.status = TBL_ERR_RANGE;
      end else if (req_r.op == TBL_OP_READ && !req_is_cam) begin
        o_first = EM_ST_PROBE;
      end else begin
        o_first = EM_ST_HIT_ACCESS;
      end
    end else begin
      unique case (req_r.op)
        TBL_OP_READ, TBL_OP_WRITE: begin
          if (!req_in_range || req_port_bad) begin
            o_first_rsp.status = TBL_ERR_RANGE;
          end else if (!req_is_cam) begin
            o_first = EM_ST_PROBE;
          end else if (req_r.op == TBL_OP_WRITE) begin
            o_first           = EM_ST_COMMIT;
            o_first_rsp.rdata = entry_data(o_req_entry);
          end else begin
            o_first_rsp.rdata = entry_data(o_req_cam_entry);
          end
        end
        TBL_OP_INSERT: begin
          if (req_port_bad) begin
            o_first_rsp.status = TBL_ERR_RANGE;
          end else begin
            o_first = EM_ST_PROBE;
          end
        end
        TBL_OP_DELETE, TBL_OP_SEARCH: o_first = EM_ST_PROBE;
        default:                      o_first_rsp.status = TBL_ERR_OP;
      endcase
    end
  end

  logic unused_req_valid;  // the pulse is req_pend_r
  assign unused_req_valid = req_r.valid;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Requests taken and not yet answered; a request replaced while waiting is never answered.
  logic [1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + 2'(tbl_mine && !(req_pend_r && !o_start_tbl))
              + 2'(o_abort_now && !req_pend_r) - 2'(i_rsp_valid);
    end
  end

  property p_response_owed;
    @(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> (owed_r != '0);
  endproperty
  a_response_owed :
  assert property (p_response_owed)
  else $error("%m: table response without an open request");

  property p_one_start;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {o_start_tbl, o_start_learn, o_start_age}
    );
  endproperty
  a_one_start :
  assert property (p_one_start)
  else $error("%m: two operations started in one cycle");
`endif

endmodule
