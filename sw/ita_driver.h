/*
 * ita_driver.h: small driver for the Itasca-ESW control registers.
 *
 * Register accesses go through two function pointers supplied by the caller (a bus access on
 * hardware, DPI-C accessors in a testbench). Each returns 0 for an OKAY response and non-zero
 * for SLVERR. Register addresses and fields come from ita_regs.h, which is generated from
 * ita_regs.rdl, and so do the entry layouts of every table it reads or writes (the
 * ITA_TABLES__* macros); table index layouts are the chapters' and are defined in the driver.
 * The driver covers the indirect table access (with MAC table insert, delete,
 * search, read and write by index), the counter snapshot and 64-bit counter reads, and the
 * interrupt service (read the pending status, clear it), and the ternary ACL's rules and hit
 * counters.
 */
#ifndef ITA_DRIVER_H
#define ITA_DRIVER_H

#include <stdint.h>

#include "ita_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Bus accessors: byte address, 0 on OKAY, non-zero on SLVERR. */
typedef int (*ita_reg_read_fn)(void *ctx, uint16_t addr, uint32_t *data);
typedef int (*ita_reg_write_fn)(void *ctx, uint16_t addr, uint32_t data);
/* Optional: n reads of the byte addresses addr[0..n-1], issued back to back with several in
 * flight (the slave answers them in order); 0 when every one answered OKAY. data[i] is zero
 * for a read answered SLVERR. */
typedef int (*ita_reg_read_many_fn)(void *ctx, const uint16_t *addr, unsigned n,
                                    uint32_t *data);

typedef struct {
    ita_reg_read_fn read;
    ita_reg_write_fn write;
    ita_reg_read_many_fn read_many; /* NULL: the driver reads one word at a time */
    void *ctx;
    uint32_t num_ports;        /* MAC ports, from CFG_PORTS (set by ita_init) */
    uint32_t queues_per_port;  /* from CFG_PORTS (set by ita_init) */
} ita_dev_t;

/* Driver return codes. */
enum {
    ITA_OK = 0,
    ITA_ERR_BUS = -1,      /* a plain register access answered SLVERR */
    ITA_ERR_ID = -2,       /* ID register does not identify the block */
    ITA_ERR_REFUSED = -3,  /* a command was refused (a flush of a queue not stopped) */
    ITA_ERR_BUSY = -4,     /* a snapshot did not complete within the allowed polls, or a
                            * table access was refused because another one is busy */
    ITA_ERR_ARG = -5,      /* an argument is out of range */
    /* A table access ended with a status other than TBL_OK: ITA_ERR_TBL_BASE - status, one
     * code per table status of the register reference ("Indirect table access"). */
    ITA_ERR_TBL_BASE = -10,
    ITA_ERR_TBL_RANGE = -11,   /* TBL_ERR_RANGE (SLVERR) */
    ITA_ERR_TBL_FULL = -12,    /* TBL_ERR_FULL */
    ITA_ERR_TBL_MISS = -13,    /* TBL_ERR_MISS */
    ITA_ERR_TBL_OP = -14,      /* TBL_ERR_OP (SLVERR) */
    ITA_ERR_TBL_TIMEOUT = -15, /* TBL_ERR_TIMEOUT (SLVERR after the owner's timeout) */
    ITA_ERR_TBL_BUSY = -16,    /* TBL_ERR_BUSY (SLVERR: a snapshot read while one is taken) */
    ITA_ERR_TBL_UNDEFINED = -17 /* the undefined status code 7 */
};

/* The snapshot window (register reference, "Snapshot window"): counter i of the last snapshot
 * at ITA_SNAP_WINDOW_BASE + 8 i, bits 31:0 first, for i below ITA_SNAP_WINDOW_COUNTERS. */
#define ITA_SNAP_WINDOW_BASE 0x8000u
#define ITA_SNAP_WINDOW_COUNTERS 0xC00u

/* The name of a driver return code ("OK", "SLVERR", "TBL_ERR_TIMEOUT", ...). */
const char *ita_strerror(int rc);

/* Tables (the package's ita_table_e). Read-only, and stay so (register reference, "Table data
 * layouts"): ITA_TBL_CAPTURE and ITA_TBL_TRACE (records of what the block saw and decided),
 * ITA_TBL_SNAPSHOT (the counters at the snapshot point), ITA_TBL_WATERMARK (a read is its
 * clear). ITA_TBL_FREE_LIST: its entries and status words are read only; a cell goes back
 * onto its list by ita_free_list_return. */
typedef enum {
    ITA_TBL_PORT_CFG = 0,
    ITA_TBL_MAC = 1,
    ITA_TBL_MAC_HIT = 2,
    ITA_TBL_BUFFER_CELL = 3,
    ITA_TBL_CELL_LINK = 4,
    ITA_TBL_FREE_LIST = 5,
    ITA_TBL_QUEUE = 6,
    ITA_TBL_DESC = 7,
    ITA_TBL_COUNTER = 8,
    ITA_TBL_SNAPSHOT = 9,
    ITA_TBL_ROUTE_V4 = 10,
    ITA_TBL_ROUTE_V6 = 11,
    ITA_TBL_NEXTHOP = 12,
    ITA_TBL_MCAST = 13,
    ITA_TBL_CAPTURE = 14,
    ITA_TBL_TRACE = 15,
    ITA_TBL_SCHED = 16,
    ITA_TBL_MCAST_LIST = 17,
    ITA_TBL_WATERMARK = 18,
    ITA_TBL_HIST = 19,
    ITA_TBL_VLAN = 20,
    ITA_TBL_ACL_RULE = 21,
    ITA_TBL_ACL_COUNTER = 22,
    ITA_TBL_ECMP_GROUP = 23,
    ITA_TBL_ECMP_BUCKET = 24,
    ITA_TBL_LAG_GROUP = 25,
    ITA_TBL_LAG_BUCKET = 26
} ita_table_t;

