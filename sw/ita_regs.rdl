// Itasca-ESW register map: the single source of the register layout. sw/ita_reg_gen.py
// generates from it the C header (ita_regs.h), the field tables of the register reference
// (doc/register_map.inc) and the register test's table (dv/tests/cases/ita_reg_table.svh).
// 16-bit byte addresses, 32-bit registers on a 32-bit AXI4-Lite slave. Every address not
// described here answers SLVERR with read data zero.
// Parameters: NUM_PORTS is the number of MAC ports of the configuration; the per-port block
// array covers the MAC ports and the CPU port (NUM_PORTS + 1 blocks, the CPU port last).
// The default values describe the Edge-switch configuration; Lab-min is NUM_PORTS = 4 with the
// configuration-register values given in the register reference.
// Access rules common to every register: byte strobes are honoured on every writable register
// (a byte lane whose strobe is low keeps its bits; a write-1-to-clear or go bit in that lane has
// no effect); address bits 1:0 are ignored; writes to read-only registers are ignored and
// answered OKAY.

addrmap ita_regs #(
    longint unsigned NUM_PORTS = 8,
    longint unsigned QUEUES_PER_PORT = 8,
    longint unsigned CORE_BITS = 512,
    longint unsigned BUFFER_BYTES = 1048576,
    longint unsigned MAC_ENTRIES = 16384,
    longint unsigned MAC_CAM_ENTRIES = 32,
    longint unsigned IPV4_PREFIXES = 4096,
    longint unsigned IPV6_PREFIXES = 1024,
    longint unsigned NEXT_HOPS = 4096,
    longint unsigned MCAST_GROUPS = 1024,
    longint unsigned CAPTURE_ENTRIES = 256
) {
    name = "Itasca-ESW";
    desc = "Control registers of the Itasca-ESW switch pipeline.";
    default regwidth = 32;
    default accesswidth = 32;
    default sw = r;
    default hw = na;

    // ----------------------------------------------------------------------------------------
    // Identification and read-only configuration (0x0000 - 0x00FF)
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Identification";
        field { desc = "ASCII \"ITAS\"."; } value[31:0] = 0x49544153;
    } ID @ 0x0000;

    reg {
        name = "Version";
        field { desc = "Major version in bits 31:16, minor in 15:0."; } value[31:0] = 0x00010000;
    } VERSION @ 0x0004;

    reg {
        name = "Ports and core width";
        field { desc = "MAC ports (the CPU port is not counted)."; } ports[7:0] = NUM_PORTS;
        field { desc = "Egress queues per port."; } queues_per_port[15:8] = QUEUES_PER_PORT;
        field { desc = "Core datapath width in bits."; } core_bits[31:16] = CORE_BITS;
    } CFG_PORTS @ 0x0008;

    reg {
        name = "Packet buffer size";
        field { desc = "Packet buffer size in bytes."; } bytes[31:0] = BUFFER_BYTES;
    } CFG_BUFFER @ 0x000C;

    reg {
        name = "MAC table size";
        field { desc = "MAC/VLAN entries in the hashed buckets."; } entries[23:0] = MAC_ENTRIES;
        field { desc = "Overflow CAM entries."; } cam_entries[31:24] = MAC_CAM_ENTRIES;
    } CFG_MAC @ 0x0010;

    reg {
        name = "Route table sizes";
        field { desc = "IPv4 prefixes."; } ipv4[15:0] = IPV4_PREFIXES;
        field { desc = "IPv6 prefixes (up to /64)."; } ipv6[31:16] = IPV6_PREFIXES;
    } CFG_ROUTES @ 0x0014;

    reg {
        name = "Next-hop and multicast table sizes";
        field { desc = "Next-hop entries."; } next_hops[15:0] = NEXT_HOPS;
        field { desc = "Multicast groups."; } groups[31:16] = MCAST_GROUPS;
    } CFG_TABLES @ 0x0018;

    reg {
        name = "Capture buffer size";
        field { desc = "Capture buffer records."; } entries[31:0] = CAPTURE_ENTRIES;
    } CFG_CAPTURE @ 0x001C;

    reg {
        name = "Scratch";
        desc = "Free for software; byte strobes honoured.";
        field { sw = rw; hw = na; desc = "Any value."; } value[31:0] = 0;
    } SCRATCH @ 0x0020;

    // ----------------------------------------------------------------------------------------
    // Interrupts (0x0100 - 0x01FF); the same bit positions in all three registers
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Interrupt status";
        desc = "Reads IRQ_RAW AND IRQ_ENABLE. Writing 1 to a bit clears that bit of IRQ_RAW (whether enabled or not); writing 0 has no effect. o_irq is high while any bit reads 1.";
        default sw = rw;
        default hw = w;
        default onwrite = woclr;
        field { desc = "An indirect table access was not answered within the timeout."; } tbl_timeout[0:0] = 0;
        field { desc = "The exact-match engine could not place an entry (insert or learn)."; } insert_fail[1:1] = 0;
        field { desc = "A frame was dropped for ingress FIFO overflow."; } ingress_overflow[2:2] = 0;
        field { desc = "A frame was dropped for buffer exhaustion (DROP_BUFFER_FULL or DROP_ABORT_EXHAUSTED)."; } buffer_exhausted[3:3] = 0;
        field { desc = "A counter snapshot completed."; } snap_done[4:4] = 0;
        field { desc = "A learn was lost at the exact-match engine's full learn queue."; } learn_lost[5:5] = 0;
        field { desc = "The capture trigger frame was recorded."; } capture_trigger[6:6] = 0;
        field { desc = "Capture recording stopped: buffer full, or the frames after the trigger recorded in ring mode."; } capture_done[7:7] = 0;
        field { desc = "A packet-trace record was written."; } trace_done[8:8] = 0;
        field { desc = "A queue's stop-and-flush command completed (FLUSH_STATUS)."; } queue_flush[10:10] = 0;
    } IRQ_STATUS @ 0x0100;

    reg {
        name = "Interrupt enable";
        desc = "1 enables the source onto o_irq.";
        default sw = rw;
        default hw = r;
        field { desc = "An indirect table access was not answered within the timeout."; } tbl_timeout[0:0] = 0;
        field { desc = "The exact-match engine could not place an entry (insert or learn)."; } insert_fail[1:1] = 0;
        field { desc = "A frame was dropped for ingress FIFO overflow."; } ingress_overflow[2:2] = 0;
        field { desc = "A frame was dropped for buffer exhaustion (DROP_BUFFER_FULL or DROP_ABORT_EXHAUSTED)."; } buffer_exhausted[3:3] = 0;
        field { desc = "A counter snapshot completed."; } snap_done[4:4] = 0;
        field { desc = "A learn was lost at the exact-match engine's full learn queue."; } learn_lost[5:5] = 0;
        field { desc = "The capture trigger frame was recorded."; } capture_trigger[6:6] = 0;
        field { desc = "Capture recording stopped: buffer full, or the frames after the trigger recorded in ring mode."; } capture_done[7:7] = 0;
        field { desc = "A packet-trace record was written."; } trace_done[8:8] = 0;
        field { desc = "A queue's stop-and-flush command completed (FLUSH_STATUS)."; } queue_flush[10:10] = 0;
    } IRQ_ENABLE @ 0x0104;

    reg {
        name = "Interrupt raw status";
        desc = "Pending events, set by the source whether enabled or not; cleared through IRQ_STATUS. An event in the cycle of a clear leaves its bit set.";
        default sw = r;
        default hw = w;
        field { desc = "An indirect table access was not answered within the timeout."; } tbl_timeout[0:0] = 0;
        field { desc = "The exact-match engine could not place an entry (insert or learn)."; } insert_fail[1:1] = 0;
        field { desc = "A frame was dropped for ingress FIFO overflow."; } ingress_overflow[2:2] = 0;
        field { desc = "A frame was dropped for buffer exhaustion (DROP_BUFFER_FULL or DROP_ABORT_EXHAUSTED)."; } buffer_exhausted[3:3] = 0;
        field { desc = "A counter snapshot completed."; } snap_done[4:4] = 0;
        field { desc = "A learn was lost at the exact-match engine's full learn queue."; } learn_lost[5:5] = 0;
        field { desc = "The capture trigger frame was recorded."; } capture_trigger[6:6] = 0;
        field { desc = "Capture recording stopped: buffer full, or the frames after the trigger recorded in ring mode."; } capture_done[7:7] = 0;
        field { desc = "A packet-trace record was written."; } trace_done[8:8] = 0;
        field { desc = "A queue's stop-and-flush command completed (FLUSH_STATUS)."; } queue_flush[10:10] = 0;
    } IRQ_RAW @ 0x0108;

    // ----------------------------------------------------------------------------------------
    // Global control (0x0200 - 0x02FF)
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Destination-miss policy";
        field {
            sw = rw; hw = r;
            desc = "0 trap to the CPU port, 1 drop, 2 flood (reserved), 3 reserved.";
        } policy[1:0] = 0;
    } MISS_POLICY @ 0x0200;

    reg {
        name = "Free cells";
        field {
            hw = w;
            desc = "Cells on the buffer manager's free lists (both banks), registered every core cycle; all cells after reset.";
        } cells[14:0] = BUFFER_BYTES / 64;
    } FREE_CELLS @ 0x0204;

    // Admission of the queue manager (dynamic per-queue thresholds, limits in cells).
    reg {
        name = "Admission global limit";
        field {
            sw = rw; hw = r;
            desc = "Cells all queues together may hold (a copy counts its cells in its queue); reset: all cells.";
        } cells[14:0] = BUFFER_BYTES / 64;
    } ADM_GLOBAL_LIMIT @ 0x0208;

    reg {
        name = "Admission trap limit";
        field {
            sw = rw; hw = r;
            desc = "Cells the CPU port's queues may hold; reset: all cells.";
        } cells[14:0] = BUFFER_BYTES / 64;
    } ADM_TRAP_LIMIT @ 0x020C;

    reg {
        name = "Admission used cells";
        field { hw = w; desc = "Cells held by all queues."; } cells[17:0] = 0;
    } ADM_USED_CELLS @ 0x0210;

    reg {
        name = "Admission trap cells";
        field { hw = w; desc = "Cells held by the CPU port's queues."; } cells[17:0] = 0;
    } ADM_TRAP_CELLS @ 0x0214;

    reg adm_port_limit_r {
        name = "Admission port limit";
        field {
            sw = rw; hw = r;
            desc = "Cells the queues of one MAC port may hold; reset: all cells.";
        } cells[14:0] = BUFFER_BYTES / 64;
    };
    adm_port_limit_r ADM_PORT_LIMIT[NUM_PORTS] @ 0x0220 += 0x4;

    reg adm_queue_r {
        name = "Admission queue parameters";
        field {
            sw = rw; hw = r;
            desc = "Alpha code of queue index k of every port: alpha = 2 ** (code - 6) for 0 to 9; 10 to 15 no dynamic threshold.";
        } alpha[3:0] = 15;
        field {
            sw = rw; hw = r;
            desc = "Guaranteed cells of queue index k of every port.";
        } min_cells[30:16] = 0;
    };
    adm_queue_r ADM_QUEUE[QUEUES_PER_PORT] @ 0x0240 += 0x4;

    // ----------------------------------------------------------------------------------------
    // Learning and aging (0x0300 - 0x03FF)
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Aging control";
        field { sw = rw; hw = r; desc = "The aging timer runs and requests a sweep every AGE_TIME; 0 holds it at zero (a sweep in progress completes)."; } enable[0:0] = 0;
    } AGE_CTRL @ 0x0300;

    reg {
        name = "Age time";
        field { sw = rw; hw = r; desc = "Age period in units of 1024 core cycles (1.6384 us at 625 MHz); reset 300 s; 0 acts as 1."; } units[31:0] = 183105;
    } AGE_TIME @ 0x0304;

    reg {
        name = "Aging status";
        field { sw = r; hw = w; desc = "A sweep is in progress."; } busy[0:0] = 0;
    } AGE_STATUS @ 0x0308;

    reg learn_counter_r {
        name = "Learn or age event counter";
        field { sw = r; hw = w; desc = "Events since reset, wrapping."; } count[31:0] = 0;
    };

    learn_counter_r LEARN_NEW @ 0x0310;
    LEARN_NEW->desc = "Entries created by learning.";
    learn_counter_r LEARN_MOVES @ 0x0314;
    LEARN_MOVES->desc = "Station moves learned.";
    learn_counter_r LEARN_FILTERED @ 0x0318;
    LEARN_FILTERED->desc = "Learns discarded by the duplicate filter.";
    learn_counter_r LEARN_LOST_QUEUE @ 0x031C;
    LEARN_LOST_QUEUE->desc = "Learns lost at the full learn queue.";
    learn_counter_r LEARN_LOST_LIMIT @ 0x0320;
    LEARN_LOST_LIMIT->desc = "Learns refused by the port's learn limit.";
    learn_counter_r LEARN_LOST_FULL @ 0x0324;
    LEARN_LOST_FULL->desc = "Learns that found no room in the table.";
    learn_counter_r AGE_DELETED @ 0x0328;
    AGE_DELETED->desc = "Entries deleted by the aging sweeper.";
    learn_counter_r AGE_SWEEPS @ 0x032C;
    AGE_SWEEPS->desc = "Sweeps completed.";

    // ----------------------------------------------------------------------------------------
    // Per-port configuration (0x0400 - 0x04FF), one block per 0x10 bytes, CPU port last
    // ----------------------------------------------------------------------------------------

    regfile port_r {
        name = "Port";
        reg {
            name = "Port control";
            field { sw = rw; hw = r; desc = "Ingress and egress enabled."; } enable[0:0] = 1;
            field { sw = rw; hw = r; desc = "Hardware learning of source addresses."; }
                learn_enable[1:1] = 0;
            field { sw = rw; hw = r; desc = "Trap a frame whose source address is in the MAC table on another port (TRAP_STATION_MOVE)."; }
                move_trap[2:2] = 0;
        } PORT_CTRL @ 0x0;
        reg {
            name = "Port default VLAN";
            field { sw = rw; hw = r; desc = "VID given to untagged frames."; }
                default_vid[11:0] = 1;
        } PORT_VLAN @ 0x4;
        reg {
            name = "Port learn limit";
            field { sw = rw; hw = r; desc = "Learning adds no entry of the port while it holds this many valid non-static entries."; }
                limit[15:0] = 0xFFFF;
            field { sw = r; hw = w; desc = "Valid non-static entries of the port in the MAC table."; }
                learned[31:16] = 0;
        } PORT_LEARN_LIMIT @ 0x8;
    };

    port_r PORT[NUM_PORTS + 1] @ 0x0400 += 0x10;

    // ----------------------------------------------------------------------------------------
    // Routing (0x0500 - 0x05FF): router MACs per port (CPU port last), L3 controls
    // ----------------------------------------------------------------------------------------

    regfile router_mac_r {
        name = "Router MAC";
        reg {
            name = "Router MAC, low word";
            field { sw = rw; hw = r; desc = "Bits 31:0 of the port's router MAC."; } mac_lo[31:0] = 0;
        } ROUTER_MAC_LO @ 0x0;
        reg {
            name = "Router MAC, high word";
            field { sw = rw; hw = r; desc = "Bits 47:32 of the port's router MAC."; } mac_hi[15:0] = 0;
        } ROUTER_MAC_HI @ 0x4;
    };

    router_mac_r ROUTER_MAC[NUM_PORTS + 1] @ 0x0500 += 0x8;

    reg {
        name = "L3 control";
        desc = "Routing enables and controls of the action resolver; every bit resets to 0, so the block bridges until software enables routing.";
        field { sw = rw; hw = r; desc = "Route IPv4 frames sent to a router MAC."; } v4_enable[0:0] = 0;
        field { sw = rw; hw = r; desc = "Route IPv6 frames sent to a router MAC."; } v6_enable[1:1] = 0;
        field { sw = rw; hw = r; desc = "Trap routed IPv4 frames with options (TRAP_IP_OPTIONS)."; }
            trap_ipv4_options[2:2] = 0;
        field { sw = rw; hw = r; desc = "Trap routed frames to ROUTER_IPV4 (TRAP_ROUTER_IP)."; }
            trap_router_ipv4[3:3] = 0;
        field { sw = rw; hw = r; desc = "Trap routed frames to ROUTER_IPV6 (TRAP_ROUTER_IP)."; }
            trap_router_ipv6[4:4] = 0;
        field { sw = rw; hw = r; desc = "A route miss traps (TRAP_NO_ROUTE); 0 drops (DROP_NO_ROUTE)."; }
            miss_trap[5:5] = 0;
    } L3_CTRL @ 0x0580;

    reg {
        name = "Router IPv4 address";
        field { sw = rw; hw = r; desc = "The router's IPv4 address, bit 31 the first address bit."; }
            addr[31:0] = 0;
    } ROUTER_IPV4 @ 0x0584;

    reg {
        name = "Router IPv6 address";
        desc = "Word n holds bits 32n+31:32n of the router's IPv6 address (word 3 the first address bits).";
        field { sw = rw; hw = r; desc = "32 bits of the address."; } addr[31:0] = 0;
    } ROUTER_IPV6[4] @ 0x0590 += 0x4;

    reg {
        name = "L3 status";
        desc = "The clear sweeps after reset have finished; software waits for all three bits before its first route or next-hop access.";
        field { sw = r; hw = w; desc = "IPv4 route table ready."; } v4_ready[0:0];
        field { sw = r; hw = w; desc = "IPv6 route table ready."; } v6_ready[1:1];
        field { sw = r; hw = w; desc = "Next-hop table ready."; } nh_ready[2:2];
    } L3_STATUS @ 0x05A0;

    // ----------------------------------------------------------------------------------------
    // Egress scheduler (0x0600 - 0x06FF); per-queue, per-port and per-group settings are in
    // the indirect table TBL_SCHED
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Scheduler time base";
        field {
            sw = rw; hw = r;
            desc = "Core cycles between two refills of every token bucket; values below 8 act as 8. A bucket's rate field is its refill per period in units of 2^-13 byte.";
        } period[9:0] = 128;
    } SCHED_TIMEBASE @ 0x0600;

    reg {
        name = "Scheduler charged overhead";
        field {
            sw = rw; hw = r;
            desc = "Bytes added to a dequeued frame's length for the token buckets (FCS 4, preamble 8, inter-frame gap 12).";
        } shaper[7:0] = 24;
        field {
            sw = rw; hw = r;
            desc = "Bytes added to a dequeued frame's length for the DWRR deficits.";
        } dwrr[15:8] = 0;
    } SCHED_OVERHEAD @ 0x0604;

    reg {
        name = "Scheduler DWRR quantum";
        field {
            sw = rw; hw = r;
            desc = "A DWRR queue's quantum is its weight shifted left by this amount (bytes).";
        } shift[2:0] = 6;
    } SCHED_QUANTUM @ 0x0608;

    // ----------------------------------------------------------------------------------------
    // Multicast, flooding and mirroring (0x0700 - 0x07FF); groups and replication lists are the
    // indirect tables TBL_MCAST and TBL_MCAST_LIST
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Flood control";
        desc = "Where broadcast and unknown-destination frames are flooded (ita_flood_mode_e).";
        field {
            sw = rw; hw = r;
            desc = "0 every enabled MAC port but the ingress port; 1 the ingress port's FLOOD_GROUP when enabled, else as 0; 2 group VID mod the number of groups; 3 as 0.";
        } mode[1:0] = 0;
        field {
            sw = rw; hw = r;
            desc = "A broadcast frame that misses the MAC table floods whatever the miss policy; 0: it follows MISS_POLICY.";
        } bcast_flood[4:4] = 0;
    } FLOOD_CTRL @ 0x0700;

    reg {
        name = "Mirror control";
        desc = "The one mirror destination of ingress mirroring and of the mirror action of MAC entries.";
        field { sw = rw; hw = r; desc = "Mirror destination port (a MAC port or the CPU port)."; } port[3:0] = 0;
        field { sw = rw; hw = r; desc = "Queue of the mirror copies in that port (low bits used)."; } queue[6:4] = 0;
        field { sw = rw; hw = r; desc = "Mirroring enabled."; } enable[8:8] = 0;
    } MIRROR_CTRL @ 0x0704;

    reg {
        name = "Ingress mirroring";
        field {
            sw = rw; hw = r;
            desc = "Bit p mirrors the forwarded frames received on port p (the CPU port last).";
        } ports[NUM_PORTS:0] = 0;
    } MIRROR_INGRESS @ 0x0708;

    reg {
        name = "Multicast status";
        field {
            sw = r; hw = w;
            desc = "The clear sweep of the group and list tables after reset has finished.";
        } ready[0:0];
    } MCAST_STATUS @ 0x070C;

    reg {
        name = "Multicast table sizes";
        field { desc = "Replication-list nodes (TBL_MCAST_LIST entries)."; }
            list_nodes[15:0] = (4 * MCAST_GROUPS > 64) ? 4 * MCAST_GROUPS : 64;
        field { desc = "Most nodes of one group (one per port, CPU port included)."; }
            max_nodes[19:16] = NUM_PORTS + 1;
    } MCAST_INFO @ 0x0710;

    reg {
        name = "Flood group";
        desc = "Flood group of ingress port p, used with FLOOD_CTRL.mode 1.";
        field { sw = rw; hw = r; desc = "Group index."; } group[9:0] = 0;
        field { sw = rw; hw = r; desc = "Flood through the group; 0: flood every enabled MAC port but the ingress port."; }
            enable[16:16] = 0;
    } FLOOD_GROUP[NUM_PORTS + 1] @ 0x0740 += 0x4;

    // ----------------------------------------------------------------------------------------
    // Packet editor (0x0A00 - 0x0AFF); the edits of a routed or replicated copy are fields of
    // its next-hop entry (TBL_NEXTHOP)
    // ----------------------------------------------------------------------------------------

    reg edit_port_r {
        name = "Packet editor port settings";
        desc = "Egress editing of port p (the CPU port last).";
        field {
            sw = rw; hw = r;
            desc = "Send the port's default VLAN (PORT_VLAN.default_vid) untagged: the outer tag of a frame leaving the port is removed when its VID equals the default VID (after the next hop's VLAN operation, unless that was a pop).";
        } untag_default[0:0] = 0;
    };
    edit_port_r EDIT_PORT[NUM_PORTS + 1] @ 0x0A00 += 0x4;

    // ----------------------------------------------------------------------------------------
    // Indirect table access (0x0800 - 0x08FF)
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Table command";
        desc = "A write with go set (byte lane 3 strobed) starts one access with TBL_INDEX and TBL_WDATA0..3 and is answered on the bus only when the access has completed: OKAY on TBL_OK, TBL_ERR_MISS and TBL_ERR_FULL, SLVERR on a timeout, a range or an operation error. A write with go set while an access is busy is ignored and answered SLVERR.";
        field { sw = rw; hw = r; desc = "Table (ita_table_e)."; } table_id[4:0] = 0;
        field { sw = rw; hw = r; desc = "Operation (ita_tbl_op_e): 0 read, 1 write, 2 insert, 3 delete, 4 search."; }
            op[10:8] = 0;
        field { sw = rw; hw = r; singlepulse; desc = "Write 1 to start; reads 0."; } go[31:31] = 0;
    } TBL_CMD @ 0x0800;

    reg {
        name = "Table index";
        field { sw = rw; hw = r; desc = "Entry index (table-specific layout)."; } index[23:0] = 0;
    } TBL_INDEX @ 0x0804;

    reg {
        name = "Table write data";
        field { sw = rw; hw = r; desc = "32 bits of the entry or key to write; word n holds bits 32n+31:32n."; }
            value[31:0] = 0;
    } TBL_WDATA[4] @ 0x0810 += 4;

    reg {
        name = "Table read data";
        field { hw = w; desc = "32 bits of the entry read by the last access; word n holds bits 32n+31:32n."; }
            value[31:0] = 0;
    } TBL_RDATA[4] @ 0x0820 += 4;

    reg {
        name = "Table status";
        field { hw = w; desc = "An access is in progress."; } busy[0:0] = 0;
        field { hw = w; desc = "An access completed since the last go."; } done[1:1] = 0;
        field { hw = w; desc = "Status of the last access (ita_tbl_status_e): 0 OK, 1 range, 2 full, 3 miss, 4 operation, 5 timeout, 6 busy (a snapshot read while a snapshot is taken)."; }
            status[4:2] = 0;
    } TBL_STATUS @ 0x0830;

    reg {
        name = "Table result index";
        field { hw = w; desc = "Index answered by the last access (the index used by an insert or found by a search)."; }
            index[23:0] = 0;
    } TBL_RESULT_INDEX @ 0x0834;

    // ----------------------------------------------------------------------------------------
    // Counter snapshot (0x0900 - 0x09FF)
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Counter snapshot control";
        field { sw = rw; hw = r; singlepulse; desc = "Write 1 to take a snapshot of every counter and histogram bin; refused while busy (the write answers SLVERR); reads 0."; }
            go[0:0] = 0;
        field { sw = rw; hw = r; desc = "Restart the live counters from zero at the snapshot point."; }
            clear[1:1] = 0;
        field { hw = w; desc = "A snapshot is being copied."; } busy[8:8] = 0;
    } SNAP_CTRL @ 0x0900;

    // ----------------------------------------------------------------------------------------
    // Queue stop and flush (0x0D00 - 0x0DFF)
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Queue stop";
        desc = "Bit b of word n stops queue 32n + b (port * queues per port + queue; the CPU port's queues last): the egress scheduler no longer sees the queue non-empty and no longer dequeues it; enqueues continue. Bits past the configuration's queues are storage only. A stopped queue's pointers are writable through TBL_QUEUE and it can be flushed (FLUSH_CTRL).";
        field { sw = rw; hw = r; desc = "Stop bits."; } stop[31:0] = 0;
    } QUEUE_STOP[3] @ 0x0D00 += 4;

    reg {
        name = "Queue flush control";
        desc = "A write with go set (byte lane 3 strobed) flushes the stopped queue named by queue: every entry the queue holds when the command starts (after eight core cycles that let dequeues already requested finish) is dequeued and released, its cells returned through the buffer manager's release path, and counted as a drop with reason DROP_QUEUE_FLUSH; entries enqueued later stay. A queue that is not stopped is refused (FLUSH_STATUS.refused). A go while a flush is busy is ignored. Completion sets FLUSH_STATUS.done and IRQ_RAW.queue_flush.";
        field { sw = rw; hw = r; desc = "Queue index."; } queue[6:0] = 0;
        field { sw = rw; hw = r; singlepulse; desc = "Write 1 to start; reads 0."; } go[31:31] = 0;
    } FLUSH_CTRL @ 0x0D10;

    reg {
        name = "Queue flush status";
        field { hw = w; desc = "A flush is running."; } busy[0:0] = 0;
        field { hw = w; desc = "The last command completed (cleared by the next go)."; } done[1:1] = 0;
        field { hw = w; desc = "The last command was refused: the queue was not stopped."; } refused[2:2] = 0;
        field { hw = w; desc = "Entries the last command released."; } packets[31:16] = 0;
    } FLUSH_STATUS @ 0x0D14;

    // ----------------------------------------------------------------------------------------
    // Observability: counter freeze, histogram, capture, tracer (0x0B00 - 0x0CFF)
    // ----------------------------------------------------------------------------------------

    reg {
        name = "Counter freeze";
        desc = "While frozen no counter, histogram bin or watermark takes an event; all stop at one cycle boundary.";
        field { hw = w; desc = "The counters are frozen (by the capture trigger or by software)."; } frozen[0:0] = 0;
        field { sw = rw; hw = r; singlepulse; desc = "Write 1 to release the freeze; reads 0."; } release[1:1] = 0;
        field { sw = rw; hw = r; singlepulse; desc = "Write 1 to freeze the counters now; reads 0."; } freeze[2:2] = 0;
    } FREEZE @ 0x0B00;

    reg {
        name = "Latency histogram bin edges";
        desc = "Bin 0: delay below base; bin k (1 to 6): base + (k-1) * 2^shift up to base + k * 2^shift; bin 7: the rest. Delays in core cycles.";
        field { sw = rw; hw = r; desc = "Base B in core cycles."; } base[23:0] = 64;
        field { sw = rw; hw = r; desc = "Bin width 2^shift; values above 23 act as 23."; } shift[28:24] = 6;
    } HIST_CFG @ 0x0B04;

    reg {
        name = "Capture control";
        field { sw = rw; hw = r; singlepulse; desc = "Write 1 to empty the buffer and start recording; reads 0."; } arm[0:0] = 0;
        field { sw = rw; hw = r; singlepulse; desc = "Write 1 to stop recording; reads 0."; } stop[1:1] = 0;
        field { sw = rw; hw = r; desc = "0: record every matching frame until full; 1: ring of every frame, stopping CAP_POST frames after the trigger."; } mode[4:4] = 0;
        field { sw = rw; hw = r; desc = "The trigger freezes the counters."; } freeze[5:5] = 0;
        field { sw = rw; hw = r; desc = "The trigger frame is traced."; } trace[6:6] = 0;
    } CAP_CTRL @ 0x0B10;

    reg {
        name = "Capture frames after the trigger";
        field { sw = rw; hw = r; desc = "Ring mode: frames recorded after the trigger (at most CAP_ENTRIES - 1)."; } post[8:0] = 0;
    } CAP_POST @ 0x0B14;

    reg {
        name = "Capture status";
        default hw = w;
        field { desc = "Recording."; } running[0:0] = 0;
        field { desc = "The trigger frame has been recorded."; } triggered[1:1] = 0;
        field { desc = "Recording stopped (full, post-trigger frames recorded, or stop)."; } done[2:2] = 0;
        field { desc = "Ring mode: the write index has wrapped (entries were overwritten)."; } wrapped[3:3] = 0;
        field { desc = "Records held, 0 to CAP_ENTRIES."; } count[25:16] = 0;
    } CAP_STATUS @ 0x0B18;

    reg {
        name = "Capture indices";
        default hw = w;
        field { desc = "Next entry written (the oldest record once wrapped)."; } wr_index[8:0] = 0;
        field { desc = "Entry of the trigger frame."; } trigger_index[24:16] = 0;
    } CAP_INDEX @ 0x0B1C;

    reg {
        name = "Capture matching frames";
        field { hw = w; desc = "Frames that matched the trigger key since arm, while recording; wraps."; } count[31:0] = 0;
    } CAP_MATCHES @ 0x0B20;

    reg {
        name = "Capture trigger match value";
        field { sw = rw; hw = r; desc = "Trigger key bits 32i+31:32i (layout in the observability chapter)."; } value[31:0] = 0;
    } CAP_MATCH[16] @ 0x0B40 += 4;

    reg {
        name = "Capture trigger mask";
        field { sw = rw; hw = r; desc = "1: the key bit must equal CAP_MATCH; 0: ignored."; } value[31:0] = 0;
    } CAP_MASK[16] @ 0x0B80 += 4;

    reg {
        name = "Tracer control";
        field { sw = rw; hw = r; desc = "Trace frames injected with the trace bit."; } enable[0:0] = 1;
        field { sw = rw; hw = r; singlepulse; desc = "Write 1 to forget the records and the trace in progress and zero the counts; reads 0."; } clear[1:1] = 0;
    } TRACE_CTRL @ 0x0C00;

    reg {
        name = "Tracer status";
        default hw = w;
        field { desc = "A trace is in progress or being written."; } busy[0:0] = 0;
        field { desc = "Records held, 0 to 4."; } held[6:4] = 0;
        field { desc = "Traces completed, modulo 256; trace n is record n mod 4."; } done_count[15:8] = 0;
        field { desc = "Traced frames not followed (a trace was in progress); saturating."; } missed[31:16] = 0;
    } TRACE_STATUS @ 0x0C04;

    reg {
        name = "Tracer timeout";
        field { sw = rw; hw = r; desc = "Core cycles a trace waits for the dequeue after its decision and stored record."; } cycles[23:0] = 0x100000;
    } TRACE_TIMEOUT @ 0x0C08;
};


