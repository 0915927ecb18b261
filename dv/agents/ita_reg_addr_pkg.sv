// ita_reg_addr_pkg: the register byte addresses and AXI4-Lite response codes that the
// testbenches use, typed from the specification (interfaces chapter, "Register and
// table-access layouts"; register reference), not from the RTL or the register description:
// the register test compares the description's generated table against the design, these
// constants are the benches' own view. Shared by the top-level environment (ita_regs and the
// tests) and the control unit testbench (ita_ctrl_tb).
`timescale 1ps / 1ps
package ita_reg_addr_pkg;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Identification and configuration.
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CFG_PORTS = 16'h0008;
  localparam logic [15:0] A_CFG_BUFFER = 16'h000C;
  localparam logic [15:0] A_CFG_MAC = 16'h0010;
  localparam logic [15:0] A_CFG_ROUTES = 16'h0014;
  localparam logic [15:0] A_CFG_TABLES = 16'h0018;
  localparam logic [15:0] A_CFG_CAPTURE = 16'h001C;
  localparam logic [15:0] A_SCRATCH = 16'h0020;
  // Interrupts.
  localparam logic [15:0] A_IRQ_STATUS = 16'h0100;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0104;
  localparam logic [15:0] A_IRQ_RAW = 16'h0108;
  // Global control and admission.
  localparam logic [15:0] A_MISS_POLICY = 16'h0200;
  localparam logic [15:0] A_FREE_CELLS = 16'h0204;
  localparam logic [15:0] A_ADM_GLOBAL_LIMIT = 16'h0208;
  localparam logic [15:0] A_ADM_USED_CELLS = 16'h0210;
  localparam logic [15:0] A_ADM_TRAP_CELLS = 16'h0214;
  // Learning and aging: eight event counters from A_LEARN_EVT (+ 4 * ita_learn_evt_e).
  localparam logic [15:0] A_AGE_CTRL = 16'h0300;
  localparam logic [15:0] A_AGE_TIME = 16'h0304;
  localparam logic [15:0] A_AGE_STATUS = 16'h0308;
  localparam logic [15:0] A_LEARN_EVT = 16'h0310;
  localparam logic [15:0] A_LEARN_EVT_LAST = 16'h032C;
  // Per-port blocks: + 0x10 per port, the CPU port last.
  localparam logic [15:0] A_PORT_CTRL = 16'h0400;
  localparam logic [15:0] A_PORT_VLAN = 16'h0404;
  localparam logic [15:0] A_PORT_LEARN_LIMIT = 16'h0408;
  localparam int unsigned PORT_STRIDE = 16;
  // Status of the prefix-match engine and the multicast replicator.
  localparam logic [15:0] A_L3_STATUS = 16'h05A0;
  localparam logic [15:0] A_MCAST_STATUS = 16'h070C;
  // Indirect table access.
  localparam logic [15:0] A_TBL_CMD = 16'h0800;
  localparam logic [15:0] A_TBL_INDEX = 16'h0804;
  localparam logic [15:0] A_TBL_WDATA0 = 16'h0810;
  localparam logic [15:0] A_TBL_RDATA0 = 16'h0820;
  localparam logic [15:0] A_TBL_STATUS = 16'h0830;
  localparam logic [15:0] A_TBL_RESULT_INDEX = 16'h0834;
  // Counter snapshot.
  localparam logic [15:0] A_SNAP_CTRL = 16'h0900;
  // Fast table reads and the snapshot window (register reference, "Table access, fast path").
  localparam logic [15:0] A_FAST_CTRL = 16'h1200;
  localparam logic [15:0] A_FAST_INDEX = 16'h1204;
  localparam logic [15:0] A_FAST_STATUS = 16'h1208;
  localparam logic [15:0] A_FAST_RDATA0 = 16'h1210;
  localparam logic [15:0] A_SNAP_WIN = 16'h8000;
  // Counter freeze, capture and tracer status (observability chapter, "Registers").
  localparam logic [15:0] A_FREEZE = 16'h0B00;
  localparam logic [15:0] A_CAP_STATUS = 16'h0B18;
  localparam logic [15:0] A_CAP_INDEX = 16'h0B1C;
  localparam logic [15:0] A_CAP_MATCHES = 16'h0B20;
  localparam logic [15:0] A_TRACE_STATUS = 16'h0C04;
  // Queue stop and flush.
  localparam logic [15:0] A_FLUSH_STATUS = 16'h0D14;

  // Admission limits: ADM_PORT_LIMIT[p] at + 4 p, ADM_QUEUE[k] at + 4 k.
  localparam logic [15:0] A_ADM_TRAP_LIMIT = 16'h020C;
  localparam logic [15:0] A_ADM_PORT_LIMIT = 16'h0220;
  localparam logic [15:0] A_ADM_QUEUE = 16'h0240;
  // Packet editor: EDIT_PORT[p] at + 4 p.
  localparam logic [15:0] A_EDIT_PORT = 16'h0A00;
  localparam logic [15:0] A_EDIT_CTRL = 16'h0A40;
  // Routing (prefix-match engine and action resolver).
  localparam logic [15:0] A_ROUTER_MAC = 16'h0500;
  localparam logic [15:0] A_L3_CTRL = 16'h0580;
  localparam logic [15:0] A_ROUTER_IPV4 = 16'h0584;
  localparam logic [15:0] A_ROUTER_IPV6 = 16'h0590;
  // Flooding, mirroring and multicast.
  localparam logic [15:0] A_FLOOD_CTRL = 16'h0700;
  localparam logic [15:0] A_MIRROR_CTRL = 16'h0704;
  localparam logic [15:0] A_MIRROR_INGRESS = 16'h0708;
  localparam logic [15:0] A_MCAST_INFO = 16'h0710;
  localparam logic [15:0] A_FLOOD_GROUP = 16'h0740;
  // Observability unit.
  localparam logic [15:0] A_HIST_CFG = 16'h0B04;
  localparam logic [15:0] A_CAP_CTRL = 16'h0B10;
  localparam logic [15:0] A_CAP_POST = 16'h0B14;
  localparam logic [15:0] A_CAP_MATCH = 16'h0B40;
  localparam logic [15:0] A_CAP_MASK = 16'h0B80;
  localparam logic [15:0] A_TRACE_CTRL = 16'h0C00;
  localparam logic [15:0] A_TRACE_TIMEOUT = 16'h0C08;
  // Queue stop and flush (the flush status is above).
  localparam logic [15:0] A_QUEUE_STOP = 16'h0D00;
  localparam logic [15:0] A_FLUSH_CTRL = 16'h0D10;
  // Copy descriptor admission, 802.1Q bridging, header parser and ternary ACL (register
  // reference; ACL chapter, "Registers").
  localparam logic [15:0] A_ADM_DESC_PORT_LIMIT = 16'h0280;
  localparam logic [15:0] A_VLAN_CTRL = 16'h0E00;
  localparam logic [15:0] A_PARSE_CTRL = 16'h0F00;
  localparam logic [15:0] A_PARSE_DEPTH_COUNT = 16'h0F04;
  localparam logic [15:0] A_PARSE_CKSUM_COUNT = 16'h0F08;
  localparam logic [15:0] A_ACL_CTRL = 16'h1100;
  localparam logic [15:0] A_ACL_STATUS = 16'h1104;
  localparam logic [15:0] A_ACL_RANGE_SEL = 16'h1108;
  localparam logic [15:0] A_ACL_RANGE = 16'h1140;
  localparam logic [15:0] A_ACL_PROFILE = 16'h1180;
endpackage