/* Table operations (the package's ita_tbl_op_e). */
typedef enum {
    ITA_OP_READ = 0,
    ITA_OP_WRITE = 1,
    ITA_OP_INSERT = 2,
    ITA_OP_DELETE = 3,
    ITA_OP_SEARCH = 4
} ita_tbl_op_t;

/* Table-access status (the package's ita_tbl_status_e), as read from TBL_STATUS. */
typedef enum {
    ITA_TBL_OK = 0,
    ITA_TBL_ERR_RANGE = 1,
    ITA_TBL_ERR_FULL = 2,
    ITA_TBL_ERR_MISS = 3,
    ITA_TBL_ERR_OP = 4,
    ITA_TBL_ERR_TIMEOUT = 5,
    ITA_TBL_ERR_BUSY = 6      /* a snapshot read while a snapshot is taken; an ACL update runs */
} ita_tbl_status_t;

/* Interrupt sources: bits of IRQ_STATUS, IRQ_ENABLE and IRQ_RAW, from the register
 * description. */
#define ITA_IRQ_TBL_TIMEOUT ITA_REGS__IRQ_STATUS__TBL_TIMEOUT_bm
#define ITA_IRQ_INSERT_FAIL ITA_REGS__IRQ_STATUS__INSERT_FAIL_bm
#define ITA_IRQ_INGRESS_OVERFLOW ITA_REGS__IRQ_STATUS__INGRESS_OVERFLOW_bm
#define ITA_IRQ_BUFFER_EXHAUSTED ITA_REGS__IRQ_STATUS__BUFFER_EXHAUSTED_bm
#define ITA_IRQ_SNAP_DONE ITA_REGS__IRQ_STATUS__SNAP_DONE_bm
#define ITA_IRQ_LEARN_LOST ITA_REGS__IRQ_STATUS__LEARN_LOST_bm
#define ITA_IRQ_CAPTURE_TRIGGER ITA_REGS__IRQ_STATUS__CAPTURE_TRIGGER_bm
#define ITA_IRQ_CAPTURE_DONE ITA_REGS__IRQ_STATUS__CAPTURE_DONE_bm
#define ITA_IRQ_TRACE_DONE ITA_REGS__IRQ_STATUS__TRACE_DONE_bm
#define ITA_IRQ_QUEUE_FLUSH ITA_REGS__IRQ_STATUS__QUEUE_FLUSH_bm
#define ITA_IRQ_ALL                                                                     \
    (ITA_IRQ_TBL_TIMEOUT | ITA_IRQ_INSERT_FAIL | ITA_IRQ_INGRESS_OVERFLOW |             \
     ITA_IRQ_BUFFER_EXHAUSTED | ITA_IRQ_SNAP_DONE | ITA_IRQ_LEARN_LOST |                \
     ITA_IRQ_CAPTURE_TRIGGER | ITA_IRQ_CAPTURE_DONE | ITA_IRQ_TRACE_DONE |              \
     ITA_IRQ_QUEUE_FLUSH)

/* Learn and age event counters (LEARN_NEW .. AGE_SWEEPS), the package's ita_learn_evt_e. */
typedef enum {
    ITA_LEARN_NEW = 0,
    ITA_LEARN_MOVES = 1,
    ITA_LEARN_FILTERED = 2,
    ITA_LEARN_LOST_QUEUE = 3,
    ITA_LEARN_LOST_LIMIT = 4,
    ITA_LEARN_LOST_FULL = 5,
    ITA_AGE_DELETED = 6,
    ITA_AGE_SWEEPS = 7
} ita_learn_event_t;

/* Counter indices of TBL_COUNTER and TBL_SNAPSHOT. */
#define ITA_CNT_PORT(port, k) ((uint32_t)(port) * 8u + (uint32_t)(k))
#define ITA_CNT_QUEUE(qid, k) (0x400u + (uint32_t)(qid) * 8u + (uint32_t)(k))
#define ITA_CNT_DROP(reason, k) (0x800u + (uint32_t)(reason) * 2u + (uint32_t)(k))
/* k of a port counter */
#define ITA_CNT_RX_FRAMES 0
#define ITA_CNT_RX_BYTES 1
#define ITA_CNT_TX_FRAMES 2
#define ITA_CNT_TX_BYTES 3
#define ITA_CNT_DROP_FRAMES 4
#define ITA_CNT_DROP_BYTES 5
/* k of a queue counter */
#define ITA_CNT_ENQ_FRAMES 0
#define ITA_CNT_ENQ_BYTES 1
#define ITA_CNT_DEQ_FRAMES 2
#define ITA_CNT_DEQ_BYTES 3
#define ITA_CNT_QDROP_FRAMES 4
#define ITA_CNT_QDROP_BYTES 5
/* k of a drop-reason counter */
#define ITA_CNT_REASON_FRAMES 0
#define ITA_CNT_REASON_BYTES 1