// --------------------------------------------------------------------------------------------
// Table data layouts: the TBL_WDATA0..3 / TBL_RDATA0..3 words of the indirect table access,
// one regfile per table entry, word n at offset 4n (word n holds entry bits 32n+31:32n). Not
// registers of the AXI4-Lite map: ita_reg_gen.py exports them into the C header (ITA_TABLES__*
// macros) and the register reference, and leaves them out of the register test's table.
// --------------------------------------------------------------------------------------------

addrmap ita_tables {
    name = "Itasca-ESW table data layouts";
    desc = "Entry layouts of the indirect table access (TBL_WDATA and TBL_RDATA words).";
    default regwidth = 32;
    default accesswidth = 32;
    default sw = rw;
    default hw = na;

    regfile {
        name = "TBL_PORT_CFG entry";
        desc = "One port's configuration (ita_port_cfg_t), index the port (CPU port last).";
        reg {
            name = "Word 0";
            field { desc = "Hardware learning of source addresses (PORT_CTRL.learn_enable)."; } learn_enable[0:0] = 0;
            field { desc = "VID given to untagged frames (PORT_VLAN.default_vid)."; } default_vid[12:1] = 0;
            field { desc = "Ingress and egress enabled (PORT_CTRL.enable)."; } enable[13:13] = 0;
            field { desc = "Station-move trap (PORT_CTRL.move_trap)."; } move_trap[14:14] = 0;
            field { desc = "Learn limit (PORT_LEARN_LIMIT.limit)."; } learn_limit[30:15] = 0;
        } W0 @ 0x0;
    } PORT_CFG @ 0x000;

    regfile {
        name = "TBL_MAC entry";
        desc = "One MAC/VLAN entry (ita_mac_entry_t); INSERT, DELETE and SEARCH take the key (VID and MAC) in the same positions.";
        reg {
            name = "Word 0";
            field { desc = "Destination port (the CPU port is NUM_PORTS)."; } port[3:0] = 0;
            field { desc = "MAC address bits 27:0 (entry bits 31:4)."; } mac_lo[31:4] = 0;
        } W0 @ 0x0;
        reg {
            name = "Word 1";
            field { desc = "MAC address bits 47:28 (entry bits 51:32)."; } mac_hi[19:0] = 0;
            field { desc = "VID (entry bits 63:52)."; } vid[31:20] = 0;
        } W1 @ 0x4;
        reg {
            name = "Word 2";
            field { desc = "Static: never aged, never moved by learning (entry bit 64)."; } is_static[0:0] = 0;
            field { desc = "Valid (entry bit 65; ignored by INSERT)."; } valid[1:1] = 0;
            field { desc = "The entry names a multicast group instead of a port (entry bit 66)."; } mcast[2:2] = 0;
            field { desc = "Destination group with mcast (entry bits 76:67)."; } group[12:3] = 0;
            field { desc = "Mirror the frames forwarded by this entry (entry bit 77)."; } mirror[13:13] = 0;
        } W2 @ 0x8;
    } MAC @ 0x010;

    regfile {
        name = "TBL_MAC_HIT entry";
        desc = "The hit bit of a MAC entry, same index as TBL_MAC; a read clears it.";
        reg {
            name = "Word 0";
            field { desc = "The entry was hit since the last read or age step."; } hit[0:0] = 0;
        } W0 @ 0x0;
    } MAC_HIT @ 0x020;

    regfile {
        name = "TBL_QUEUE state";
        desc = "Queue state, index qid (read only; the pointer view at 256 + qid is described in the queue manager chapter).";
        reg {
            name = "Word 0";
            field { desc = "Head entry (entry bits 15:0)."; } head[15:0] = 0;
            field { desc = "Tail entry (entry bits 31:16)."; } tail[31:16] = 0;
        } W0 @ 0x0;
        reg {
            name = "Word 1";
            field { desc = "Bytes queued (entry bits 63:32)."; } bytes[31:0] = 0;
        } W1 @ 0x4;
        reg {
            name = "Word 2";
            field { desc = "Packets queued (entry bits 79:64)."; } packets[15:0] = 0;
            field { desc = "Cells queued, bits 15:0 (entry bits 95:80)."; } cells_lo[31:16] = 0;
        } W2 @ 0x8;
        reg {
            name = "Word 3";
            field { desc = "Cells queued, bits 19:16 (entry bits 99:96)."; } cells_hi[3:0] = 0;
            field { desc = "Second entry (entry bits 115:100)."; } second[19:4] = 0;
            field { desc = "The second entry is meaningful (entry bit 116)."; } nxt_ok[20:20] = 0;
        } W3 @ 0xC;
    } QUEUE @ 0x030;
};
