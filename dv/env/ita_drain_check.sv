// ita_drain_check: the leak check after a drain. With nothing in flight, the block is back to
// its reset state in the buffer and the queue manager: FREE_CELLS equals every cell of the
// buffer, ADM_USED_CELLS and ADM_TRAP_CELLS are zero (registers chapter, "Admission"), no
// queue's cell occupancy (o_q_cells, the admission counts) is above zero, and no copy
// descriptor is in use (the testbench's count from the descriptor list's handshakes,
// ita_desc_probe). Exact: one cell or one descriptor short is an error. The registers are
// polled for up to SETTLE_CYCLES core cycles, so that the last frees after the last egress
// frame land; past that the values read are reported.
class ita_drain_check;
  localparam longint unsigned SETTLE_CYCLES = 4000;

  static task automatic check(ita_regs regs, ita_pkg::ita_cfg_t cfg, string when);
    logic            [31:0] free_cells;
    logic            [31:0] used;
    logic            [31:0] trap_used;
    int unsigned            all_cells;
    longint unsigned        waited;
    bit                     ok;
    all_cells = cfg.buffer_bytes / ita_pkg::CELL_BYTES;
    waited    = 0;
    do begin
      regs.rd(ita_reg_addr_pkg::A_FREE_CELLS, free_cells);
      regs.rd(ita_reg_addr_pkg::A_ADM_USED_CELLS, used);
      regs.rd(ita_reg_addr_pkg::A_ADM_TRAP_CELLS, trap_used);
      ok = free_cells == 32'(all_cells) && used == 0 && trap_used == 0
          && ita_queue_occ::queues_holding_cells == 0 && ita_queue_occ::copy_desc_in_use == 0;
      if (ok) break;
      #(200 * 1600ps);
      waited += 200;
    end while (waited < SETTLE_CYCLES);
    if (!ita_queue_occ::desc_seen) begin
      ita_log::error($sformatf("%s: leak check did not run: no copy descriptor probe", when));
    end
    if (!ok || ita_queue_occ::copy_desc_underflows != 0) begin
      ita_log::error($sformatf(
                     {
                       "%s: not back to reset after the drain: FREE_CELLS %0d of %0d, ",
                       "ADM_USED_CELLS %0d, ADM_TRAP_CELLS %0d, queues holding cells ",
                       "%0d, copy descriptors in use %0d, releases with none in use %0d"
                     },
                     when,
                     free_cells,
                     all_cells,
                     used,
                     trap_used,
                     ita_queue_occ::queues_holding_cells,
                     ita_queue_occ::copy_desc_in_use,
                     ita_queue_occ::copy_desc_underflows
                     ));
    end else begin
      ita_log::info(
          $sformatf(
          "%s: buffer, admission and copy descriptors back to reset (%0d cells)", when, all_cells));
    end
  endtask
endclass