/* One MAC/VLAN table entry (the package's ita_mac_entry_t). */
typedef struct {
    int valid;
    int is_static;
    uint16_t vid;    /* 12 bits */
    uint64_t mac;    /* 48 bits, first transmitted byte most significant */
    uint8_t port;    /* 4 bits: MAC port or the CPU port */
} ita_mac_entry_t;

/* Result of one indirect table access. */
typedef struct {
    ita_tbl_status_t status;
    uint32_t result_index;
    uint32_t rdata[4];       /* rdata[0] holds bits 31:0 */
} ita_tbl_result_t;

/* Sets up the device, checks ID and reads the configuration. */
int ita_init(ita_dev_t *dev, ita_reg_read_fn read, ita_reg_write_fn write, void *ctx);

/* Per-port configuration: port 0..num_ports (the CPU port last). Clears the station-move
 * trap; ita_port_learning sets learning and the trap together. */
int ita_port_config(const ita_dev_t *dev, unsigned port, int enable, int learn, uint16_t vid);

/* Learning of one port: learn enable, station-move trap, and the learn limit (entries of the
 * port learning may reach; 0xFFFF: no limit). Keeps the port's enable. */
int ita_port_learning(const ita_dev_t *dev, unsigned port, int learn, int move_trap,
                      uint16_t limit);

/* Valid non-static entries of one port in the MAC table. */
int ita_port_learned(const ita_dev_t *dev, unsigned port, uint32_t *entries);

/* Aging: enable and the age time in seconds at the 625 MHz core clock (rounded to units of
 * 1024 core cycles; at most 7036 s). */
int ita_aging_config(const ita_dev_t *dev, int enable, uint32_t seconds);

/* One learn or age event counter. */
int ita_learn_counter(const ita_dev_t *dev, ita_learn_event_t event, uint32_t *value);

/* Plain register access (byte address). */
int ita_reg_read(const ita_dev_t *dev, uint16_t addr, uint32_t *data);
int ita_reg_write(const ita_dev_t *dev, uint16_t addr, uint32_t data);

/* One indirect table access: writes TBL_INDEX and the n_wdata first TBL_WDATA words, starts it
 * with TBL_CMD (the write completes with the access), then reads TBL_STATUS, TBL_RESULT_INDEX
 * and the n_rdata first TBL_RDATA words. Returns ITA_OK when the status is TBL_OK, the
 * status's own code for any other (ITA_ERR_TBL_BASE - status; result->status tells the same), ITA_ERR_BUSY when the go
 * was refused because another access is still busy (result holds no status of this one). */
int ita_tbl_access(const ita_dev_t *dev, ita_table_t table, ita_tbl_op_t op, uint32_t index,
                   const uint32_t wdata[4], unsigned n_wdata, unsigned n_rdata,
                   ita_tbl_result_t *result);

/* MAC/VLAN table. Insert updates an entry with the same key in place; *index receives the
 * entry index used or found (may be NULL). *status receives the table status (may be NULL). */
int ita_mac_insert(const ita_dev_t *dev, const ita_mac_entry_t *entry, uint32_t *index,
                   ita_tbl_status_t *status);
int ita_mac_delete(const ita_dev_t *dev, uint16_t vid, uint64_t mac, ita_tbl_status_t *status);
int ita_mac_search(const ita_dev_t *dev, uint16_t vid, uint64_t mac, uint32_t *index,
                   ita_mac_entry_t *entry, ita_tbl_status_t *status);
int ita_mac_read(const ita_dev_t *dev, uint32_t index, ita_mac_entry_t *entry,
                 ita_tbl_status_t *status);
int ita_mac_write(const ita_dev_t *dev, uint32_t index, const ita_mac_entry_t *entry,
                  ita_tbl_status_t *status);

/* Counter snapshot: starts one (clear_live restarts the live counters at the snapshot point)
 * and polls SNAP_CTRL.busy at most max_polls times. */
int ita_counter_snapshot(const ita_dev_t *dev, int clear_live, unsigned max_polls);
/* Reads one 64-bit counter, live (snapshot = 0) or from the last snapshot, through the
 * indirect table access (TBL_CMD). */
int ita_counter_read(const ita_dev_t *dev, int snapshot, uint32_t index, uint64_t *value);
/* Writes a live counter row while traffic runs (statistics chapter, "Table writes"): a frame
 * counter's index (even) sets the row's frame and byte counters together, a byte counter's
 * index (odd) the byte counter alone (frames ignored). Each counter becomes the written value
 * plus the increments of the write's cycle and every later one; *frames_now and *bytes_now
 * (either may be NULL) return the row as right after that cycle (bytes only for an odd
 * index). Zero values clear the row. */
int ita_counter_write(const ita_dev_t *dev, uint32_t index, uint64_t frames, uint64_t bytes,
                      uint64_t *frames_now, uint64_t *bytes_now);
/* Reads the n counters first .. first + n - 1 through the fast path: from the last snapshot
 * through the snapshot window, live as rows of FAST_RDATA0..3 (both counters of a row per
 * read); several reads in flight when the device has read_many. The indices of a region
 * (register reference, "TBL_COUNTER") that are not counters (k = 6, 7) read zero and are
 * skipped. On a row that ends with a table status other than TBL_OK the status code. */
int ita_counter_read_fast(const ita_dev_t *dev, int snapshot, uint32_t first, unsigned n,
                          uint64_t *values);

