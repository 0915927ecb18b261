// ita_reg_table.svh: every register of the SystemRDL register description, per configuration.
// Generated from sw/ita_regs.rdl by python3 sw/ita_reg_gen.py (make -C sw regs); do not edit.
// Included in a package or class scope. ita_reg_table_get(lab_min, regs) fills a queue with
// one ita_reg_desc_t per register (arrays unrolled, address order): lab_min = 0 gives the
// Edge-switch map, 1 the Lab-min map. Masks, per bit of the 32-bit register:
//   impl  bits that exist (all other bits read 0 and ignore writes)
//   reset value after reset of the implemented bits
//   ro    read only: a write leaves the bit unchanged
//   rw    read/write: reads back what was written
//   w1c   write 1 to clear (reads the pending status)
//   wo1   write 1 to act (a pulse that starts an operation), reads 0: a register test must not
//         write 1 to these bits
//   hw    the hardware also updates the bit (status): after reset it holds the reset value
//         only while nothing has happened

typedef struct {
  string       name;
  logic [15:0] addr;
  logic [31:0] reset;
  logic [31:0] impl;
  logic [31:0] ro;
  logic [31:0] rw;
  logic [31:0] w1c;
  logic [31:0] wo1;
  logic [31:0] hw;
} ita_reg_desc_t;

