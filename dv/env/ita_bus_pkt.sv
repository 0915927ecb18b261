// ita_bus_pkt: one packet as the parser took it from the core bus, reassembled from the bus
// words by ita_probe, with the parse result and the decision the block produced for it. Both
// streams are in bus order, so the n-th result and the n-th decision belong to the n-th
// packet that started on the bus. The environment binds it to the ingress frame it came from
// (same ingress port, same bytes) and compares the block's result and decision with the
// reference model's.
class ita_bus_pkt;
  int unsigned                port;  // sop_port: ingress port, logical port of an injection
  bit                         injected;  // sop_inject.injected: the frame came from the CPU
  ita_pkg::ita_pkt_tag_t      tag;  // sop_tag
  int unsigned                len;  // sop_len
  int unsigned                lane;  // sop_lane
  bit                         err;  // eop_err of its last word
  bit                         sop_err;  // sop_err of its first word
  int unsigned                head_bytes;  // its bytes in its first word
  byte unsigned               data                                                          [$];
  bit                         complete;  // the last word was taken
  bit                         has_result;
  ita_pkg::ita_parse_result_t result;
  longint                     result_cycle;
  bit                         has_dec;
  ita_pkg::ita_decision_t     dec;

  function new(ita_pkg::ita_bus_side_t side);
    port       = side.sop_port;
    injected   = side.sop_inject.injected;
    tag        = side.sop_tag;
    len        = side.sop_len;
    lane       = side.sop_lane;
    err        = 1'b0;
    sop_err    = side.sop_err;
    head_bytes = 0;
    complete   = 1'b0;
    has_result = 1'b0;
    has_dec    = 1'b0;
  endfunction

  function bit done();
    return complete && has_result && has_dec;
  endfunction

  // Cut by a port reset while the aggregator read it: it ends errored although its start was
  // not, and its words after the reset are not its bytes (ingress aggregator chapter, "Reset").
  function bit cut();
    return err && !sop_err;
  endfunction

  // The frame a cut packet came from: its length, and the bytes of the packet's first word.
  function bit same_head(ref byte unsigned other[$]);
    if (other.size() != data.size() || len != data.size()) return 1'b0;
    for (int unsigned i = 0; i < head_bytes && i < data.size(); i++) begin
      if (data[i] != other[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit same_bytes(ref byte unsigned other[$]);
    if (other.size() != data.size()) return 1'b0;
    foreach (data[i]) if (data[i] != other[i]) return 1'b0;
    return 1'b1;
  endfunction
endclass
