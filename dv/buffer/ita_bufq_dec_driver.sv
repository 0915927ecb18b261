// ita_bufq_dec_driver: plays the action resolver: one decision per packet, in bus order, each
// carrying its packet's tag, offered only once the packet's first bus word has been taken (a
// decision follows its parse) and after a random delay; valid/ready, held until taken. With
// hold set no new decision is offered, so that decisions queue up and are then offered in
// consecutive cycles.
class ita_bufq_dec_driver;
  virtual ita_bufq_if     vif;
  mailbox #(ita_bufq_pkt) in_mb;
  int unsigned            delay_pct = 30;
  int unsigned            delay_max = 8;
  bit                     hold      = 1'b0;  // offer nothing new (a backlog of decisions builds)
  longint unsigned        n_dec     = 0;
  ita_bufq_pkt            cur       = null;
  bit                     offered   = 1'b0;
  int unsigned            wait_left = 0;

  function new(virtual ita_bufq_if vif, mailbox#(ita_bufq_pkt) in_mb);
    this.vif   = vif;
    this.in_mb = in_mb;
  endfunction

  function void flush();
    ita_bufq_pkt p;
    cur     = null;
    offered = 1'b0;
    while (in_mb.try_get(
        p
    )) begin
    end
  endfunction

  function bit idle();
    return cur == null && in_mb.num() == 0;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if (vif.cb.rst_n !== 1'b1) begin
        vif.cb.dec_valid <= 1'b0;
        offered = 1'b0;
        cur     = null;
        continue;
      end
      if (offered && vif.cb.dec_ready === 1'b1) begin
        offered = 1'b0;
        cur     = null;
        n_dec++;
      end
      if (cur == null && in_mb.try_get(cur)) begin
        wait_left = ($urandom_range(99) < delay_pct) ? $urandom_range(delay_max, 1) : 0;
      end
      if (cur != null && !offered && cur.sop_sent && !hold) begin
        if (wait_left > 0) wait_left--;
        else offered = 1'b1;
      end
      vif.cb.dec_valid <= offered;
      if (offered) vif.cb.dec <= cur.dec;
    end
  endtask
endclass