/* Interrupts: enable mask; service reads the pending enabled sources into *pending and clears
 * exactly those. */
int ita_irq_enable(const ita_dev_t *dev, uint32_t mask);
int ita_irq_service(const ita_dev_t *dev, uint32_t *pending);

/* Buffer status: cells on the free lists of both banks (FREE_CELLS). */
int ita_free_cells(const ita_dev_t *dev, uint32_t *cells);

/* Egress scheduler. A token bucket's settings: rate is the refill per time-base period in
 * units of 2^-13 byte (ita_sched_rate computes it), burst the bucket limit in bytes. */
typedef struct {
    int enable;
    uint32_t rate;   /* 26 bits */
    uint16_t burst;
} ita_shaper_t;

/* SCHED_TIMEBASE, SCHED_OVERHEAD and SCHED_QUANTUM. */
int ita_sched_config(const ita_dev_t *dev, unsigned period, unsigned shaper_overhead,
                     unsigned dwrr_overhead, unsigned quantum_shift);
/* The rate field for rate_bps bit/s with the given core clock and time-base period, rounded to
 * the nearest unit (0 when the period is 0). */
uint32_t ita_sched_rate(uint64_t rate_bps, uint64_t core_hz, unsigned period);
/* TBL_SCHED entries: a queue's group (dwrr 0: strict priority), DWRR weight and shaper; a
 * port's shaper; a port's DWRR group placement among the strict priorities (level 0 to
 * queues per port) and the group's shaper. shaper may be NULL: disabled. */
int ita_sched_queue(const ita_dev_t *dev, unsigned port, unsigned queue, int dwrr,
                    unsigned weight, const ita_shaper_t *shaper);
int ita_sched_port(const ita_dev_t *dev, unsigned port, const ita_shaper_t *shaper);
int ita_sched_group(const ita_dev_t *dev, unsigned port, unsigned level,
                    const ita_shaper_t *shaper);
/* Live state of a queue: its signed deficit and token count (whole bytes). */
int ita_sched_queue_state(const ita_dev_t *dev, unsigned port, unsigned queue,
                          int32_t *deficit, int32_t *tokens);

/* Routing. Routes of one family: IPv4 (key = the address in bits 31:0) or IPv6 (key =
 * address bits 127:64); the bits of key past len are ignored. The result index of a route
 * access is the family's number of installed prefixes after it. */
typedef struct {
    int ipv6;
    uint64_t key;
    unsigned len;      /* 0 (default route) to 32 or 64; longer ones end with TBL_ERR_RANGE */
    uint16_t nexthop;  /* next-hop index, below CFG_TABLES.next_hops */
} ita_route_t;

/* Next-hop actions and entry (TBL_NEXTHOP). The VLAN, MPLS and MAC fields are the packet
 * editor's edits of every copy whose edit index names the entry (a routed frame's next hop). */
#define ITA_NH_DROP 0u
#define ITA_NH_FORWARD 1u
#define ITA_NH_TRAP 2u
#define ITA_NH_GROUP 3u
#define ITA_VLAN_OP_NONE 0u
#define ITA_VLAN_OP_PUSH 1u
#define ITA_VLAN_OP_POP 2u
#define ITA_VLAN_OP_REWRITE 3u
#define ITA_MPLS_OP_NONE 0u
#define ITA_MPLS_OP_PUSH 1u
#define ITA_MPLS_OP_POP 2u
#define ITA_MPLS_OP_SWAP 3u
typedef struct {
    unsigned action;   /* ITA_NH_* */
    unsigned port;     /* egress port */
    unsigned vlan_op;  /* ITA_VLAN_OP_* */
    uint16_t vid;      /* VID of a pushed tag or of a rewrite */
    unsigned mpls_op;  /* ITA_MPLS_OP_* */
    int mpls_two;      /* push two labels */
    uint32_t label0;   /* first pushed label, or the new label of a swap */
    uint32_t label1;   /* second pushed label */
    uint64_t dmac;     /* 48 bits, first transmitted byte most significant */
    unsigned group;    /* ITA_NH_GROUP: the multicast group (held in dmac bits 9:0) */
    int vlan_qinq;     /* pushed TPID 0x88A8 (else 0x8100) */
    unsigned vlan_pcp; /* PCP of a pushed tag or of a rewrite */
    int vlan_dei;      /* DEI of a pushed tag */
    unsigned mpls_tc;  /* TC of pushed labels */
    int mpls_ttl_set;  /* pushed labels take mpls_ttl (else the IP TTL as sent) */
    unsigned mpls_ttl;
} ita_nexthop_t;

/* L3_CTRL bits. */
#define ITA_L3_V4_ENABLE (1u << 0)
#define ITA_L3_V6_ENABLE (1u << 1)
#define ITA_L3_TRAP_IPV4_OPTIONS (1u << 2)
#define ITA_L3_TRAP_ROUTER_IPV4 (1u << 3)
#define ITA_L3_TRAP_ROUTER_IPV6 (1u << 4)
#define ITA_L3_MISS_TRAP (1u << 5)

/* Polls L3_STATUS at most max_polls times until both route tables and the next-hop table have
 * finished their clear sweep after reset (ITA_ERR_BUSY if not). */
int ita_l3_wait_ready(const ita_dev_t *dev, unsigned max_polls);
/* Router MAC of a port (0..num_ports, the CPU port last), L3_CTRL, router addresses
 * (ipv6[0] holds address bits 31:0). */
