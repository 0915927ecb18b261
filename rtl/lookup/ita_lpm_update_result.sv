// ita_lpm_update_result: result of the route-table update sequencer (ita_lpm_update): the
// access's status and read data as the states decide them, the number of prefixes installed
// (answered as the result index), the default route (the prefix of length 0, a register), and
// the table-access response.
// Latency: every field follows the state it is decided in by one cycle; o_tbl_rsp is
// registered at the edge that ends ST_RESP.
// Handshakes: o_tbl_rsp.valid is a pulse, once per access the sequencer takes.
module ita_lpm_update_result
  import ita_pkg::*;
  import ita_lpm_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  ita_lpm_seq_st_e                   i_state,
    // the request
    input  ita_tbl_op_e                       i_op,
    input  logic            [  TBL_TAG_W-1:0] i_tag,
    input  logic                              i_abort,          // the access was aborted
    input  logic                              i_abort_rsp,      // answer an abort at once
    input  logic            [  TBL_TAG_W-1:0] i_abort_tag,
    input  logic            [  LPM_LEN_W-1:0] i_len,
    input  logic            [   LPM_NH_W-1:0] i_nh,
    input  logic            [TBL_INDEX_W-1:0] i_index,
    input  logic            [ TBL_DATA_W-1:0] i_wdata,
    // its decode and the walk's outcome
    input  logic                              i_read_ok,        // a READ names an entry or a level
    input  logic                              i_read_free,      // a READ of a free-node count
    input  logic            [ LPM_FREE_W-1:0] i_free_count,     // the count it names
    input  logic                              i_op_ok,          // INSERT, DELETE or SEARCH
    input  logic                              i_range_ok,       // length and next hop in range
    input  logic                              i_ent_descend,    // ST_ENTRY: a child to follow
    input  logic                              i_ent_place,      // the insert's leaf goes here
    input  logic                              i_ent_push,       // another prefix's leaf is here
    input  logic                              i_ent_found,      // this prefix's leaf is here
    input  ita_lpm_entry_t                    i_word,           // the last entry read
    input  ita_lpm_slot_t                     i_slot,           // the last slot read
    // results
    output ita_tbl_rsp_t                      o_tbl_rsp,
    output logic                              o_default_valid,
    output logic            [   LPM_NH_W-1:0] o_default_nh
);

  localparam int unsigned COUNT_W = 16;  // prefixes installed

  ita_tbl_status_e                  status_r;
  ita_tbl_status_e                  status_nxt;
  logic            [TBL_DATA_W-1:0] rdata_r;
  logic            [TBL_DATA_W-1:0] rdata_nxt;
  logic            [   COUNT_W-1:0] installed_r;
  logic            [   COUNT_W-1:0] installed_nxt;
  logic                             default_valid_r;
  logic                             default_valid_nxt;
  logic            [  LPM_NH_W-1:0] default_nh_r;
  logic            [  LPM_NH_W-1:0] default_nh_nxt;
  logic                             resp;

  assign resp            = (i_state == ST_RESP);
  assign o_default_valid = default_valid_r;
  assign o_default_nh    = default_nh_r;

  // Malformed requests and the default route are decided at the decode; a walk's outcome at
  // its entry or its slot. ERR_FULL stays when a later step merges the push-downs back.
  always_comb begin
    status_nxt        = status_r;
    rdata_nxt         = rdata_r;
    installed_nxt     = installed_r;
    default_valid_nxt = default_valid_r;
    default_nh_nxt    = default_nh_r;
    unique case (i_state)
      ST_DECODE: begin
        rdata_nxt  = i_wdata;
        status_nxt = TBL_OK;
        if (i_op == TBL_OP_READ) begin
          if (!i_read_ok) status_nxt = TBL_ERR_RANGE;
          if (i_read_free) rdata_nxt = TBL_DATA_W'(i_free_count);
        end else if (!i_op_ok) begin
          status_nxt = TBL_ERR_OP;
        end else if (!i_range_ok) begin
          status_nxt = TBL_ERR_RANGE;
        end else if (i_len == '0) begin
          unique case (i_op)
            TBL_OP_INSERT: begin
              default_valid_nxt = 1'b1;
              default_nh_nxt    = i_nh;
              if (!default_valid_r) installed_nxt = installed_r + 1'b1;
            end
            TBL_OP_DELETE: begin
              default_valid_nxt = 1'b0;
              if (default_valid_r) installed_nxt = installed_r - 1'b1;
              else status_nxt = TBL_ERR_MISS;
            end
            default: begin
              rdata_nxt[TBL_ROUTE_NH_LSB+:LPM_NH_W] = default_nh_r;
              if (!default_valid_r) status_nxt = TBL_ERR_MISS;
            end
          endcase
        end
      end
      ST_ENTRY: begin
        status_nxt = TBL_ERR_MISS;
        if (i_ent_descend) begin
          status_nxt = status_r;
        end else if (i_ent_place) begin
          status_nxt = TBL_OK;
          if (i_word.link == LINK_EMPTY) installed_nxt = installed_r + 1'b1;
        end else if (i_ent_push) begin
          status_nxt = TBL_ERR_FULL;
        end else if (i_ent_found) begin
          status_nxt                            = TBL_OK;
          rdata_nxt[TBL_ROUTE_NH_LSB+:LPM_NH_W] = i_word.link_ref;
          if (i_op == TBL_OP_DELETE) installed_nxt = installed_r - 1'b1;
        end
      end
      ST_SLOT: begin
        status_nxt = i_slot.valid ? TBL_OK : TBL_ERR_MISS;
        if (i_op == TBL_OP_SEARCH) begin
          rdata_nxt[TBL_ROUTE_NH_LSB+:LPM_NH_W] = i_slot.nh;
        end else if (i_op == TBL_OP_INSERT) begin
          status_nxt = TBL_OK;
          if (!i_slot.valid) installed_nxt = installed_r + 1'b1;
        end else if (i_slot.valid) begin
          installed_nxt = installed_r - 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      installed_r     <= '0;
      default_valid_r <= 1'b0;
      o_tbl_rsp       <= '0;
    end else begin
      installed_r     <= installed_nxt;
      default_valid_r <= default_valid_nxt;
      o_tbl_rsp.valid <= resp || i_abort_rsp;
      // An aborted access's response is the abort's answer: TBL_OK, no data.
      if (i_abort_rsp || (resp && i_abort)) begin
        o_tbl_rsp.tag    <= i_abort_tag;
        o_tbl_rsp.status <= TBL_OK;
        o_tbl_rsp.index  <= '0;
        o_tbl_rsp.rdata  <= '0;
      end else if (resp) begin
        o_tbl_rsp.tag <= i_tag;
        o_tbl_rsp.status <= status_r;
        o_tbl_rsp.index <= (i_op == TBL_OP_READ) ? i_index : TBL_INDEX_W'(installed_r);
        o_tbl_rsp.rdata  <= (i_op == TBL_OP_READ && status_r == TBL_OK && !i_read_free) ?
            TBL_DATA_W'(i_word) : rdata_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    status_r     <= status_nxt;
    rdata_r      <= rdata_nxt;
    default_nh_r <= default_nh_nxt;
  end

`ifndef SYNTHESIS
  // The sequencer's response and an abort answered without it never come together.
  property p_one_answer;
    @(posedge i_clk) disable iff (!i_rst_n) !(resp && i_abort_rsp);
  endproperty
  a_one_answer :
  assert property (p_one_answer)
  else $error("%m: response and abort answer in one cycle");

  // An operation other than INSERT, DELETE, SEARCH and READ is answered TBL_ERR_OP.
  property p_bad_op;
    @(posedge i_clk) disable iff (!i_rst_n)
    (resp && i_op != TBL_OP_READ && !i_op_ok) |-> (status_r == TBL_ERR_OP);
  endproperty
  a_bad_op :
  assert property (p_bad_op)
  else $error("%m: operation %0d not answered with TBL_ERR_OP", i_op);

  // An insert or a delete changes the count by at most one.
  property p_installed_step;
    @(posedge i_clk) disable iff (!i_rst_n)
    (installed_nxt == installed_r) || (installed_nxt == installed_r + 1'b1) ||
        (installed_nxt == installed_r - 1'b1);
  endproperty
  a_installed_step :
  assert property (p_installed_step)
  else $error("%m: installed-prefix count changed by more than one");
`endif

endmodule
