// ita_obs_regs: register and table helpers of the observability unit over ita_regs (the
// observability chapter, "Registers (0x0B00 - 0x0CFF)", TBL_WATERMARK, TBL_HIST, TBL_CAPTURE,
// TBL_TRACE; the registers chapter, "Interrupts"). Every access checks its AXI response.
class ita_obs_regs;
  ita_regs r;

  // Tables and interrupt bits of the unit.
  localparam int unsigned TBL_CAPTURE = 14;
  localparam int unsigned TBL_TRACE = 15;
  localparam int unsigned TBL_WATERMARK = 18;
  localparam int unsigned TBL_HIST = 19;
  localparam int unsigned IRQ_CAP_TRIGGER = 6;
  localparam int unsigned IRQ_CAP_DONE = 7;
  localparam int unsigned IRQ_TRACE_DONE = 8;
  localparam int unsigned IRQ_SNAP_DONE = 4;
  // CAP_CTRL bits.
  localparam int unsigned CAP_ARM = 0;
  localparam int unsigned CAP_STOP = 1;
  localparam int unsigned CAP_MODE = 4;
  localparam int unsigned CAP_FREEZE = 5;
  localparam int unsigned CAP_TRACE = 6;

  function new(ita_regs r);
    this.r = r;
  endfunction

  task automatic wr(logic [15:0] a, logic [31:0] v);
    r.wr(a, v);
  endtask

  task automatic rd(input logic [15:0] a, output logic [31:0] v);
    r.rd(a, v);
  endtask

  // One READ of an observability table; status and 128 bits of data.
  task automatic tbl_read(input int unsigned table_id, input int unsigned index,
                          output ita_pkg::ita_tbl_status_e status, output logic [127:0] data);
    logic [ 1:0] resp;
    logic [23:0] ridx;
    r.tbl(ita_pkg::ita_table_e'(table_id), ita_pkg::TBL_OP_READ, 24'(index), '0, 0, 4, 1'b0, resp,
          status, ridx, data);
  endtask

  // Any table operation (for the refusal checks).
  task automatic tbl_op(input int unsigned table_id, input ita_pkg::ita_tbl_op_e op,
                        input int unsigned index, output ita_pkg::ita_tbl_status_e status);
    logic [  1:0] resp;
    logic [ 23:0] ridx;
    logic [127:0] data;
    r.tbl(ita_pkg::ita_table_e'(table_id), op, 24'(index), '0, 4, 0, 1'b0, resp, status, ridx,
          data);
  endtask

  task automatic freeze();
    wr(A_FREEZE, 32'h4);
  endtask

  task automatic release_freeze();
    wr(A_FREEZE, 32'h2);
  endtask

  task automatic frozen(output bit f);
    logic [31:0] v;
    rd(A_FREEZE, v);
    f = v[0];
  endtask

  task automatic hist_cfg(int unsigned base, int unsigned shift);
    wr(A_HIST_CFG, {3'b0, 5'(shift), 24'(base)});
  endtask

  // The trigger key's match and mask registers, all sixteen words each.
  task automatic cap_key(logic [511:0] match, logic [511:0] mask);
    for (int unsigned i = 0; i < 16; i++) begin
      wr(A_CAP_MATCH + 16'(4 * i), match[32*i+:32]);
      wr(A_CAP_MASK + 16'(4 * i), mask[32*i+:32]);
    end
  endtask

  task automatic cap_config(bit ring, bit freeze_en, bit trace_en, int unsigned post);
    wr(A_CAP_POST, 32'(post));
    wr(A_CAP_CTRL,
       (32'(ring) << CAP_MODE) | (32'(freeze_en) << CAP_FREEZE) | (32'(trace_en) << CAP_TRACE));
  endtask

  task automatic cap_arm(bit ring, bit freeze_en, bit trace_en);
    wr(A_CAP_CTRL,
       (32'(ring) << CAP_MODE) | (32'(freeze_en) << CAP_FREEZE) |
       (32'(trace_en) << CAP_TRACE) | (32'd1 << CAP_ARM));
  endtask

  task automatic cap_stop(bit ring, bit freeze_en, bit trace_en);
    wr(A_CAP_CTRL,
       (32'(ring) << CAP_MODE) | (32'(freeze_en) << CAP_FREEZE) |
       (32'(trace_en) << CAP_TRACE) | (32'd1 << CAP_STOP));
  endtask

  task automatic irq_raw(output logic [31:0] v);
    rd(A_IRQ_RAW, v);
  endtask

  task automatic irq_clear(logic [31:0] bits);
    wr(A_IRQ_STATUS, bits);
  endtask
endclass
