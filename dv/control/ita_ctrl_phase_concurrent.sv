// ita_ctrl_phase_concurrent: phase "write and read in flight" of the control testbench.
// One write and one read in flight at once, every order of AW, W and AR, random B and R
// back-pressure, BREADY held until the read data, RREADY held until the write response.
class ita_ctrl_phase_concurrent extends ita_ctrl_phase;
  int unsigned        pairs                                                    = 160;
  logic        [15:0] rw_regs[$];  // read/write registers of the control unit

  function new(ita_ctrl_env env);
    super.new(env);
    name = "write and read in flight";
  endfunction

  task automatic run();
    logic        [15:0] wa;
    logic        [15:0] ra;
    logic        [31:0] wd;
    logic        [ 3:0] ws;
    logic        [31:0] rdv;
    logic        [ 1:0] wresp;
    logic        [ 1:0] rresp_v;
    logic        [31:0] old_exp;
    logic        [31:0] new_exp;
    bit                 known;
    int unsigned        mode;
    int unsigned        hold_mode;
    rw_regs = '{
        A_SCRATCH,
        A_IRQ_ENABLE,
        A_MISS_POLICY,
        A_ADM_GLOBAL_LIMIT,
        A_TBL_INDEX,
        A_TBL_WDATA0,
        A_TBL_WDATA0 + 16'hC,
        A_PORT_CTRL,
        A_PORT_CTRL + 16'(16 * env.np + 4)
    };
    for (int unsigned i = 0; i < pairs; i++) begin
      wa = rw_regs[$urandom_range(rw_regs.size()-1)];
      if ($urandom_range(4) == 0) wa = 16'h0300 + 16'(4 * $urandom_range(63));  // unmapped
      mode = $urandom_range(3);
      case (mode)
        0:       ra = wa;
        1:       ra = m.mapped_list[$urandom_range(m.mapped_list.size()-1)];
        2:       ra = 16'h0A00 + 16'(4 * $urandom_range(255));  // unmapped
        default: ra = A_ID;
      endcase
      wd      = $urandom;
      ws      = ($urandom_range(1) == 0) ? 4'hF : 4'($urandom);
      old_exp = m.exp_value(ra, known);
      drv.random_knobs();
      // Handshake order: the first 135 pairs go through every combination of AW, W and AR
      // issued 0, 1 or 2 falling edges late (every order, ties included) with each of the
      // five B/R modes (none held; BREADY held until the read data; RREADY held until the
      // write response; BREADY held and AR issued only once BVALID is up; RREADY held and
      // AW/W issued only once RVALID is up); the rest are random.
      if (i < 135) begin
        drv.k_aw_delay = i % 3;
        drv.k_w_delay  = (i / 3) % 3;
        drv.k_ar_delay = (i / 9) % 3;
        hold_mode      = (i / 27) % 5;
      end else begin
        drv.k_aw_delay = $urandom_range(3);
        drv.k_w_delay  = $urandom_range(3);
        drv.k_ar_delay = $urandom_range(3);
        hold_mode      = $urandom_range(5);
      end
      drv.k_b_wait_read     = (hold_mode == 1) || (hold_mode == 3);
      drv.k_r_wait_write    = (hold_mode == 2) || (hold_mode == 4);
      drv.k_ar_after_bvalid = (hold_mode == 3);
      drv.k_wr_after_rvalid = (hold_mode == 4);
      if (drv.k_b_wait_read) env.n_b_held++;
      if (drv.k_r_wait_write) env.n_r_held++;
      fork
        drv.write(wa, wd, ws, wresp);
        drv.read(ra, rdv, rresp_v);
      join
      if (wresp !== (m.is_mapped(wa) ? OKAY : SLVERR))
        ita_ub::fail($sformatf("concurrent: write %04h response %0d", wa, wresp));
      if (m.is_mapped(wa)) m.write(wa, wd, ws);
      m.check_outputs("concurrent");
      new_exp = m.exp_value(ra, known);
      if (!m.is_mapped(ra)) begin
        if (rresp_v !== SLVERR || rdv !== '0)
          ita_ub::fail($sformatf(
                       "concurrent: unmapped read %04h response %0d data %08h", ra, rresp_v, rdv));
      end else if (rresp_v !== OKAY) begin
        ita_ub::fail($sformatf("concurrent: read %04h response %0d", ra, rresp_v));
      end else if (known && (((rdv ^ old_exp) & m.cmp_mask(
              ra
          )) != '0) && (((rdv ^ new_exp) & m.cmp_mask(
              ra
          )) != '0)) begin
        ita_ub::fail($sformatf(
                     "concurrent: read %04h = %08h, expected %08h or %08h (write %04h)",
                     ra,
                     rdv,
                     old_exp,
                     new_exp,
                     wa
                     ));
      end
    end
    env.check_all("after concurrent accesses");
  endtask
endclass