function automatic void ita_reg_table_get(input bit lab_min,
                                         ref ita_reg_desc_t regs[$]);
  ita_reg_desc_t d;
  regs.delete();
  if (!lab_min) begin  // Edge-switch
    d = '{"ID", 16'h0000, 32'h49544153, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"VERSION", 16'h0004, 32'h00010000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_PORTS", 16'h0008, 32'h02000808, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_BUFFER", 16'h000C, 32'h00100000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_MAC", 16'h0010, 32'h20004000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_ROUTES", 16'h0014, 32'h04001000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_TABLES", 16'h0018, 32'h04001000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_CAPTURE", 16'h001C, 32'h00000100, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"SCRATCH", 16'h0020, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"IRQ_STATUS", 16'h0100, 32'h00000000, 32'h000005FF,
         32'h00000000, 32'h00000000, 32'h000005FF, 32'h00000000, 32'h000005FF};
    regs.push_back(d);
    d = '{"IRQ_ENABLE", 16'h0104, 32'h00000000, 32'h000005FF,
         32'h00000000, 32'h000005FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"IRQ_RAW", 16'h0108, 32'h00000000, 32'h000005FF,
         32'h000005FF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h000005FF};
    regs.push_back(d);
    d = '{"MISS_POLICY", 16'h0200, 32'h00000000, 32'h00000003,
         32'h00000000, 32'h00000003, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FREE_CELLS", 16'h0204, 32'h00004000, 32'h00007FFF,
         32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00007FFF};
    regs.push_back(d);
    d = '{"ADM_GLOBAL_LIMIT", 16'h0208, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_TRAP_LIMIT", 16'h020C, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_USED_CELLS", 16'h0210, 32'h00000000, 32'h0003FFFF,
         32'h0003FFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h0003FFFF};
    regs.push_back(d);
    d = '{"ADM_TRAP_CELLS", 16'h0214, 32'h00000000, 32'h0003FFFF,
         32'h0003FFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h0003FFFF};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[0]", 16'h0220, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[1]", 16'h0224, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[2]", 16'h0228, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[3]", 16'h022C, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[4]", 16'h0230, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[5]", 16'h0234, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[6]", 16'h0238, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[7]", 16'h023C, 32'h00004000, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[0]", 16'h0240, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[1]", 16'h0244, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[2]", 16'h0248, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[3]", 16'h024C, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[4]", 16'h0250, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[5]", 16'h0254, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[6]", 16'h0258, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[7]", 16'h025C, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[0]", 16'h0260, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[1]", 16'h0264, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[2]", 16'h0268, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[3]", 16'h026C, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[4]", 16'h0270, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[5]", 16'h0274, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[6]", 16'h0278, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[7]", 16'h027C, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[0]", 16'h0280, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[1]", 16'h0284, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[2]", 16'h0288, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[3]", 16'h028C, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[4]", 16'h0290, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[5]", 16'h0294, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[6]", 16'h0298, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[7]", 16'h029C, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[8]", 16'h02A0, 32'h00000800, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"AGE_CTRL", 16'h0300, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"AGE_TIME", 16'h0304, 32'h0002CB41, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"AGE_STATUS", 16'h0308, 32'h00000000, 32'h00000001,
         32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000001};
    regs.push_back(d);
    d = '{"LEARN_NEW", 16'h0310, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_MOVES", 16'h0314, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_FILTERED", 16'h0318, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_LOST_QUEUE", 16'h031C, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_LOST_LIMIT", 16'h0320, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_LOST_FULL", 16'h0324, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"AGE_DELETED", 16'h0328, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"AGE_SWEEPS", 16'h032C, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"PORT[0].PORT_CTRL", 16'h0400, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[0].PORT_VLAN", 16'h0404, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[0].PORT_LEARN_LIMIT", 16'h0408, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[1].PORT_CTRL", 16'h0410, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[1].PORT_VLAN", 16'h0414, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[1].PORT_LEARN_LIMIT", 16'h0418, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[2].PORT_CTRL", 16'h0420, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[2].PORT_VLAN", 16'h0424, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[2].PORT_LEARN_LIMIT", 16'h0428, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[3].PORT_CTRL", 16'h0430, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[3].PORT_VLAN", 16'h0434, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[3].PORT_LEARN_LIMIT", 16'h0438, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[4].PORT_CTRL", 16'h0440, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[4].PORT_VLAN", 16'h0444, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[4].PORT_LEARN_LIMIT", 16'h0448, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[5].PORT_CTRL", 16'h0450, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[5].PORT_VLAN", 16'h0454, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[5].PORT_LEARN_LIMIT", 16'h0458, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[6].PORT_CTRL", 16'h0460, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[6].PORT_VLAN", 16'h0464, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[6].PORT_LEARN_LIMIT", 16'h0468, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[7].PORT_CTRL", 16'h0470, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[7].PORT_VLAN", 16'h0474, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[7].PORT_LEARN_LIMIT", 16'h0478, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[8].PORT_CTRL", 16'h0480, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[8].PORT_VLAN", 16'h0484, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[8].PORT_LEARN_LIMIT", 16'h0488, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[0].ROUTER_MAC_LO", 16'h0500, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[0].ROUTER_MAC_HI", 16'h0504, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[1].ROUTER_MAC_LO", 16'h0508, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[1].ROUTER_MAC_HI", 16'h050C, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[2].ROUTER_MAC_LO", 16'h0510, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[2].ROUTER_MAC_HI", 16'h0514, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[3].ROUTER_MAC_LO", 16'h0518, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[3].ROUTER_MAC_HI", 16'h051C, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[4].ROUTER_MAC_LO", 16'h0520, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[4].ROUTER_MAC_HI", 16'h0524, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[5].ROUTER_MAC_LO", 16'h0528, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[5].ROUTER_MAC_HI", 16'h052C, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[6].ROUTER_MAC_LO", 16'h0530, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[6].ROUTER_MAC_HI", 16'h0534, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[7].ROUTER_MAC_LO", 16'h0538, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[7].ROUTER_MAC_HI", 16'h053C, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[8].ROUTER_MAC_LO", 16'h0540, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[8].ROUTER_MAC_HI", 16'h0544, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"L3_CTRL", 16'h0580, 32'h00000000, 32'h0000003F,
         32'h00000000, 32'h0000003F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV4", 16'h0584, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV6[0]", 16'h0590, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV6[1]", 16'h0594, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV6[2]", 16'h0598, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV6[3]", 16'h059C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"L3_STATUS", 16'h05A0, 32'h00000000, 32'h00000007,
         32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000007};
    regs.push_back(d);
    d = '{"SCHED_TIMEBASE", 16'h0600, 32'h00000080, 32'h000003FF,
         32'h00000000, 32'h000003FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"SCHED_OVERHEAD", 16'h0604, 32'h00000018, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"SCHED_QUANTUM", 16'h0608, 32'h00000006, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_CTRL", 16'h0700, 32'h00000000, 32'h00000013,
         32'h00000000, 32'h00000013, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"MIRROR_CTRL", 16'h0704, 32'h00000000, 32'h0000017F,
         32'h00000000, 32'h0000017F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"MIRROR_INGRESS", 16'h0708, 32'h00000000, 32'h000001FF,
         32'h00000000, 32'h000001FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"MCAST_STATUS", 16'h070C, 32'h00000000, 32'h00000001,
         32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000001};
    regs.push_back(d);
    d = '{"MCAST_INFO", 16'h0710, 32'h00092400, 32'h000FFFFF,
         32'h000FFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[0]", 16'h0740, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[1]", 16'h0744, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[2]", 16'h0748, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[3]", 16'h074C, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[4]", 16'h0750, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[5]", 16'h0754, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[6]", 16'h0758, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[7]", 16'h075C, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[8]", 16'h0760, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_CMD", 16'h0800, 32'h00000000, 32'h8000071F,
         32'h00000000, 32'h0000071F, 32'h00000000, 32'h80000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_INDEX", 16'h0804, 32'h00000000, 32'h00FFFFFF,
         32'h00000000, 32'h00FFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_WDATA[0]", 16'h0810, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_WDATA[1]", 16'h0814, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_WDATA[2]", 16'h0818, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_WDATA[3]", 16'h081C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_RDATA[0]", 16'h0820, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"TBL_RDATA[1]", 16'h0824, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"TBL_RDATA[2]", 16'h0828, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"TBL_RDATA[3]", 16'h082C, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"TBL_STATUS", 16'h0830, 32'h00000000, 32'h0000001F,
         32'h0000001F, 32'h00000000, 32'h00000000, 32'h00000000, 32'h0000001F};
    regs.push_back(d);
    d = '{"TBL_RESULT_INDEX", 16'h0834, 32'h00000000, 32'h00FFFFFF,
         32'h00FFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00FFFFFF};
    regs.push_back(d);
    d = '{"SNAP_CTRL", 16'h0900, 32'h00000000, 32'h00000103,
         32'h00000100, 32'h00000002, 32'h00000000, 32'h00000001, 32'h00000100};
    regs.push_back(d);
    d = '{"EDIT_PORT[0]", 16'h0A00, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[1]", 16'h0A04, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[2]", 16'h0A08, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[3]", 16'h0A0C, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[4]", 16'h0A10, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[5]", 16'h0A14, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[6]", 16'h0A18, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[7]", 16'h0A1C, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[8]", 16'h0A20, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_CTRL", 16'h0A40, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FREEZE", 16'h0B00, 32'h00000000, 32'h00000007,
         32'h00000001, 32'h00000000, 32'h00000000, 32'h00000006, 32'h00000001};
    regs.push_back(d);
    d = '{"HIST_CFG", 16'h0B04, 32'h06000040, 32'h1FFFFFFF,
         32'h00000000, 32'h1FFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_CTRL", 16'h0B10, 32'h00000000, 32'h00000073,
         32'h00000000, 32'h00000070, 32'h00000000, 32'h00000003, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_POST", 16'h0B14, 32'h00000000, 32'h000001FF,
         32'h00000000, 32'h000001FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_STATUS", 16'h0B18, 32'h00000000, 32'h03FF000F,
         32'h03FF000F, 32'h00000000, 32'h00000000, 32'h00000000, 32'h03FF000F};
    regs.push_back(d);
    d = '{"CAP_INDEX", 16'h0B1C, 32'h00000000, 32'h01FF01FF,
         32'h01FF01FF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h01FF01FF};
    regs.push_back(d);
    d = '{"CAP_MATCHES", 16'h0B20, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"CAP_MATCH[0]", 16'h0B40, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[1]", 16'h0B44, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[2]", 16'h0B48, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[3]", 16'h0B4C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[4]", 16'h0B50, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[5]", 16'h0B54, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[6]", 16'h0B58, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[7]", 16'h0B5C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[8]", 16'h0B60, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[9]", 16'h0B64, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[10]", 16'h0B68, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[11]", 16'h0B6C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[12]", 16'h0B70, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[13]", 16'h0B74, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[14]", 16'h0B78, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[15]", 16'h0B7C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[0]", 16'h0B80, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[1]", 16'h0B84, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[2]", 16'h0B88, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[3]", 16'h0B8C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[4]", 16'h0B90, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[5]", 16'h0B94, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[6]", 16'h0B98, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[7]", 16'h0B9C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[8]", 16'h0BA0, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[9]", 16'h0BA4, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[10]", 16'h0BA8, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[11]", 16'h0BAC, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[12]", 16'h0BB0, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[13]", 16'h0BB4, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[14]", 16'h0BB8, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[15]", 16'h0BBC, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TRACE_CTRL", 16'h0C00, 32'h00000001, 32'h00000003,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000002, 32'h00000000};
    regs.push_back(d);
    d = '{"TRACE_STATUS", 16'h0C04, 32'h00000000, 32'hFFFFFF71,
         32'hFFFFFF71, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFF71};
    regs.push_back(d);
    d = '{"TRACE_TIMEOUT", 16'h0C08, 32'h00100000, 32'h00FFFFFF,
         32'h00000000, 32'h00FFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"QUEUE_STOP[0]", 16'h0D00, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"QUEUE_STOP[1]", 16'h0D04, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"QUEUE_STOP[2]", 16'h0D08, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLUSH_CTRL", 16'h0D10, 32'h00000000, 32'h8000007F,
         32'h00000000, 32'h0000007F, 32'h00000000, 32'h80000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLUSH_STATUS", 16'h0D14, 32'h00000000, 32'hFFFF0007,
         32'hFFFF0007, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFF0007};
    regs.push_back(d);
    d = '{"VLAN_CTRL", 16'h0E00, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PARSE_CTRL", 16'h0F00, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PARSE_DEPTH_COUNT", 16'h0F04, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"PARSE_CKSUM_COUNT", 16'h0F08, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"HASH_SEED", 16'h1000, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"HASH_FIELDS", 16'h1004, 32'h000000FF, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"HASH_CTRL", 16'h1008, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[0]", 16'h1010, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[1]", 16'h1014, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[2]", 16'h1018, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[3]", 16'h101C, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[4]", 16'h1020, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[5]", 16'h1024, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[6]", 16'h1028, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[7]", 16'h102C, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_CTRL", 16'h1100, 32'h00000000, 32'h00000003,
         32'h00000000, 32'h00000003, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_STATUS", 16'h1104, 32'h00000000, 32'h00000003,
         32'h00000003, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000003};
    regs.push_back(d);
    d = '{"ACL_RANGE_SEL", 16'h1108, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[0]", 16'h1140, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[1]", 16'h1144, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[2]", 16'h1148, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[3]", 16'h114C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[4]", 16'h1150, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[5]", 16'h1154, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[6]", 16'h1158, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[7]", 16'h115C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[0]", 16'h1180, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[1]", 16'h1184, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[2]", 16'h1188, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[3]", 16'h118C, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[4]", 16'h1190, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[5]", 16'h1194, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[6]", 16'h1198, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[7]", 16'h119C, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[8]", 16'h11A0, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[9]", 16'h11A4, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[10]", 16'h11A8, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[11]", 16'h11AC, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[12]", 16'h11B0, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[13]", 16'h11B4, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[14]", 16'h11B8, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[15]", 16'h11BC, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FAST_CTRL", 16'h1200, 32'h03020008, 32'h03FF001F,
         32'h00000000, 32'h03FF001F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FAST_INDEX", 16'h1204, 32'h00000000, 32'h00FFFFFF,
         32'h00000000, 32'h00FFFFFF, 32'h00000000, 32'h00000000, 32'h00FFFFFF};
    regs.push_back(d);
    d = '{"FAST_STATUS", 16'h1208, 32'h00000000, 32'h0000001C,
         32'h0000001C, 32'h00000000, 32'h00000000, 32'h00000000, 32'h0000001C};
    regs.push_back(d);
    d = '{"FAST_RDATA[0]", 16'h1210, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"FAST_RDATA[1]", 16'h1214, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"FAST_RDATA[2]", 16'h1218, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"FAST_RDATA[3]", 16'h121C, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
  end else if (lab_min) begin  // Lab-min
    d = '{"ID", 16'h0000, 32'h49544153, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"VERSION", 16'h0004, 32'h00010000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_PORTS", 16'h0008, 32'h00800404, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_BUFFER", 16'h000C, 32'h00004000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_MAC", 16'h0010, 32'h04000040, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_ROUTES", 16'h0014, 32'h00080020, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_TABLES", 16'h0018, 32'h00080010, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CFG_CAPTURE", 16'h001C, 32'h00000010, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"SCRATCH", 16'h0020, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"IRQ_STATUS", 16'h0100, 32'h00000000, 32'h000005FF,
         32'h00000000, 32'h00000000, 32'h000005FF, 32'h00000000, 32'h000005FF};
    regs.push_back(d);
    d = '{"IRQ_ENABLE", 16'h0104, 32'h00000000, 32'h000005FF,
         32'h00000000, 32'h000005FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"IRQ_RAW", 16'h0108, 32'h00000000, 32'h000005FF,
         32'h000005FF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h000005FF};
    regs.push_back(d);
    d = '{"MISS_POLICY", 16'h0200, 32'h00000000, 32'h00000003,
         32'h00000000, 32'h00000003, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FREE_CELLS", 16'h0204, 32'h00000100, 32'h00007FFF,
         32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00007FFF};
    regs.push_back(d);
    d = '{"ADM_GLOBAL_LIMIT", 16'h0208, 32'h00000100, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_TRAP_LIMIT", 16'h020C, 32'h00000100, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_USED_CELLS", 16'h0210, 32'h00000000, 32'h0003FFFF,
         32'h0003FFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h0003FFFF};
    regs.push_back(d);
    d = '{"ADM_TRAP_CELLS", 16'h0214, 32'h00000000, 32'h0003FFFF,
         32'h0003FFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h0003FFFF};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[0]", 16'h0220, 32'h00000100, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[1]", 16'h0224, 32'h00000100, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[2]", 16'h0228, 32'h00000100, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_PORT_LIMIT[3]", 16'h022C, 32'h00000100, 32'h00007FFF,
         32'h00000000, 32'h00007FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[0]", 16'h0240, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[1]", 16'h0244, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[2]", 16'h0248, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_QUEUE[3]", 16'h024C, 32'h0000000F, 32'h7FFF000F,
         32'h00000000, 32'h7FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[0]", 16'h0260, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[1]", 16'h0264, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[2]", 16'h0268, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_QUEUE[3]", 16'h026C, 32'h0000000F, 32'h0FFF000F,
         32'h00000000, 32'h0FFF000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[0]", 16'h0280, 32'h00000020, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[1]", 16'h0284, 32'h00000020, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[2]", 16'h0288, 32'h00000020, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[3]", 16'h028C, 32'h00000020, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ADM_DESC_PORT_LIMIT[4]", 16'h0290, 32'h00000020, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"AGE_CTRL", 16'h0300, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"AGE_TIME", 16'h0304, 32'h0002CB41, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"AGE_STATUS", 16'h0308, 32'h00000000, 32'h00000001,
         32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000001};
    regs.push_back(d);
    d = '{"LEARN_NEW", 16'h0310, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_MOVES", 16'h0314, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_FILTERED", 16'h0318, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_LOST_QUEUE", 16'h031C, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_LOST_LIMIT", 16'h0320, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"LEARN_LOST_FULL", 16'h0324, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"AGE_DELETED", 16'h0328, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"AGE_SWEEPS", 16'h032C, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"PORT[0].PORT_CTRL", 16'h0400, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[0].PORT_VLAN", 16'h0404, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[0].PORT_LEARN_LIMIT", 16'h0408, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[1].PORT_CTRL", 16'h0410, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[1].PORT_VLAN", 16'h0414, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[1].PORT_LEARN_LIMIT", 16'h0418, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[2].PORT_CTRL", 16'h0420, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[2].PORT_VLAN", 16'h0424, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[2].PORT_LEARN_LIMIT", 16'h0428, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[3].PORT_CTRL", 16'h0430, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[3].PORT_VLAN", 16'h0434, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[3].PORT_LEARN_LIMIT", 16'h0438, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"PORT[4].PORT_CTRL", 16'h0440, 32'h00000001, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[4].PORT_VLAN", 16'h0444, 32'h00000001, 32'h00000FFF,
         32'h00000000, 32'h00000FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PORT[4].PORT_LEARN_LIMIT", 16'h0448, 32'h0000FFFF, 32'hFFFFFFFF,
         32'hFFFF0000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'hFFFF0000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[0].ROUTER_MAC_LO", 16'h0500, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[0].ROUTER_MAC_HI", 16'h0504, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[1].ROUTER_MAC_LO", 16'h0508, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[1].ROUTER_MAC_HI", 16'h050C, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[2].ROUTER_MAC_LO", 16'h0510, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[2].ROUTER_MAC_HI", 16'h0514, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[3].ROUTER_MAC_LO", 16'h0518, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[3].ROUTER_MAC_HI", 16'h051C, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[4].ROUTER_MAC_LO", 16'h0520, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_MAC[4].ROUTER_MAC_HI", 16'h0524, 32'h00000000, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"L3_CTRL", 16'h0580, 32'h00000000, 32'h0000003F,
         32'h00000000, 32'h0000003F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV4", 16'h0584, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV6[0]", 16'h0590, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV6[1]", 16'h0594, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV6[2]", 16'h0598, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ROUTER_IPV6[3]", 16'h059C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"L3_STATUS", 16'h05A0, 32'h00000000, 32'h00000007,
         32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000007};
    regs.push_back(d);
    d = '{"SCHED_TIMEBASE", 16'h0600, 32'h00000080, 32'h000003FF,
         32'h00000000, 32'h000003FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"SCHED_OVERHEAD", 16'h0604, 32'h00000018, 32'h0000FFFF,
         32'h00000000, 32'h0000FFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"SCHED_QUANTUM", 16'h0608, 32'h00000006, 32'h00000007,
         32'h00000000, 32'h00000007, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_CTRL", 16'h0700, 32'h00000000, 32'h00000013,
         32'h00000000, 32'h00000013, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"MIRROR_CTRL", 16'h0704, 32'h00000000, 32'h0000017F,
         32'h00000000, 32'h0000017F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"MIRROR_INGRESS", 16'h0708, 32'h00000000, 32'h0000001F,
         32'h00000000, 32'h0000001F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"MCAST_STATUS", 16'h070C, 32'h00000000, 32'h00000001,
         32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000001};
    regs.push_back(d);
    d = '{"MCAST_INFO", 16'h0710, 32'h00050040, 32'h000FFFFF,
         32'h000FFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[0]", 16'h0740, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[1]", 16'h0744, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[2]", 16'h0748, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[3]", 16'h074C, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLOOD_GROUP[4]", 16'h0750, 32'h00000000, 32'h000103FF,
         32'h00000000, 32'h000103FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_CMD", 16'h0800, 32'h00000000, 32'h8000071F,
         32'h00000000, 32'h0000071F, 32'h00000000, 32'h80000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_INDEX", 16'h0804, 32'h00000000, 32'h00FFFFFF,
         32'h00000000, 32'h00FFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_WDATA[0]", 16'h0810, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_WDATA[1]", 16'h0814, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_WDATA[2]", 16'h0818, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_WDATA[3]", 16'h081C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TBL_RDATA[0]", 16'h0820, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"TBL_RDATA[1]", 16'h0824, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"TBL_RDATA[2]", 16'h0828, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"TBL_RDATA[3]", 16'h082C, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"TBL_STATUS", 16'h0830, 32'h00000000, 32'h0000001F,
         32'h0000001F, 32'h00000000, 32'h00000000, 32'h00000000, 32'h0000001F};
    regs.push_back(d);
    d = '{"TBL_RESULT_INDEX", 16'h0834, 32'h00000000, 32'h00FFFFFF,
         32'h00FFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00FFFFFF};
    regs.push_back(d);
    d = '{"SNAP_CTRL", 16'h0900, 32'h00000000, 32'h00000103,
         32'h00000100, 32'h00000002, 32'h00000000, 32'h00000001, 32'h00000100};
    regs.push_back(d);
    d = '{"EDIT_PORT[0]", 16'h0A00, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[1]", 16'h0A04, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[2]", 16'h0A08, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[3]", 16'h0A0C, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_PORT[4]", 16'h0A10, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"EDIT_CTRL", 16'h0A40, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FREEZE", 16'h0B00, 32'h00000000, 32'h00000007,
         32'h00000001, 32'h00000000, 32'h00000000, 32'h00000006, 32'h00000001};
    regs.push_back(d);
    d = '{"HIST_CFG", 16'h0B04, 32'h06000040, 32'h1FFFFFFF,
         32'h00000000, 32'h1FFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_CTRL", 16'h0B10, 32'h00000000, 32'h00000073,
         32'h00000000, 32'h00000070, 32'h00000000, 32'h00000003, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_POST", 16'h0B14, 32'h00000000, 32'h000001FF,
         32'h00000000, 32'h000001FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_STATUS", 16'h0B18, 32'h00000000, 32'h03FF000F,
         32'h03FF000F, 32'h00000000, 32'h00000000, 32'h00000000, 32'h03FF000F};
    regs.push_back(d);
    d = '{"CAP_INDEX", 16'h0B1C, 32'h00000000, 32'h01FF01FF,
         32'h01FF01FF, 32'h00000000, 32'h00000000, 32'h00000000, 32'h01FF01FF};
    regs.push_back(d);
    d = '{"CAP_MATCHES", 16'h0B20, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"CAP_MATCH[0]", 16'h0B40, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[1]", 16'h0B44, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[2]", 16'h0B48, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[3]", 16'h0B4C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[4]", 16'h0B50, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[5]", 16'h0B54, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[6]", 16'h0B58, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[7]", 16'h0B5C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[8]", 16'h0B60, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[9]", 16'h0B64, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[10]", 16'h0B68, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[11]", 16'h0B6C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[12]", 16'h0B70, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[13]", 16'h0B74, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[14]", 16'h0B78, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MATCH[15]", 16'h0B7C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[0]", 16'h0B80, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[1]", 16'h0B84, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[2]", 16'h0B88, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[3]", 16'h0B8C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[4]", 16'h0B90, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[5]", 16'h0B94, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[6]", 16'h0B98, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[7]", 16'h0B9C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[8]", 16'h0BA0, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[9]", 16'h0BA4, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[10]", 16'h0BA8, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[11]", 16'h0BAC, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[12]", 16'h0BB0, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[13]", 16'h0BB4, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[14]", 16'h0BB8, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"CAP_MASK[15]", 16'h0BBC, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"TRACE_CTRL", 16'h0C00, 32'h00000001, 32'h00000003,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000002, 32'h00000000};
    regs.push_back(d);
    d = '{"TRACE_STATUS", 16'h0C04, 32'h00000000, 32'hFFFFFF71,
         32'hFFFFFF71, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFF71};
    regs.push_back(d);
    d = '{"TRACE_TIMEOUT", 16'h0C08, 32'h00100000, 32'h00FFFFFF,
         32'h00000000, 32'h00FFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"QUEUE_STOP[0]", 16'h0D00, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"QUEUE_STOP[1]", 16'h0D04, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"QUEUE_STOP[2]", 16'h0D08, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLUSH_CTRL", 16'h0D10, 32'h00000000, 32'h8000007F,
         32'h00000000, 32'h0000007F, 32'h00000000, 32'h80000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FLUSH_STATUS", 16'h0D14, 32'h00000000, 32'hFFFF0007,
         32'hFFFF0007, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFF0007};
    regs.push_back(d);
    d = '{"VLAN_CTRL", 16'h0E00, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PARSE_CTRL", 16'h0F00, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"PARSE_DEPTH_COUNT", 16'h0F04, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"PARSE_CKSUM_COUNT", 16'h0F08, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"HASH_SEED", 16'h1000, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"HASH_FIELDS", 16'h1004, 32'h000000FF, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"HASH_CTRL", 16'h1008, 32'h00000000, 32'h00000001,
         32'h00000000, 32'h00000001, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[0]", 16'h1010, 32'h00000000, 32'h0000000F,
         32'h00000000, 32'h0000000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"LAG_MEMBER_DISABLE[1]", 16'h1014, 32'h00000000, 32'h0000000F,
         32'h00000000, 32'h0000000F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_CTRL", 16'h1100, 32'h00000000, 32'h00000003,
         32'h00000000, 32'h00000003, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_STATUS", 16'h1104, 32'h00000000, 32'h00000003,
         32'h00000003, 32'h00000000, 32'h00000000, 32'h00000000, 32'h00000003};
    regs.push_back(d);
    d = '{"ACL_RANGE_SEL", 16'h1108, 32'h00000000, 32'h000000FF,
         32'h00000000, 32'h000000FF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[0]", 16'h1140, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[1]", 16'h1144, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[2]", 16'h1148, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[3]", 16'h114C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[4]", 16'h1150, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[5]", 16'h1154, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[6]", 16'h1158, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_RANGE[7]", 16'h115C, 32'h00000000, 32'hFFFFFFFF,
         32'h00000000, 32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[0]", 16'h1180, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[1]", 16'h1184, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[2]", 16'h1188, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[3]", 16'h118C, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[4]", 16'h1190, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[5]", 16'h1194, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[6]", 16'h1198, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[7]", 16'h119C, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[8]", 16'h11A0, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[9]", 16'h11A4, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[10]", 16'h11A8, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[11]", 16'h11AC, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[12]", 16'h11B0, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[13]", 16'h11B4, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[14]", 16'h11B8, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"ACL_PROFILE[15]", 16'h11BC, 32'h00000000, 32'h00003FFF,
         32'h00000000, 32'h00003FFF, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FAST_CTRL", 16'h1200, 32'h03020008, 32'h03FF001F,
         32'h00000000, 32'h03FF001F, 32'h00000000, 32'h00000000, 32'h00000000};
    regs.push_back(d);
    d = '{"FAST_INDEX", 16'h1204, 32'h00000000, 32'h00FFFFFF,
         32'h00000000, 32'h00FFFFFF, 32'h00000000, 32'h00000000, 32'h00FFFFFF};
    regs.push_back(d);
    d = '{"FAST_STATUS", 16'h1208, 32'h00000000, 32'h0000001C,
         32'h0000001C, 32'h00000000, 32'h00000000, 32'h00000000, 32'h0000001C};
    regs.push_back(d);
    d = '{"FAST_RDATA[0]", 16'h1210, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"FAST_RDATA[1]", 16'h1214, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"FAST_RDATA[2]", 16'h1218, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
    d = '{"FAST_RDATA[3]", 16'h121C, 32'h00000000, 32'hFFFFFFFF,
         32'hFFFFFFFF, 32'h00000000, 32'h00000000, 32'h00000000, 32'hFFFFFFFF};
    regs.push_back(d);
  end
endfunction
