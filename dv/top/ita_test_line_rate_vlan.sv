// ita_test_line_rate_vlan: line rate with 802.1Q egress tagging at work (Edge-switch), on the
// length sweep of ita_test_line_rate_sweep (eight ports at 25G wire timing, uniform unicast,
// every frame against the model, strict counters). VLAN_CTRL.enable is set and VLANs 1 and 100
// (the stations' VLANs) have every port as a member.
//   push = 0: every frame arrives tagged (the sequences' default VID is another VLAN) and every
//             port sends VLANs 1 and 100 untagged: each frame leaves 4 bytes shorter;
//   push = 1: only the VLAN 1 stations, every frame arrives untagged and no port sends VLAN 1
//             untagged: each frame leaves with a tag pushed, 4 bytes longer, and is offered at
//             the egress wire rate of the tagged frame (L + 28 byte-times).
// Besides the sweep's figures, every frame must have been untagged (or tagged) by the editor.
class ita_test_line_rate_vlan extends ita_test_line_rate_sweep;
  bit push;

  function new(ita_env env, string name, string drops_fig, string len_fig,
               int unsigned pkts_per_len, int unsigned fixed_lens[$], bit push);
    super.new(env, name, drops_fig, len_fig, pkts_per_len, fixed_lens);
    this.push  = push;
    pace_extra = push ? ita_pkg::VLAN_TAG_BYTES : 0;
  endfunction

  virtual task automatic prepare();
    ita_vlan_cfg        vcfg;
    logic        [15:0] all;
    vcfg = new(env);
    all  = 16'((1 << (env.np + 1)) - 1);
    vcfg.write_vlan(1, all, push ? 16'h0 : all, 1'b0);
    vcfg.write_vlan(100, all, push ? 16'h0 : all, 1'b0);
    vcfg.set_enable(1'b1);
    foreach (env.seq[p]) begin
      if (push) begin
        ita_station keep[$];
        foreach (env.seq[p].stations[i]) begin
          if (env.seq[p].stations[i].vid == 12'd1) keep.push_back(env.seq[p].stations[i]);
        end
        env.seq[p].stations = keep;
      end else begin
        env.seq[p].default_vid = 12'd2;
      end
    end
  endtask

  virtual task body();
    super.body();
    if (push && env.model.edit.n_vlan_pushed == 0) begin
      ita_log::error("check did not run: no frame was tagged by the VLAN table");
    end
    if (!push && env.model.edit.n_untagged == 0) begin
      ita_log::error("check did not run: no frame was untagged by the VLAN table");
    end
    ita_log::info($sformatf(
                  "VLAN table edits: %0d tags pushed, %0d removed",
                  env.model.edit.n_vlan_pushed,
                  env.model.edit.n_untagged
                  ));
  endtask
endclass
