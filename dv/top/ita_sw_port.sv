// ita_sw_port: runs functions of the software driver (sw/ita_driver.c) against the simulated
// block through DPI-C. Each driver call runs on a worker thread of dv/top/ita_sw_dpi.c whose
// register accessors hand every access to call(), which runs it on the environment's
// AXI4-Lite master and hands the response back; the driver code itself is unchanged. The
// function codes are those of ita_sw_dpi.c; arguments and outputs are described there.
import "DPI-C" function int ita_sw_begin(
  input int     fn,
  input int     a0,
  input int     a1,
  input int     a2,
  input int     a3,
  input longint a64
);
import "DPI-C" function int ita_sw_step(
  output int addr,
  output int wdata
);
import "DPI-C" function void ita_sw_reply(
  input int err,
  input int rdata
);
import "DPI-C" function int ita_sw_many_addr(input int k);
import "DPI-C" function void ita_sw_many_data(
  input int k,
  input int data
);
import "DPI-C" function longint ita_sw_value(input int k);
import "DPI-C" function string ita_sw_rc_name(input int rc);
import "DPI-C" function int ita_sw_rc();
import "DPI-C" function int ita_sw_out(input int k);
import "DPI-C" function longint ita_sw_out64();
import "DPI-C" function void ita_sw_acl_word(
  input int k,
  input int data
);
import "DPI-C" function int ita_sw_acl_read_word(input int k);

