/*
 * ita_driver.h: small driver for the Itasca-ESW control registers.
 *
 * Register accesses go through two function pointers supplied by the caller (a bus access on
 * hardware, DPI-C accessors in a testbench). Each returns 0 for an OKAY response and non-zero
 * for SLVERR. Register addresses and fields come from ita_regs.h, which is generated from
 * ita_regs.rdl. The driver covers the indirect table access (with MAC table insert, delete,
 * search, read and write by index), the counter snapshot and 64-bit counter reads, and the
 * interrupt service (read the pending status, clear it).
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

typedef struct {
    ita_reg_read_fn read;
    ita_reg_write_fn write;
    void *ctx;
    uint32_t num_ports;        /* MAC ports, from CFG_PORTS (set by ita_init) */
    uint32_t queues_per_port;  /* from CFG_PORTS (set by ita_init) */
} ita_dev_t;

/* Driver return codes. */
enum {
    ITA_OK = 0,
    ITA_ERR_BUS = -1,      /* a plain register access answered SLVERR */
    ITA_ERR_ID = -2,       /* ID register does not identify the block */
    ITA_ERR_TABLE = -3,    /* a table access ended with a status other than TBL_OK */
    ITA_ERR_BUSY = -4,     /* a snapshot did not complete within the allowed polls, or a
                            * table access was refused because another one is busy */
    ITA_ERR_ARG = -5       /* an argument is out of range */
};

/* Tables (the package's ita_table_e). */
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
    ITA_TBL_SCHED = 16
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
    ITA_TBL_ERR_TIMEOUT = 5
} ita_tbl_status_t;

/* Interrupt sources: bits of IRQ_STATUS, IRQ_ENABLE and IRQ_RAW, from the register
 * description. */
#define ITA_IRQ_TBL_TIMEOUT ITA_REGS__IRQ_STATUS__TBL_TIMEOUT_bm
#define ITA_IRQ_INSERT_FAIL ITA_REGS__IRQ_STATUS__INSERT_FAIL_bm
#define ITA_IRQ_INGRESS_OVERFLOW ITA_REGS__IRQ_STATUS__INGRESS_OVERFLOW_bm
#define ITA_IRQ_BUFFER_EXHAUSTED ITA_REGS__IRQ_STATUS__BUFFER_EXHAUSTED_bm
#define ITA_IRQ_SNAP_DONE ITA_REGS__IRQ_STATUS__SNAP_DONE_bm
#define ITA_IRQ_LEARN_LOST ITA_REGS__IRQ_STATUS__LEARN_LOST_bm
#define ITA_IRQ_QUEUE_FLUSH ITA_REGS__IRQ_STATUS__QUEUE_FLUSH_bm
#define ITA_IRQ_ALL                                                                     \
    (ITA_IRQ_TBL_TIMEOUT | ITA_IRQ_INSERT_FAIL | ITA_IRQ_INGRESS_OVERFLOW |             \
     ITA_IRQ_BUFFER_EXHAUSTED | ITA_IRQ_SNAP_DONE | ITA_IRQ_LEARN_LOST | ITA_IRQ_QUEUE_FLUSH)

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
 * and the n_rdata first TBL_RDATA words. Returns ITA_OK when the status is TBL_OK,
 * ITA_ERR_TABLE for any other status (result->status tells which), ITA_ERR_BUSY when the go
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
/* Reads one 64-bit counter, live (snapshot = 0) or from the last snapshot. */
int ita_counter_read(const ita_dev_t *dev, int snapshot, uint32_t index, uint64_t *value);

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

/* Next-hop actions and entry (TBL_NEXTHOP). */
#define ITA_NH_DROP 0u
#define ITA_NH_FORWARD 1u
#define ITA_NH_TRAP 2u
typedef struct {
    unsigned action;   /* ITA_NH_* */
    unsigned port;     /* egress port */
    unsigned vlan_op;  /* 0 none, 1 push, 2 pop, 3 rewrite */
    uint16_t vid;
    unsigned mpls_op;  /* 0 none, 1 push, 2 pop, 3 swap */
    int mpls_two;      /* push two labels */
    uint32_t label0;
    uint32_t label1;
    uint64_t dmac;     /* 48 bits, first transmitted byte most significant */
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
 * ITA_ERR_TABLE when the queue is not stopped, ITA_ERR_BUSY when the flush did not end. */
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

/* Next-hop table by index. */
int ita_nexthop_write(const ita_dev_t *dev, uint32_t index, const ita_nexthop_t *nh,
                      ita_tbl_status_t *status);
int ita_nexthop_read(const ita_dev_t *dev, uint32_t index, ita_nexthop_t *nh,
                     ita_tbl_status_t *status);

#ifdef __cplusplus
}
#endif

#endif /* ITA_DRIVER_H */