int ita_router_mac_set(const ita_dev_t *dev, unsigned port, uint64_t mac);
int ita_l3_config(const ita_dev_t *dev, uint32_t l3_ctrl, uint32_t router_ipv4,
                  const uint32_t router_ipv6[4]);

/* Route add (a route of the same prefix gets the new next hop), delete, and lookup by prefix
 * (the exact prefix: *nexthop receives its next hop). *installed receives the family's
 * prefix count (may be NULL), *status the table status (may be NULL). */
int ita_route_add(const ita_dev_t *dev, const ita_route_t *route, uint32_t *installed,
                  ita_tbl_status_t *status);
int ita_route_delete(const ita_dev_t *dev, int ipv6, uint64_t key, unsigned len,
                     uint32_t *installed, ita_tbl_status_t *status);
int ita_route_lookup(const ita_dev_t *dev, int ipv6, uint64_t key, unsigned len,
                     uint16_t *nexthop, ita_tbl_status_t *status);

/* Queues: the queue index is port * queues_per_port + queue (the CPU port's queues last).
 * ita_queue_stop sets or clears a queue's stop bit (QUEUE_STOP): a stopped queue is not
 * dequeued by the scheduler. ita_queue_flush releases every entry of a stopped queue through
 * the buffer's release path (counted as DROP_QUEUE_FLUSH drops) and polls FLUSH_STATUS at
 * most max_polls times; *released receives the entries released (may be NULL). It returns
 * ITA_ERR_REFUSED when the queue is not stopped, ITA_ERR_BUSY when the flush did not end;
 * a qid past the last queue is ITA_ERR_ARG. */
int ita_queue_stop(const ita_dev_t *dev, unsigned qid, int stop);
int ita_queue_flush(const ita_dev_t *dev, unsigned qid, unsigned max_polls, uint32_t *released);

/* Queue state (TBL_QUEUE index qid): head and tail entries, bytes, packets and cells. */
typedef struct {
    uint16_t head;     /* entry: bit 15 copy, low bits the head cell or copy descriptor */
    uint16_t tail;
    uint32_t bytes;
    uint16_t packets;
    uint32_t cells;
} ita_queue_state_t;
int ita_queue_state(const ita_dev_t *dev, unsigned qid, ita_queue_state_t *state,
                    ita_tbl_status_t *status);
/* Writes the packet, byte and cell counts of a stopped queue (TBL_QUEUE index qid; the head,
 * tail and second entries are not written). *status is TBL_ERR_BUSY (and the return code
 * SLVERR) when the queue is not stopped or is being flushed. */
int ita_queue_set_counts(const ita_dev_t *dev, unsigned qid, uint32_t packets, uint32_t bytes,
                         uint32_t cells, ita_tbl_status_t *status);
/* Returns a leaked cell (bank in bit 0) to its bank's free list (TBL_FREE_LIST index
 * NUM_CELLS + 3, NUM_CELLS from CFG_BUFFER). *status is TBL_OK when the cell was pushed,
 * TBL_ERR_FULL when it was free already and nothing was written. */
int ita_free_list_return(const ita_dev_t *dev, uint32_t cell, ita_tbl_status_t *status);
/* Header parser: the policy for a routed frame past the parse depth (PARSE_CTRL.depth_drop):
 * drop nonzero drops it (DROP_PARSE_DEPTH), zero traps it to the CPU port. */
int ita_parse_depth_policy(const ita_dev_t *dev, int drop);
/* Packet editor: port (0..num_ports, the CPU port last) sends its default VLAN untagged
 * (EDIT_PORT.untag_default), or reads the setting back. */
int ita_edit_port_set(const ita_dev_t *dev, unsigned port, int untag_default);
int ita_edit_port_get(const ita_dev_t *dev, unsigned port, int *untag_default);
/* Packet editor, every port: the TTL model of an MPLS pop (EDIT_CTRL.mpls_ttl_uniform;
 * RFC 3443): uniform nonzero the uniform model, zero the pipe model; or reads it back. Change
 * it only while no MPLS traffic is popped. */
int ita_edit_ctrl_set(const ita_dev_t *dev, int uniform);
int ita_edit_ctrl_get(const ita_dev_t *dev, int *uniform);

/* Next-hop table by index. */
int ita_nexthop_write(const ita_dev_t *dev, uint32_t index, const ita_nexthop_t *nh,
                      ita_tbl_status_t *status);
int ita_nexthop_read(const ita_dev_t *dev, uint32_t index, ita_nexthop_t *nh,
                     ita_tbl_status_t *status);

/* 802.1Q bridging: one VLAN of the VLAN table (TBL_VLAN, index the VID). Port sets: bit p is
 * port p, bit num_ports the CPU port. */
typedef struct {
    uint32_t member;    /* member ports: ingress filter and flood domain */
    uint32_t untagged;  /* ports that send the VLAN untagged */
    int learn;          /* hardware learning of the VLAN's frames */
} ita_vlan_t;

int ita_vlan_write(const ita_dev_t *dev, unsigned vid, const ita_vlan_t *vlan,
                   ita_tbl_status_t *status);
int ita_vlan_read(const ita_dev_t *dev, unsigned vid, ita_vlan_t *vlan,
                  ita_tbl_status_t *status);
/* VLAN_CTRL.enable: ingress filtering, per-VLAN learning and flooding, egress tagging. */
int ita_vlan_enable(const ita_dev_t *dev, int enable);

