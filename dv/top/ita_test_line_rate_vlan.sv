// ita_test_line_rate_vlan: line rate with 802.1Q egress tagging at work (Edge-switch), on the
// length sweep of ita_test_line_rate_sweep (eight ports at 25G wire timing, uniform unicast,
// every frame against the model, strict counters). VLAN_CTRL.enable is set and VLANs 1 and 100
// (the stations' VLANs) have every port as a member.
//   push = 0: every frame arrives tagged (the sequences' default VID is another VLAN) and every
//             port sends VLANs 1 and 100 untagged: each frame leaves 4 bytes shorter;
//   push = 1: only the VLAN 1 stations, every frame arrives untagged and no port sends VLAN 1
//             untagged: each frame leaves with a tag pushed, 4 bytes longer, and is offered at
//             the egress wire rate of the tagged frame (L + 28 byte-times).
// Besides the sweep's figures, per length: every frame must have been untagged (or tagged) by
// the editor, and the editor's extra slots (ita_edit_slot_probe) must equal the reference
// model's rule (ita_edit_model::extra_slots, packet editor chapter, "Slots") summed over the
// length's frames: a frame that leaves shorter takes none, one that grows into one more core
// word one.
class ita_test_line_rate_vlan extends ita_test_line_rate_sweep;
  bit              push;
  longint unsigned extra0;
  longint unsigned slots0;
  int unsigned     edited0;
  longint unsigned extra_sum;  // extra slots seen over every length

  function new(ita_env env, string name, string drops_fig, string len_fig,
               int unsigned pkts_per_len, int unsigned fixed_lens[$], bit push);
    super.new(env, name, drops_fig, len_fig, pkts_per_len, fixed_lens);
    this.push  = push;
    pace_extra = push ? ita_pkg::VLAN_TAG_BYTES : 0;
    extra_sum  = 0;
  endfunction

  function int unsigned n_edited();
    return push ? env.model.edit.n_vlan_pushed : env.model.edit.n_untagged;
  endfunction

  virtual function void length_start(int unsigned len);
    extra0  = ita_probe::n_edit_extra;
    slots0  = ita_probe::n_edit_slots;
    edited0 = n_edited();
  endfunction

  // The length's frames leave with len_out bytes: 4 more, or 4 fewer padded to 60.
  virtual function void length_end(int unsigned len, int unsigned sent);
    int unsigned     len_out;
    longint unsigned want;
    longint unsigned seen;
    len_out = push ? len + ita_pkg::VLAN_TAG_BYTES : len - ita_pkg::VLAN_TAG_BYTES;
    if (len_out < ita_pkg::FRAME_MIN_BYTES) len_out = ita_pkg::FRAME_MIN_BYTES;
    want = longint'(sent) *
        ita_edit_model::extra_slots(ita_pkg::ita_core_bits(env.cfg) / 8, len, len_out);
    seen = ita_probe::n_edit_extra - extra0;
    extra_sum += seen;
    ita_log::info($sformatf(
                  "length %0d to %0d: %0d editor slots, %0d extra, %0d by the rule",
                  len,
                  len_out,
                  ita_probe::n_edit_slots - slots0,
                  seen,
                  want
                  ));
    if (ita_probe::n_edit_slots == slots0) begin
      ita_log::error($sformatf("length %0d: the slot probe saw no editor slot", len));
    end
    if (n_edited() - edited0 != sent) begin
      ita_log::error($sformatf(
                     "length %0d: %0d of %0d frames %s by the VLAN table",
                     len,
                     n_edited() - edited0,
                     sent,
                     push ? "tagged" : "untagged"
                     ));
    end
    if (seen != want) begin
      ita_log::error($sformatf(
                     "length %0d: %0d extra editor slots, the rule gives %0d", len, seen, want));
    end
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
                  "VLAN table edits: %0d tags pushed, %0d removed, %0d extra editor slots",
                  env.model.edit.n_vlan_pushed,
                  env.model.edit.n_untagged,
                  extra_sum
                  ));
  endtask
endclass
