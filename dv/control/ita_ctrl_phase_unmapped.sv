// ita_ctrl_phase_unmapped: phase "unmapped addresses" of the control testbench.
// Reads and writes of unmapped addresses (a random sample of the 16-bit space, biased to the
// low blocks, and the holes of every port block): SLVERR and zero data, nothing changes.
class ita_ctrl_phase_unmapped extends ita_ctrl_phase;
  int unsigned samples = 200;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "unmapped addresses";
  endfunction

  task automatic run();
    logic        [15:0] a;
    int unsigned        n;
    n = 0;
    // Random sample of the whole 16-bit space.
    while (n < samples) begin
      a = 16'($urandom);
      if ($urandom_range(3) == 0) a = 16'($urandom_range(16'h0A00));
      if (m.is_mapped(a)) continue;
      n++;
      env.rd_check(a, "unmapped");
      if ($urandom_range(1) == 0) env.wr_model(a, $urandom, 4'hF, "unmapped write");
    end
    // Holes of every port block and the blocks past the CPU port.
    for (int p = 0; p < 16; p++) begin
      for (int o = 0; o < 16; o += 4) begin
        a = A_PORT_CTRL + 16'(16 * p + o);
        if (m.is_mapped(a)) continue;
        env.rd_check(a, "port block");
        env.wr_model(a, $urandom, 4'hF, "port block write");
      end
    end
    env.check_all("after unmapped writes");
  endtask
endclass