/* Flow hash, ECMP and link aggregation (load-balancing chapter). The hash registers: seed,
 * field select (HASH_FIELDS bits) and the symmetric option. */
int ita_hash_config(const ita_dev_t *dev, uint32_t seed, uint32_t fields, int symmetric);
/* ECMP member (TBL_ECMP_GROUP, index group * ECMP members + member) and bucket
 * (TBL_ECMP_BUCKET, index group * ECMP buckets + bucket). */
int ita_ecmp_member_write(const ita_dev_t *dev, uint32_t index, unsigned nexthop, unsigned port,
                          int enable, ita_tbl_status_t *status);
int ita_ecmp_bucket_write(const ita_dev_t *dev, uint32_t index, unsigned member,
                          ita_tbl_status_t *status);
/* LAG member (TBL_LAG_GROUP, index group * LAG members + member): its MAC port, and whether the
 * entry is a member; bucket (TBL_LAG_BUCKET, index group * LAG buckets + bucket). */
int ita_lag_member_write(const ita_dev_t *dev, uint32_t index, unsigned port, int enable,
                         ita_tbl_status_t *status);
int ita_lag_bucket_write(const ita_dev_t *dev, uint32_t index, unsigned member,
                         ita_tbl_status_t *status);
/* LAG_MEMBER_DISABLE[group]: bit m takes member m out of the member choice (a link down). */
int ita_lag_member_disable(const ita_dev_t *dev, unsigned group, uint32_t members);

/* Multicast groups, flooding and mirroring. */

/* Destination actions of a MAC entry beside its port: the entry names a group instead of a
 * port (mcast), and mirrors the frames it forwards. */
typedef struct {
    int mcast;
    unsigned group;
    int mirror;
} ita_mac_action_t;

/* Insert (or update in place) a MAC entry with its destination actions; as ita_mac_insert. */
int ita_mac_insert_action(const ita_dev_t *dev, const ita_mac_entry_t *entry,
                          const ita_mac_action_t *action, uint32_t *index,
                          ita_tbl_status_t *status);

/* One member of a group: the copy's egress port (the CPU port included), queue within the
 * port, and edit index for the packet editor (0: no edit). */
typedef struct {
    unsigned port;
    unsigned queue;
    uint16_t edit_idx;
} ita_mcast_member_t;

#define ITA_MCAST_MAX_NODES 9216u  /* largest list memory of a shipped configuration */

/* Software state of the replication-list memory: which nodes a group's list holds. Every
 * change of a group writes its new list into free nodes, switches the group entry to it (the
 * hardware answers that write once no walk uses the old list), then frees the old nodes. */
typedef struct {
    uint32_t groups;       /* from CFG_TABLES */
    uint32_t list_nodes;   /* from MCAST_INFO */
    uint32_t max_members;  /* from MCAST_INFO: nodes per group */
    uint32_t used[ITA_MCAST_MAX_NODES / 32u];
} ita_mcast_state_t;

/* Waits (at most max_polls reads of MCAST_STATUS) for the clear sweep after reset, reads the
 * table sizes and marks every node free. Call before any other group function. */
int ita_mcast_init(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned max_polls);
/* Creates (or empties) a group: no member; prune_ingress: no copy to the frame's ingress
 * port. */
int ita_mcast_group_create(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group,
                           int prune_ingress);
/* Adds a member at the end of the group's list (ITA_ERR_ARG when the group is full or the
 * member is out of range, ITA_ERR_BUSY when no free run of nodes is left). */
int ita_mcast_member_add(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group,
                         const ita_mcast_member_t *member);
/* Removes the first member with this port and queue (ITA_ERR_ARG when there is none). */
int ita_mcast_member_remove(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group,
                            unsigned port, unsigned queue);
/* Deletes a group: it becomes empty and its nodes are freed. */
int ita_mcast_group_delete(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group);
/* Reads a group's members (at most max, *count receives the number) and its prune flag. */
int ita_mcast_group_read(const ita_dev_t *dev, unsigned group, ita_mcast_member_t *members,
                         unsigned max, unsigned *count, int *prune_ingress);

/* Flooding (FLOOD_CTRL): mode 0 every enabled MAC port but the ingress port, 1 the ingress
 * port's flood group, 2 the VLAN table's member set of the frame's VLAN; bcast_flood: a
 * broadcast miss floods whatever the miss policy. */
#define ITA_FLOOD_ALL 0u
#define ITA_FLOOD_PORT 1u
#define ITA_FLOOD_VLAN 2u
int ita_flood_config(const ita_dev_t *dev, unsigned mode, int bcast_flood);
/* FLOOD_GROUP of an ingress port (0..num_ports, the CPU port last). */
int ita_flood_group_set(const ita_dev_t *dev, unsigned port, int enable, unsigned group);
/* Mirroring: the mirror destination (a port or the CPU port) and its queue, the enable, and
 * ingress mirroring (bit p: port p, the CPU port last). */
int ita_mirror_config(const ita_dev_t *dev, int enable, unsigned port, unsigned queue,
                      uint32_t ingress_ports);

/* Observability: counter freeze (every counter, histogram bin and watermark stops at one cycle
 * boundary; set 1 freezes now, 0 releases). */
int ita_freeze(const ita_dev_t *dev, int set);
int ita_frozen(const ita_dev_t *dev, int *frozen);

/* Watermarks (TBL_WATERMARK): the highest cells and bytes since the last read, which restarts
 * them from the current occupancy. */