class ita_sw_port;
  // Driver functions of ita_sw_dpi.c.
  localparam int SW_INIT = 0;
  localparam int SW_MAC_INSERT = 1;
  localparam int SW_MAC_READ = 2;
  localparam int SW_MAC_SEARCH = 3;
  localparam int SW_MAC_WRITE = 4;
  localparam int SW_MAC_DELETE = 5;
  localparam int SW_SNAPSHOT = 6;
  localparam int SW_COUNTER_READ = 7;
  localparam int SW_IRQ_ENABLE = 8;
  localparam int SW_IRQ_SERVICE = 9;
  localparam int SW_FREE_CELLS = 10;
  localparam int SW_REG_READ = 11;
  localparam int SW_TBL_READ = 12;
  localparam int SW_PORT_CONFIG = 13;
  localparam int SW_REG_WRITE = 14;
  localparam int SW_ROUTE_ADD = 15;
  localparam int SW_ROUTE_DELETE = 16;
  localparam int SW_ROUTE_LOOKUP = 17;
  // Multicast groups, flooding and mirroring.
  localparam int SW_MCAST_INIT = 40;
  localparam int SW_MCAST_GROUP_CREATE = 41;
  localparam int SW_MCAST_MEMBER_ADD = 42;
  localparam int SW_MCAST_MEMBER_REMOVE = 43;
  localparam int SW_MCAST_GROUP_DELETE = 44;
  localparam int SW_MCAST_GROUP_READ = 45;
  localparam int SW_FLOOD_CONFIG = 46;
  localparam int SW_FLOOD_GROUP = 47;
  localparam int SW_MIRROR_CONFIG = 48;
  localparam int SW_MAC_INSERT_ACTION = 49;
  // Observability unit.
  localparam int SW_WM_READ = 50;
  localparam int SW_HIST_READ = 51;
  localparam int SW_HIST_CONFIG = 52;
  localparam int SW_FREEZE = 53;
  localparam int SW_FROZEN = 54;
  localparam int SW_CAP_STATUS = 55;
  localparam int SW_TRACE_STATUS = 56;
  localparam int SW_COUNTER_WRITE = 57;
  localparam int SW_HIST_WRITE = 58;
  localparam int SW_WM_WRITE = 59;
  localparam int SW_SCHED_CONFIG = 18;
  localparam int SW_SCHED_RATE = 19;
  localparam int SW_SCHED_QUEUE = 20;
  localparam int SW_SCHED_PORT = 21;
  localparam int SW_SCHED_GROUP = 22;
  localparam int SW_SCHED_QUEUE_STATE = 23;
  localparam int SW_COUNTER_FAST = 24;
  // Scenario set-up (make sim SCENARIO=).
  localparam int SW_NEXTHOP_WRITE = 60;
  localparam int SW_ROUTER_MAC = 61;
  localparam int SW_L3_CONFIG = 62;
  localparam int SW_L3_WAIT = 63;
  localparam int SW_PORT_LEARNING = 64;
  localparam int SW_AGING_CONFIG = 65;
  localparam int SW_EDIT_PORT = 66;
  localparam int SW_ADM_LIMITS = 67;
  localparam int SW_ADM_PORT = 68;
  localparam int SW_ADM_QUEUE = 69;
  localparam int SW_PARSE_DEPTH = 70;
  // Flow hash, ECMP and link aggregation.
  localparam int SW_HASH_CONFIG = 71;
  localparam int SW_ECMP_MEMBER = 72;
  localparam int SW_ECMP_BUCKET = 73;
  localparam int SW_LAG_MEMBER = 74;
  localparam int SW_LAG_BUCKET = 75;
  localparam int SW_LAG_DISABLE = 76;
  // Packet editor, every port.
  localparam int SW_EDIT_CTRL = 77;
  localparam int SW_EDIT_CTRL_GET = 78;
  // Table repair.
  localparam int SW_QUEUE_SET_COUNTS = 79;
  localparam int SW_FREE_LIST_RETURN = 80;
  // Ternary ACL.
  localparam int SW_ACL_CONFIG = 81;
  localparam int SW_ACL_PROFILE_SET = 82;
  localparam int SW_ACL_PROFILE_GET = 83;
  localparam int SW_ACL_WAIT_IDLE = 84;
  localparam int SW_ACL_RULE_WRITE = 85;
  localparam int SW_ACL_RULE_READ = 86;
  localparam int SW_ACL_COUNTER_READ = 87;
  // Driver return code of success (ita_driver.h).
  localparam int ITA_OK = 0;

  static longint unsigned n_calls    = 0;
  static longint unsigned n_accesses = 0;

  // Runs one driver call to completion, serving its register accesses on the AXI4-Lite
  // master; returns the driver's return code (-100 when the call could not run).
  static task automatic call(input ita_env env, input int fn, input int a0 = 0, input int a1 = 0,
                             input int a2 = 0, input int a3 = 0, input longint a64 = 0,
                             output int rc);
    int          kind;
    int          addr;
    int          wdata;
    logic [31:0] rdata;
    logic [ 1:0] resp;
    rc = -100;
    if (ita_sw_begin(fn, a0, a1, a2, a3, a64) != 0) begin
      ita_log::error($sformatf("driver call %0d could not start", fn));
      return;
    end
    forever begin
      kind = ita_sw_step(addr, wdata);
      if (kind == 0) break;
      if (kind < 0) begin
        ita_log::error($sformatf("driver call %0d: worker did not answer", fn));
        return;
      end
      if (kind == 1) begin
        env.axil.read(16'(addr), rdata, resp);
        ita_sw_reply(int'(resp != ita_reg_addr_pkg::OKAY), int'(rdata));
      end else if (kind == 3) begin
        logic [15:0] many_addr[$];
        logic [31:0] many_data[$];
        logic [ 1:0] many_resp[$];
        int          err;
        for (int k = 0; k < wdata; k++) many_addr.push_back(16'(ita_sw_many_addr(k)));
        env.axil.read_words(many_addr, many_data, many_resp);
        err = 0;
        foreach (many_data[k]) begin
          ita_sw_many_data(k, int'(many_data[k]));
          if (many_resp[k] != ita_reg_addr_pkg::OKAY) err = 1;
        end
        ita_sw_reply(err, 0);
        n_accesses += wdata - 1;
      end else begin
        env.axil.write(16'(addr), 32'(wdata), 4'hF, resp);
        ita_sw_reply(int'(resp != ita_reg_addr_pkg::OKAY), 0);
      end
      n_accesses++;
    end
    n_calls++;
    rc = ita_sw_rc();
  endtask
endclass
