// ita_ctrl_phase_free_cells: phase "FREE_CELLS" of the control testbench.
// FREE_CELLS follows i_free_cells (full, empty, random); writes to it are ignored.
class ita_ctrl_phase_free_cells extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "FREE_CELLS";
  endfunction

  task automatic run();
    for (int i = 0; i < 8; i++) begin
      m.m_free = (i == 0) ?
          15'(env.num_cells) : (i == 1) ? 15'd0 : 15'($urandom_range(env.num_cells));
      @(negedge vif.core_clk);
      vif.free_cells = m.m_free;
      repeat (4) @(negedge vif.core_clk);
      env.rd_check(A_FREE_CELLS, "FREE_CELLS");
      env.wr_model(A_FREE_CELLS, $urandom, 4'hF, "FREE_CELLS write");
      env.rd_check(A_FREE_CELLS, "FREE_CELLS after write");
    end
  endtask
endclass
