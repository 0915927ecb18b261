// ita_axil_seq: a sequence of AXI4-Lite reads and writes with the answer expected for each,
// run with several in flight by ita_axil_master::pipelined and checked in the sequence's
// order (read data and response of every read, response of every write).
class ita_axil_seq;
  bit          is_write[$];
  logic [15:0] addr    [$];
  logic [31:0] wdata   [$];
  logic [31:0] exp_data[$];
  logic [ 1:0] exp_resp[$];
  logic [31:0] rdata   [$];
  logic [ 1:0] resp    [$];

  function void add_read(logic [15:0] a, logic [31:0] exp_v, logic [1:0] exp_r);
    is_write.push_back(1'b0);
    addr.push_back(a);
    wdata.push_back('0);
    exp_data.push_back(exp_v);
    exp_resp.push_back(exp_r);
  endfunction

  function void add_write(logic [15:0] a, logic [31:0] data, logic [1:0] exp_r);
    is_write.push_back(1'b1);
    addr.push_back(a);
    wdata.push_back(data);
    exp_data.push_back('0);
    exp_resp.push_back(exp_r);
  endfunction

  task automatic run(ita_axil_master m);
    m.pipelined(is_write, addr, wdata, rdata, resp);
  endtask

  // Every answer against its expected one; returns the number that differ, each an error
  // named by what.
  function int unsigned check(string what);
    int unsigned n_bad;
    n_bad = 0;
    foreach (addr[i]) begin
      if (resp[i] !== exp_resp[i] || (!is_write[i] && rdata[i] !== exp_data[i])) begin
        n_bad++;
        ita_log::error($sformatf(
                       "%s, access %0d (%s 0x%04x): response %0d data %08x, expected %0d %08x",
                       what,
                       i,
                       is_write[i] ? "write" : "read",
                       addr[i],
                       resp[i],
                       rdata[i],
                       exp_resp[i],
                       exp_data[i]
                       ));
      end
    end
    return n_bad;
  endfunction
endclass