#define ITA_WM_QUEUE(qid) ((uint32_t)(qid))
#define ITA_WM_PORT(port) (0x100u + (uint32_t)(port))
#define ITA_WM_BUFFER 0x200u
int ita_watermark_read(const ita_dev_t *dev, uint32_t index, uint32_t *cells, uint32_t *bytes);
/* Sets a watermark to the larger of (cells, bytes) and the occupancy of the write's cycle;
 * zero restarts it from the current occupancy. *cells_now and *bytes_now (either may be NULL)
 * return the value set. */
int ita_watermark_write(const ita_dev_t *dev, uint32_t index, uint32_t cells, uint32_t bytes,
                        uint32_t *cells_now, uint32_t *bytes_now);

/* Latency histogram: bin edges (bin 0 below base, bins 1 to 6 of width 2^shift from base, bin
 * 7 the rest; core cycles), and one bin of a queue, live or from the last snapshot. */
#define ITA_HIST_BINS 8u
int ita_hist_config(const ita_dev_t *dev, uint32_t base, unsigned shift);
int ita_hist_read(const ita_dev_t *dev, int snapshot, unsigned qid, unsigned bin,
                  uint64_t *frames, uint64_t *bytes);
/* Writes one live bin (copies and bytes; zero clears it) by the rule of the counter rows. */
int ita_hist_write(const ita_dev_t *dev, unsigned qid, unsigned bin, uint64_t frames,
                   uint64_t bytes);

/* Capture buffer. The trigger key is 512 bits in 16 words (layout in the observability
 * chapter); a frame matches when (key ^ match) & mask is zero. */
#define ITA_CAP_KEY_WORDS 16u
#define ITA_CAP_HDR_BYTES 128u
#define ITA_CAP_MODE_UNTIL_FULL 0u
#define ITA_CAP_MODE_RING 1u
typedef struct {
    int running;
    int triggered;
    int done;
    int wrapped;
    uint32_t count;          /* records held */
    uint32_t wr_index;       /* next entry (the oldest once wrapped) */
    uint32_t trigger_index;  /* entry of the trigger frame */
    uint32_t matches;        /* matching frames since arm */
} ita_cap_status_t;
int ita_capture_trigger(const ita_dev_t *dev, const uint32_t match[ITA_CAP_KEY_WORDS],
                        const uint32_t mask[ITA_CAP_KEY_WORDS]);
/* Empties the buffer and starts recording in the mode (ring: post frames after the trigger);
 * freeze: the trigger freezes the counters; trace: the trigger frame is traced. */
int ita_capture_arm(const ita_dev_t *dev, unsigned mode, int freeze, int trace, unsigned post);
int ita_capture_stop(const ita_dev_t *dev);
int ita_capture_status(const ita_dev_t *dev, ita_cap_status_t *status);
/* One record: the frame's first 128 bytes (hdr may be NULL) and the metadata word (meta[0]
 * holds bits 31:0). */
int ita_capture_read(const ita_dev_t *dev, unsigned entry, uint8_t hdr[ITA_CAP_HDR_BYTES],
                     uint32_t meta[4]);

/* Packet tracer: enable (frames injected with the trace bit) and the timeout (TRACE_TIMEOUT: a
 * trace that nothing else ends ends timeout + 1 core cycles after its decision and stored
 * record were seen); status; one record of 8 words of 128 bits (words[4 * w] holds bits 31:0
 * of word w), record 0 to 3 (trace n is record n mod 4). */
#define ITA_TRACE_RECORDS 4u
#define ITA_TRACE_WORDS 8u
typedef struct {
    int busy;
    unsigned held;        /* records held, 0 to 4 */
    unsigned done_count;  /* traces completed, modulo 256 */
    unsigned missed;      /* traced frames not followed */
} ita_trace_status_t;
int ita_trace_config(const ita_dev_t *dev, int enable, uint32_t timeout);
int ita_trace_clear(const ita_dev_t *dev);
int ita_trace_status(const ita_dev_t *dev, ita_trace_status_t *status);
int ita_trace_read(const ita_dev_t *dev, unsigned record,
                   uint32_t words[4 * ITA_TRACE_WORDS]);

/* Admission of the queue manager (registers ADM_GLOBAL_LIMIT, ADM_TRAP_LIMIT, ADM_PORT_LIMIT
 * and ADM_QUEUE; limits in 64-byte cells). ita_adm_limits sets the limit of all queues
 * together and that of the CPU port's queues; ita_adm_port_limit that of one MAC port's
 * queues; ita_adm_queue the dynamic threshold of queue index queue of every port: alpha code
 * 0 to 9 (alpha = 2^(code - 6)), 10 to 15 no dynamic threshold, and its guaranteed cells. */
int ita_adm_limits(const ita_dev_t *dev, uint32_t global_cells, uint32_t trap_cells);
int ita_adm_port_limit(const ita_dev_t *dev, unsigned port, uint32_t cells);
int ita_adm_queue(const ita_dev_t *dev, unsigned queue, unsigned alpha_code, uint32_t min_cells);

/* A trace record's fields (observability chapter, TBL_TRACE layout; bit positions from
 * ITA_TABLES__TRACE of the register header); a stage's fields are zero unless its bit of stages
 * is set. */
#define ITA_TRACE_STAGE_AGG 0u
#define ITA_TRACE_STAGE_PARSE 1u
#define ITA_TRACE_STAGE_EM 2u
#define ITA_TRACE_STAGE_LPM 3u
#define ITA_TRACE_STAGE_RESOLVE 4u
#define ITA_TRACE_STAGE_BUFFER 5u
#define ITA_TRACE_STAGE_ADM 6u
#define ITA_TRACE_STAGE_DEQ 7u
#define ITA_TRACE_STAGE_REPL 8u
#define ITA_TRACE_STAGE_EDIT 9u
#define ITA_TRACE_STAGE_EGRESS 10u
enum {
    ITA_TRACE_SENT = 1,        /* the dequeued copy was transmitted */
    ITA_TRACE_DROPPED = 2,     /* dropped by the action resolver */
    ITA_TRACE_ABORTED = 3,     /* aborted by the buffer manager */
    ITA_TRACE_TIMEOUT = 4,     /* not transmitted within the timeout */
    ITA_TRACE_REFUSED = 5,     /* refused at admission */
    ITA_TRACE_NO_COPY = 6      /* the replicator made no copy */
};
typedef struct {
    /* word 0: identity, stages, verdict, aggregator */
    unsigned tag, seq, stages, by_trigger, verdict;
    unsigned agg_port, agg_lane, agg_cycle, frame_len;
    /* word 1 to 4: parser */
    unsigned presence, malformed, malformed_cause, fragmented, payload_offset;
    uint8_t hdr_offset[11];
    unsigned ip_proto;
    uint32_t src_ip[4], dst_ip[4]; /* [0] holds bits 31:0 (IPv4) */
    unsigned l4_src_port, l4_dst_port, parse_cycle;
    /* word 4: exact match, prefix match and next hop */
    unsigned em_dst_hit, em_dst_port, em_dst_index, em_dst_mcast, em_dst_group;
    unsigned em_src_hit, em_src_port, em_src_index;
    unsigned lpm_hit, lpm_nexthop, nh_action, nh_port;
    /* word 5: resolver and buffer */
    unsigned action, dst_port, queue, mcast, mcast_group, mirror, mirror_port;
    unsigned drop_reason, trap_reason, l3_routed, nexthop, dec_cycle;
    unsigned head_cell, cells, aborted, abort_reason, stored_cycle;
    /* word 6: dequeue and replication */
    unsigned qid, enq_cycle, deq_cycle, latency, copy, deq_mirror, copies, refused;
    /* word 7: egress, editor, admission */
    unsigned egress_port, tx_cycle, tx_len;
    unsigned ed_mac, ed_ttl, ed_cksum, ed_vlan_push, ed_vlan_pop, ed_vlan_rewrite, ed_untag;
    unsigned ed_mpls_op, ed_mpls_push, ed_len;
    unsigned adm_qid, adm_occupancy, adm_threshold, adm_dyn_off, adm_kept, adm_reason;
} ita_trace_record_t;
/* Decodes the words of ita_trace_read. */
void ita_trace_decode(const uint32_t words[4 * ITA_TRACE_WORDS], ita_trace_record_t *rec);

/* Ternary ACL (ACL chapter). A rule's value and mask are 368-bit keys, words[0] holding key bits
 * 31:0 (the IPv4 key uses bits 183:0). */
#define ITA_ACL_KEY_WORDS 12
typedef struct {
    int valid;
    unsigned profile;                    /* 0 to 15 */
    uint32_t value[ITA_ACL_KEY_WORDS];
    uint32_t mask[ITA_ACL_KEY_WORDS];
} ita_acl_rule_t;

/* One of the 16 action profiles (ACL_PROFILE[n]): kind 0 permit, 1 deny, 2 trap, 3 permit; a
 * permitted forward takes egress_queue with queue_set, a mirror copy with mirror, and the DSCP
 * rewrite to dscp with dscp_set. */
typedef struct {
    unsigned kind;
    int mirror;
    int queue_set;
    unsigned egress_queue; /* 0 to 7 */
    int dscp_set;
    unsigned dscp; /* 0 to 63 */
} ita_acl_profile_t;

/* ACL_CTRL: lookups on or off, and the key mode (defined only while every rule is invalid). */
int ita_acl_config(const ita_dev_t *dev, int enable, int ipv6_key);
/* Writes profile n (0 to 15); ITA_ERR_ARG for a field out of range. */
int ita_acl_profile_set(const ita_dev_t *dev, unsigned n, const ita_acl_profile_t *p);
/* Reads profile n back. */
int ita_acl_profile_get(const ita_dev_t *dev, unsigned n, ita_acl_profile_t *p);
/* Waits for the clear sweep after reset and for a running rule update to end. */
int ita_acl_wait_idle(const ita_dev_t *dev, unsigned max_polls);
/* Writes a rule (stages value and mask, then commits); retries while an update runs. */
int ita_acl_rule_write(const ita_dev_t *dev, unsigned rule, const ita_acl_rule_t *r,
                       unsigned max_polls, ita_tbl_status_t *status);
int ita_acl_rule_read(const ita_dev_t *dev, unsigned rule, ita_acl_rule_t *r,
                      ita_tbl_status_t *status);
/* The rule's hit counters: frames and bytes since reset. */
int ita_acl_counter_read(const ita_dev_t *dev, unsigned rule, uint64_t *frames, uint64_t *bytes,
                         ita_tbl_status_t *status);

#ifdef __cplusplus
}
#endif

#endif /* ITA_DRIVER_H */
