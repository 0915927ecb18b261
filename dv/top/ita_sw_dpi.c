/*
 * ita_sw_dpi: runs the software driver (sw/ita_driver.c) against the simulated block. The
 * driver's register accessors must reach the AXI4-Lite master of the testbench, but this
 * simulator does not allow timing controls in DPI-exported tasks, so a C accessor cannot call
 * a bus access. Instead each driver call runs on a worker thread, and the accessors hand one
 * register access at a time to the simulation through a mailbox:
 *   ita_sw_begin()  starts one driver function on the worker thread;
 *   ita_sw_step()   (simulation side) waits until the worker posts a register access or has
 *                   returned; the simulation then runs the access on the AXI4-Lite master;
 *   ita_sw_reply()  (simulation side) hands the response back and lets the worker continue.
 * A read_many access (several reads in flight) is one hand-off: the simulation takes the
 * addresses with ita_sw_many_addr(), runs them pipelined and returns each word with
 * ita_sw_many_data() before ita_sw_reply().
 * Exactly one of the two threads runs at any time (strict hand-off under one mutex), so the
 * simulation stays deterministic and the driver code runs unchanged. ita_sw_rc(),
 * ita_sw_out() and ita_sw_out64() give the return code and outputs of the finished call.
 */
#include <pthread.h>
#include <stdint.h>
#include <string.h>
#include <time.h>

#include "../../sw/ita_driver.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Driver functions that ita_sw_begin() can run (the test's ITA_SW_* codes). */
enum {
    SW_INIT = 0,
    SW_MAC_INSERT = 1,
    SW_MAC_READ = 2,
    SW_MAC_SEARCH = 3,
    SW_MAC_WRITE = 4,
    SW_MAC_DELETE = 5,
    SW_SNAPSHOT = 6,
    SW_COUNTER_READ = 7,
    SW_IRQ_ENABLE = 8,
    SW_IRQ_SERVICE = 9,
    SW_FREE_CELLS = 10,
    SW_REG_READ = 11,
    SW_TBL_READ = 12,
    SW_PORT_CONFIG = 13,
    SW_REG_WRITE = 14,
    SW_ROUTE_ADD = 15,
    SW_ROUTE_DELETE = 16,
    SW_ROUTE_LOOKUP = 17,
    SW_SCHED_CONFIG = 18,
    SW_SCHED_RATE = 19,
    SW_SCHED_QUEUE = 20,
    SW_SCHED_PORT = 21,
    SW_SCHED_GROUP = 22,
    SW_SCHED_QUEUE_STATE = 23,
    SW_COUNTER_FAST = 24,
    /* Multicast groups, flooding and mirroring (from 40). */
    SW_MCAST_INIT = 40,
    SW_MCAST_GROUP_CREATE = 41,
    SW_MCAST_MEMBER_ADD = 42,
    SW_MCAST_MEMBER_REMOVE = 43,
    SW_MCAST_GROUP_DELETE = 44,
    SW_MCAST_GROUP_READ = 45,
    SW_FLOOD_CONFIG = 46,
    SW_FLOOD_GROUP = 47,
    SW_MIRROR_CONFIG = 48,
    SW_MAC_INSERT_ACTION = 49,
    /* Observability unit (50 and up). */
    SW_WM_READ = 50,
    SW_HIST_READ = 51,
    SW_HIST_CONFIG = 52,
    SW_FREEZE = 53,
    SW_FROZEN = 54,
    SW_CAP_STATUS = 55,
    SW_TRACE_STATUS = 56,
    SW_COUNTER_WRITE = 57,
    SW_HIST_WRITE = 58,
    SW_WM_WRITE = 59,
    /* Scenario set-up (make sim SCENARIO=) */
    SW_NEXTHOP_WRITE = 60,
    SW_ROUTER_MAC = 61,
    SW_L3_CONFIG = 62,
    SW_L3_WAIT = 63,
    SW_PORT_LEARNING = 64,
    SW_AGING_CONFIG = 65,
    SW_EDIT_PORT = 66,
    SW_ADM_LIMITS = 67,
    SW_ADM_PORT = 68,
    SW_ADM_QUEUE = 69,
    SW_PARSE_DEPTH = 70,
    /* Flow hash, ECMP and link aggregation (from 71). */
    SW_HASH_CONFIG = 71,
    SW_ECMP_MEMBER = 72,
    SW_ECMP_BUCKET = 73,
    SW_LAG_MEMBER = 74,
    SW_LAG_BUCKET = 75,
    SW_LAG_DISABLE = 76,
    /* Packet editor, every port (from 77). */
    SW_EDIT_CTRL = 77,
    SW_EDIT_CTRL_GET = 78,
    /* Table repair (from 79). */
    SW_QUEUE_SET_COUNTS = 79,
    SW_FREE_LIST_RETURN = 80,
    /* Ternary ACL (from 81). */
    SW_ACL_CONFIG = 81,
    SW_ACL_PROFILE_SET = 82,
    SW_ACL_PROFILE_GET = 83,
    SW_ACL_WAIT_IDLE = 84,
    SW_ACL_RULE_WRITE = 85,
    SW_ACL_RULE_READ = 86,
    SW_ACL_COUNTER_READ = 87
};

/* Mailbox states. */
enum {
    MB_IDLE = 0,   /* no call running */
    MB_RUN = 1,    /* the worker runs driver code */
    MB_READ = 2,   /* the worker waits for a register read */
    MB_WRITE = 3,  /* the worker waits for a register write */
    MB_DONE = 4,   /* the call has returned; results valid */
    MB_MANY = 5    /* the worker waits for several reads (read_many) */
};

/* Reads of one read_many hand-off, and counters of one SW_COUNTER_FAST call. */
#define SW_MANY_MAX 128
#define SW_VALUES_MAX 256

#define SW_NUM_OUT 8
#define SW_STEP_LIMIT_S 20

static pthread_mutex_t mb_lock = PTHREAD_MUTEX_INITIALIZER;
static pthread_cond_t mb_cond = PTHREAD_COND_INITIALIZER;
static pthread_t mb_thread;
static int mb_state = MB_IDLE;
static uint16_t mb_addr;
static uint32_t mb_data;
static int mb_err;
static uint16_t mb_many_addr[SW_MANY_MAX];
static uint32_t mb_many_data[SW_MANY_MAX];
static unsigned mb_many_n;
static uint64_t sw_values[SW_VALUES_MAX];

static ita_dev_t sw_dev;
static ita_mcast_state_t sw_mcast;
static int sw_fn;
static int sw_arg[4];
static uint64_t sw_arg64;
static int sw_rc;
static uint32_t sw_out[SW_NUM_OUT];
static uint64_t sw_out64;
/* The rule of SW_ACL_RULE_WRITE (value and mask words set by ita_sw_acl_word()) and of the
 * last SW_ACL_RULE_READ (ita_sw_acl_read_word()). */
static ita_acl_rule_t sw_acl_wr;
static ita_acl_rule_t sw_acl_rd;

/* Posts one access and blocks until the simulation has answered it. */
static int mb_access(int kind, uint16_t addr, uint32_t *data)
{
    int err;
    pthread_mutex_lock(&mb_lock);
    mb_addr = addr;
    mb_data = (kind == MB_WRITE) ? *data : 0u;
    mb_state = kind;
    pthread_cond_broadcast(&mb_cond);
    while (mb_state != MB_RUN) {
        pthread_cond_wait(&mb_cond, &mb_lock);
    }
    if (kind == MB_READ) {
        *data = mb_data;
    }
    err = mb_err;
    pthread_mutex_unlock(&mb_lock);
    return err;
}

static int sw_read(void *ctx, uint16_t addr, uint32_t *data)
{
    (void)ctx;
    return mb_access(MB_READ, addr, data);
}

static int sw_write(void *ctx, uint16_t addr, uint32_t data)
{
    (void)ctx;
    return mb_access(MB_WRITE, addr, &data);
}

/* read_many: chunks of SW_MANY_MAX reads, each one hand-off. */
static int sw_read_many(void *ctx, const uint16_t *addr, unsigned n, uint32_t *data)
{
    int err = 0;
    (void)ctx;
    while (n > 0) {
        unsigned k = (n < SW_MANY_MAX) ? n : SW_MANY_MAX;
        unsigned i;
        uint32_t dummy = 0;
        pthread_mutex_lock(&mb_lock);
        memcpy(mb_many_addr, addr, k * sizeof(addr[0]));
        mb_many_n = k;
        pthread_mutex_unlock(&mb_lock);
        err |= mb_access(MB_MANY, addr[0], &dummy);
        pthread_mutex_lock(&mb_lock);
        for (i = 0; i < k; i++) {
            data[i] = mb_many_data[i];
        }
        pthread_mutex_unlock(&mb_lock);
        addr += k;
        data += k;
        n -= k;
    }
    return err;
}

static void entry_from_args(ita_mac_entry_t *e)
{
    e->valid = (sw_arg[0] >> 1) & 1;
    e->is_static = sw_arg[0] & 1;
    e->vid = (uint16_t)sw_arg[1];
    e->port = (uint8_t)sw_arg[2];
    e->mac = sw_arg64;
}

static void entry_to_out(const ita_mac_entry_t *e)
{
    sw_out[2] = (uint32_t)e->valid;
    sw_out[3] = (uint32_t)e->is_static;
    sw_out[4] = e->vid;
    sw_out[5] = e->port;
    sw_out64 = e->mac;
}

/* The multicast driver functions. Arguments: SW_MCAST_INIT a0 polls (out0 groups, out1 list
 * nodes, out2 members per group); GROUP_CREATE a0 group, a1 prune; MEMBER_ADD a0 group, a1
 * port, a2 queue, a3 edit index; MEMBER_REMOVE a0 group, a1 port, a2 queue; GROUP_DELETE a0
 * group; GROUP_READ a0 group (out0 count, out1 prune, out2.. members, four a word, a byte each:
 * port in bits 3:0, queue in bits 6:4); FLOOD_CONFIG a0 mode, a1 broadcast; FLOOD_GROUP a0
 * port, a1 enable, a2 group; MIRROR_CONFIG a0 enable, a1 port, a2 queue, a3 ingress ports;
 * MAC_INSERT_ACTION the MAC entry arguments with a3 bit 0 mcast, bit 1 mirror, bits 25:16
 * group (out0 index, out1 status). Any other code is ITA_ERR_ARG. */
static void sw_mcast_call(void)
{
    ita_mcast_member_t m[16];
    ita_mac_entry_t e;
    ita_mac_action_t a;
    ita_tbl_status_t st = ITA_TBL_OK;
    uint32_t v = 0;
    unsigned n = 0;
    int prune = 0;
    memset(m, 0, sizeof(m));
    memset(&e, 0, sizeof(e));
    switch (sw_fn) {
    case SW_MCAST_INIT:
        sw_rc = ita_mcast_init(&sw_dev, &sw_mcast, (unsigned)sw_arg[0]);
        sw_out[0] = sw_mcast.groups;
        sw_out[1] = sw_mcast.list_nodes;
        sw_out[2] = sw_mcast.max_members;
        break;
    case SW_MCAST_GROUP_CREATE:
        sw_rc = ita_mcast_group_create(&sw_dev, &sw_mcast, (unsigned)sw_arg[0], sw_arg[1]);
        break;
    case SW_MCAST_MEMBER_ADD:
        m[0].port = (unsigned)sw_arg[1];
        m[0].queue = (unsigned)sw_arg[2];
        m[0].edit_idx = (uint16_t)sw_arg[3];
        sw_rc = ita_mcast_member_add(&sw_dev, &sw_mcast, (unsigned)sw_arg[0], &m[0]);
        break;
    case SW_MCAST_MEMBER_REMOVE:
        sw_rc = ita_mcast_member_remove(&sw_dev, &sw_mcast, (unsigned)sw_arg[0],
                                        (unsigned)sw_arg[1], (unsigned)sw_arg[2]);
        break;
    case SW_MCAST_GROUP_DELETE:
        sw_rc = ita_mcast_group_delete(&sw_dev, &sw_mcast, (unsigned)sw_arg[0]);
        break;
    case SW_MCAST_GROUP_READ:
        sw_rc = ita_mcast_group_read(&sw_dev, (unsigned)sw_arg[0], m, 16, &n, &prune);
        sw_out[0] = n;
        sw_out[1] = (uint32_t)prune;
        for (unsigned i = 0; i < n && i < 4 * (SW_NUM_OUT - 2); i++) {
            sw_out[2 + i / 4] |= ((m[i].port & 0xFu) | ((m[i].queue & 0x7u) << 4)) << (8 * (i % 4));
        }
        break;
    case SW_FLOOD_CONFIG:
        sw_rc = ita_flood_config(&sw_dev, (unsigned)sw_arg[0], sw_arg[1]);
        break;
    case SW_FLOOD_GROUP:
        sw_rc = ita_flood_group_set(&sw_dev, (unsigned)sw_arg[0], sw_arg[1], (unsigned)sw_arg[2]);
        break;
    case SW_MIRROR_CONFIG:
        sw_rc = ita_mirror_config(&sw_dev, sw_arg[0], (unsigned)sw_arg[1], (unsigned)sw_arg[2],
                                  (uint32_t)sw_arg[3]);
        break;
    case SW_MAC_INSERT_ACTION:
        entry_from_args(&e);
        a.mcast = sw_arg[3] & 1;
        a.mirror = (sw_arg[3] >> 1) & 1;
        a.group = ((unsigned)sw_arg[3] >> 16) & 0x3FFu;
        sw_rc = ita_mac_insert_action(&sw_dev, &e, &a, &v, &st);
        sw_out[0] = v;
        sw_out[1] = (uint32_t)st;
        break;
    default:
        sw_rc = ITA_ERR_ARG;
        break;
    }
}

/* The ternary ACL functions. Arguments: ACL_CONFIG a0 enable, a1 IPv6 key; PROFILE_SET a0
 * profile, a1 kind, a2 bit 0 mirror, bit 1 queue_set, bit 2 dscp_set, a3 bits 2:0 egress
 * queue, bits 13:8 DSCP (PROFILE_GET: out0 kind, out1 the a2 bits, out2 the a3 bits);
 * WAIT_IDLE a0 polls; RULE_WRITE a0 rule, a1 valid, a2 profile, a3 polls, value and mask from
 * ita_sw_acl_word() (out1 status); RULE_READ a0 rule (out0 valid, out1 status, out2 profile,
 * value and mask by ita_sw_acl_read_word()); COUNTER_READ a0 rule (out0/1 frames, low and
 * high, out2/3 bytes, out4 status). Any other code is ITA_ERR_ARG. */
static void sw_acl_call(void)
{
    ita_acl_profile_t p;
    ita_tbl_status_t st = ITA_TBL_OK;
    uint64_t frames = 0;
    uint64_t bytes = 0;
    memset(&p, 0, sizeof(p));
    switch (sw_fn) {
    case SW_ACL_CONFIG:
        sw_rc = ita_acl_config(&sw_dev, sw_arg[0], sw_arg[1]);
        break;
    case SW_ACL_PROFILE_SET:
        p.kind = (unsigned)sw_arg[1];
        p.mirror = sw_arg[2] & 1;
        p.queue_set = (sw_arg[2] >> 1) & 1;
        p.dscp_set = (sw_arg[2] >> 2) & 1;
        p.egress_queue = (unsigned)sw_arg[3] & 0xFFu;
        p.dscp = ((unsigned)sw_arg[3] >> 8) & 0xFFu;
        sw_rc = ita_acl_profile_set(&sw_dev, (unsigned)sw_arg[0], &p);
        break;
    case SW_ACL_PROFILE_GET:
        sw_rc = ita_acl_profile_get(&sw_dev, (unsigned)sw_arg[0], &p);
        sw_out[0] = p.kind;
        sw_out[1] = (uint32_t)((p.mirror ? 1 : 0) | (p.queue_set ? 2 : 0) | (p.dscp_set ? 4 : 0));
        sw_out[2] = p.egress_queue | (p.dscp << 8);
        break;
    case SW_ACL_WAIT_IDLE:
        sw_rc = ita_acl_wait_idle(&sw_dev, (unsigned)sw_arg[0]);
        break;
    case SW_ACL_RULE_WRITE:
        sw_acl_wr.valid = sw_arg[1];
        sw_acl_wr.profile = (unsigned)sw_arg[2];
        sw_rc = ita_acl_rule_write(&sw_dev, (unsigned)sw_arg[0], &sw_acl_wr, (unsigned)sw_arg[3],
                                   &st);
        sw_out[1] = (uint32_t)st;
        break;
    case SW_ACL_RULE_READ:
        memset(&sw_acl_rd, 0, sizeof(sw_acl_rd));
        sw_rc = ita_acl_rule_read(&sw_dev, (unsigned)sw_arg[0], &sw_acl_rd, &st);
        sw_out[0] = (uint32_t)sw_acl_rd.valid;
        sw_out[1] = (uint32_t)st;
        sw_out[2] = sw_acl_rd.profile;
        break;
    case SW_ACL_COUNTER_READ:
        sw_rc = ita_acl_counter_read(&sw_dev, (unsigned)sw_arg[0], &frames, &bytes, &st);
        sw_out[0] = (uint32_t)frames;
        sw_out[1] = (uint32_t)(frames >> 32);
        sw_out[2] = (uint32_t)bytes;
        sw_out[3] = (uint32_t)(bytes >> 32);
        sw_out[4] = (uint32_t)st;
        break;
    default:
        sw_rc = ITA_ERR_ARG;
        break;
    }
}

/* The scenario set-up functions. Arguments: NEXTHOP_WRITE a0 index, a1 bits 1:0 action, 5:2
 * port, 7:6 VLAN op, 9:8 MPLS op, bit 10 two labels, bit 11 QinQ TPID, 14:12 PCP, bit 15 DEI,
 * 18:16 MPLS TC, bit 19 MPLS TTL given, 27:20 MPLS TTL; a2 bits 11:0 VID, 31:12 label 0; a3
 * label 1; a64 destination MAC (a group entry: the group) (out1 status). ROUTER_MAC a0 port,
 * a64 MAC. L3_CONFIG a0 L3_CTRL, a1 router IPv4 address, a64 router IPv6 address bits 127:64,
 * a2 its bits 63:32, a3 its bits 31:0. L3_WAIT a0 polls. PORT_LEARNING a0 port, a1 learn,
 * a2 move trap, a3 limit. AGING_CONFIG a0 enable, a1 seconds. EDIT_PORT a0 port, a1 untag_default.
 * ADM_LIMITS a0 global cells, a1 trap cells; ADM_PORT a0 port, a1 cells; ADM_QUEUE a0 queue,
 * a1 alpha code, a2 guaranteed cells. */
static void sw_scenario_call(void)
{
    ita_nexthop_t nh;
    ita_tbl_status_t st = ITA_TBL_OK;
    uint32_t v6[4];
    uint32_t f = (uint32_t)sw_arg[1];
    switch (sw_fn) {
    case SW_NEXTHOP_WRITE:
        memset(&nh, 0, sizeof(nh));
        nh.action = f & 0x3u;
        nh.port = (f >> 2) & 0xFu;
        nh.vlan_op = (f >> 6) & 0x3u;
        nh.mpls_op = (f >> 8) & 0x3u;
        nh.mpls_two = (int)((f >> 10) & 0x1u);
        nh.vlan_qinq = (int)((f >> 11) & 0x1u);
        nh.vlan_pcp = (f >> 12) & 0x7u;
        nh.vlan_dei = (int)((f >> 15) & 0x1u);
        nh.mpls_tc = (f >> 16) & 0x7u;
        nh.mpls_ttl_set = (int)((f >> 19) & 0x1u);
        nh.mpls_ttl = (f >> 20) & 0xFFu;
        nh.vid = (uint16_t)((uint32_t)sw_arg[2] & 0xFFFu);
        nh.label0 = ((uint32_t)sw_arg[2] >> 12) & 0xFFFFFu;
        nh.label1 = (uint32_t)sw_arg[3] & 0xFFFFFu;
        nh.dmac = sw_arg64 & 0xFFFFFFFFFFFFull;
        nh.group = (unsigned)(sw_arg64 & 0x3FFu);
        sw_rc = ita_nexthop_write(&sw_dev, (uint32_t)sw_arg[0], &nh, &st);
        sw_out[1] = (uint32_t)st;
        break;
    case SW_ROUTER_MAC:
        sw_rc = ita_router_mac_set(&sw_dev, (unsigned)sw_arg[0], sw_arg64);
        break;
    case SW_L3_CONFIG:
        v6[0] = (uint32_t)sw_arg[3];
        v6[1] = (uint32_t)sw_arg[2];
        v6[2] = (uint32_t)sw_arg64;
        v6[3] = (uint32_t)(sw_arg64 >> 32);
        sw_rc = ita_l3_config(&sw_dev, (uint32_t)sw_arg[0], (uint32_t)sw_arg[1], v6);
        break;
    case SW_L3_WAIT:
        sw_rc = ita_l3_wait_ready(&sw_dev, (unsigned)sw_arg[0]);
        break;
    case SW_PORT_LEARNING:
        sw_rc = ita_port_learning(&sw_dev, (unsigned)sw_arg[0], sw_arg[1], sw_arg[2],
                                  (uint16_t)sw_arg[3]);
        break;
    case SW_AGING_CONFIG:
        sw_rc = ita_aging_config(&sw_dev, sw_arg[0], (uint32_t)sw_arg[1]);
        break;
    case SW_PARSE_DEPTH:
        sw_rc = ita_parse_depth_policy(&sw_dev, sw_arg[0]);
        break;
    case SW_EDIT_PORT:
        sw_rc = ita_edit_port_set(&sw_dev, (unsigned)sw_arg[0], sw_arg[1]);
        break;
    case SW_ADM_LIMITS:
        sw_rc = ita_adm_limits(&sw_dev, (uint32_t)sw_arg[0], (uint32_t)sw_arg[1]);
        break;
    case SW_ADM_PORT:
        sw_rc = ita_adm_port_limit(&sw_dev, (unsigned)sw_arg[0], (uint32_t)sw_arg[1]);
        break;
    case SW_ADM_QUEUE:
        sw_rc = ita_adm_queue(&sw_dev, (unsigned)sw_arg[0], (unsigned)sw_arg[1],
                              (uint32_t)sw_arg[2]);
        break;
    /* a0 seed, a1 field select, a2 symmetric */
    case SW_HASH_CONFIG:
        sw_rc = ita_hash_config(&sw_dev, (uint32_t)sw_arg[0], (uint32_t)sw_arg[1], sw_arg[2]);
        break;
    /* a0 index, a1 next hop, a2 port, a3 enable; out 1 status */
    case SW_ECMP_MEMBER:
        sw_rc = ita_ecmp_member_write(&sw_dev, (uint32_t)sw_arg[0], (unsigned)sw_arg[1],
                                      (unsigned)sw_arg[2], sw_arg[3], &st);
        sw_out[1] = (uint32_t)st;
        break;
    /* a0 index, a1 member; out 1 status (also SW_LAG_BUCKET) */
    case SW_ECMP_BUCKET:
        sw_rc = ita_ecmp_bucket_write(&sw_dev, (uint32_t)sw_arg[0], (unsigned)sw_arg[1], &st);
        sw_out[1] = (uint32_t)st;
        break;
    /* a0 index, a1 port, a2 enable; out 1 status */
    case SW_LAG_MEMBER:
        sw_rc = ita_lag_member_write(&sw_dev, (uint32_t)sw_arg[0], (unsigned)sw_arg[1], sw_arg[2],
                                     &st);
        sw_out[1] = (uint32_t)st;
        break;
    case SW_LAG_BUCKET:
        sw_rc = ita_lag_bucket_write(&sw_dev, (uint32_t)sw_arg[0], (unsigned)sw_arg[1], &st);
        sw_out[1] = (uint32_t)st;
        break;
    /* a0 group, a1 disabled members */
    case SW_LAG_DISABLE:
        sw_rc = ita_lag_member_disable(&sw_dev, (unsigned)sw_arg[0], (uint32_t)sw_arg[1]);
        break;
    /* a0 uniform (EDIT_CTRL_GET: out 0 uniform) */
    case SW_EDIT_CTRL:
        sw_rc = ita_edit_ctrl_set(&sw_dev, sw_arg[0]);
        break;
    case SW_EDIT_CTRL_GET: {
        int uniform = 0;
        sw_rc = ita_edit_ctrl_get(&sw_dev, &uniform);
        sw_out[0] = (uint32_t)uniform;
        break;
    }
    /* a0 qid, a1 packets, a2 bytes, a3 cells -> out0 status; a0 cell -> out0 status. */
    case SW_QUEUE_SET_COUNTS: {
        ita_tbl_status_t st = ITA_TBL_OK;
        sw_rc = ita_queue_set_counts(&sw_dev, (unsigned)sw_arg[0], (uint32_t)sw_arg[1],
                                     (uint32_t)sw_arg[2], (uint32_t)sw_arg[3], &st);
        sw_out[0] = (uint32_t)st;
        break;
    }
    case SW_FREE_LIST_RETURN: {
        ita_tbl_status_t st = ITA_TBL_OK;
        sw_rc = ita_free_list_return(&sw_dev, (uint32_t)sw_arg[0], &st);
        sw_out[0] = (uint32_t)st;
        break;
    }
    default:
        sw_acl_call();
        break;
    }
}

static void *sw_worker(void *unused)
{
    ita_mac_entry_t e;
    ita_tbl_status_t st = ITA_TBL_OK;
    ita_tbl_result_t res;
    uint32_t v = 0;
    (void)unused;
    memset(&e, 0, sizeof(e));
    memset(&res, 0, sizeof(res));
    switch (sw_fn) {
    case SW_INIT:
        sw_rc = ita_init(&sw_dev, sw_read, sw_write, NULL);
        sw_dev.read_many = sw_read_many;
        sw_out[0] = sw_dev.num_ports;
        sw_out[1] = sw_dev.queues_per_port;
        break;
    case SW_MAC_INSERT:
        entry_from_args(&e);
        sw_rc = ita_mac_insert(&sw_dev, &e, &v, &st);
        sw_out[0] = v;
        sw_out[1] = (uint32_t)st;
        break;
    case SW_MAC_READ:
        sw_rc = ita_mac_read(&sw_dev, (uint32_t)sw_arg[3], &e, &st);
        sw_out[1] = (uint32_t)st;
        entry_to_out(&e);
        break;
    case SW_MAC_SEARCH:
        sw_rc = ita_mac_search(&sw_dev, (uint16_t)sw_arg[1], sw_arg64, &v, &e, &st);
        sw_out[0] = v;
        sw_out[1] = (uint32_t)st;
        entry_to_out(&e);
        break;
    case SW_MAC_WRITE:
        entry_from_args(&e);
        sw_rc = ita_mac_write(&sw_dev, (uint32_t)sw_arg[3], &e, &st);
        sw_out[1] = (uint32_t)st;
        break;
    case SW_MAC_DELETE:
        sw_rc = ita_mac_delete(&sw_dev, (uint16_t)sw_arg[1], sw_arg64, &st);
        sw_out[1] = (uint32_t)st;
        break;
    case SW_SNAPSHOT:
        sw_rc = ita_counter_snapshot(&sw_dev, sw_arg[0], (unsigned)sw_arg[1]);
        break;
    case SW_COUNTER_READ:
        sw_rc = ita_counter_read(&sw_dev, sw_arg[0], (uint32_t)sw_arg[1], &sw_out64);
        break;
    case SW_COUNTER_FAST:
        /* a0 snapshot, a1 first index, a2 count (at most SW_VALUES_MAX): ita_sw_value(k). */
        memset(sw_values, 0, sizeof(sw_values));
        sw_rc = ((unsigned)sw_arg[2] > SW_VALUES_MAX)
                    ? ITA_ERR_ARG
                    : ita_counter_read_fast(&sw_dev, sw_arg[0], (uint32_t)sw_arg[1],
                                            (unsigned)sw_arg[2], sw_values);
        break;
    case SW_IRQ_ENABLE:
        sw_rc = ita_irq_enable(&sw_dev, (uint32_t)sw_arg[0]);
        break;
    case SW_IRQ_SERVICE:
        sw_rc = ita_irq_service(&sw_dev, &v);
        sw_out[0] = v;
        break;
    case SW_FREE_CELLS:
        sw_rc = ita_free_cells(&sw_dev, &v);
        sw_out[0] = v;
        break;
    case SW_REG_READ:
        sw_rc = ita_reg_read(&sw_dev, (uint16_t)sw_arg[0], &v);
        sw_out[0] = v;
        break;
    case SW_TBL_READ:
        sw_rc = ita_tbl_access(&sw_dev, (ita_table_t)sw_arg[0], ITA_OP_READ,
                               (uint32_t)sw_arg[1], NULL, 0, 4, &res);
        sw_out[0] = res.result_index;
        sw_out[1] = (uint32_t)res.status;
        sw_out[2] = res.rdata[0];
        sw_out[3] = res.rdata[1];
        sw_out[4] = res.rdata[2];
        sw_out[5] = res.rdata[3];
        break;
    case SW_PORT_CONFIG:
        /* a0 port, a1 enable, a2 learn, a3 default VID */
        sw_rc = ita_port_config(&sw_dev, (unsigned)sw_arg[0], sw_arg[1], sw_arg[2],
                                (uint16_t)sw_arg[3]);
        break;
    case SW_REG_WRITE:
        /* a0 address, a1 data */
        sw_rc = ita_reg_write(&sw_dev, (uint16_t)sw_arg[0], (uint32_t)sw_arg[1]);
        break;
    /* Routes: a0 IPv6, a1 length, a2 next hop, a64 key; out0 the family's route count (the
     * next hop for a lookup), out1 the status. */
    case SW_ROUTE_ADD: {
        ita_route_t r;
        r.ipv6 = sw_arg[0];
        r.key = sw_arg64;
        r.len = (unsigned)sw_arg[1];
        r.nexthop = (uint16_t)sw_arg[2];
        sw_rc = ita_route_add(&sw_dev, &r, &v, &st);
        sw_out[0] = v;
        sw_out[1] = (uint32_t)st;
        break;
    }
    case SW_ROUTE_DELETE:
        sw_rc = ita_route_delete(&sw_dev, sw_arg[0], sw_arg64, (unsigned)sw_arg[1], &v, &st);
        sw_out[0] = v;
        sw_out[1] = (uint32_t)st;
        break;
    case SW_ROUTE_LOOKUP: {
        uint16_t nh = 0;
        sw_rc = ita_route_lookup(&sw_dev, sw_arg[0], sw_arg64, (unsigned)sw_arg[1], &nh, &st);
        sw_out[0] = nh;
        sw_out[1] = (uint32_t)st;
        break;
    }
    /* Observability: a0 index -> out0 cells, out1 bytes; a0 snapshot, a1 qid, a2 bin -> out0/1
     * copies (low, high), out2/3 bytes; a0 base, a1 shift; a0 set; out0 frozen; capture
     * status out0 flags (running, triggered, done, wrapped from bit 0), out1 count, out2 write
     * index, out3 trigger index, out4 matches; trace status out0 busy, out1 held, out2 done
     * count, out3 missed. */
    case SW_WM_READ:
        sw_rc = ita_watermark_read(&sw_dev, (uint32_t)sw_arg[0], &sw_out[0], &sw_out[1]);
        break;
    case SW_HIST_READ: {
        uint64_t n = 0;
        uint64_t b = 0;
        sw_rc = ita_hist_read(&sw_dev, sw_arg[0], (unsigned)sw_arg[1], (unsigned)sw_arg[2], &n, &b);
        sw_out[0] = (uint32_t)n;
        sw_out[1] = (uint32_t)(n >> 32);
        sw_out[2] = (uint32_t)b;
        sw_out[3] = (uint32_t)(b >> 32);
        break;
    }
    case SW_HIST_CONFIG:
        sw_rc = ita_hist_config(&sw_dev, (uint32_t)sw_arg[0], (unsigned)sw_arg[1]);
        break;
    /* Table writes: a0 counter index, a1 frames, a2 bytes -> out0/1 frames after the write's
     * cycle (low, high), out2/3 bytes; a0 qid, a1 bin, a2 copies, a3 bytes; a0 watermark
     * index, a1 cells, a2 bytes -> out0 cells, out1 bytes set. */
    case SW_COUNTER_WRITE: {
        uint64_t n = 0;
        uint64_t b = 0;
        sw_rc = ita_counter_write(&sw_dev, (uint32_t)sw_arg[0], (uint32_t)sw_arg[1],
                                  (uint32_t)sw_arg[2], &n, &b);
        sw_out[0] = (uint32_t)n;
        sw_out[1] = (uint32_t)(n >> 32);
        sw_out[2] = (uint32_t)b;
        sw_out[3] = (uint32_t)(b >> 32);
        break;
    }
    case SW_HIST_WRITE:
        sw_rc = ita_hist_write(&sw_dev, (unsigned)sw_arg[0], (unsigned)sw_arg[1],
                               (uint32_t)sw_arg[2], (uint32_t)sw_arg[3]);
        break;
    case SW_WM_WRITE:
        sw_rc = ita_watermark_write(&sw_dev, (uint32_t)sw_arg[0], (uint32_t)sw_arg[1],
                                    (uint32_t)sw_arg[2], &sw_out[0], &sw_out[1]);
        break;
    case SW_FREEZE:
        sw_rc = ita_freeze(&sw_dev, sw_arg[0]);
        break;
    case SW_FROZEN: {
        int f = 0;
        sw_rc = ita_frozen(&sw_dev, &f);
        sw_out[0] = (uint32_t)f;
        break;
    }
    case SW_CAP_STATUS: {
        ita_cap_status_t cs;
        memset(&cs, 0, sizeof(cs));
        sw_rc = ita_capture_status(&sw_dev, &cs);
        sw_out[0] = (uint32_t)((cs.running ? 1 : 0) | (cs.triggered ? 2 : 0) | (cs.done ? 4 : 0) |
                               (cs.wrapped ? 8 : 0));
        sw_out[1] = cs.count;
        sw_out[2] = cs.wr_index;
        sw_out[3] = cs.trigger_index;
        sw_out[4] = cs.matches;
        break;
    }
    case SW_TRACE_STATUS: {
        ita_trace_status_t ts;
        memset(&ts, 0, sizeof(ts));
        sw_rc = ita_trace_status(&sw_dev, &ts);
        sw_out[0] = (uint32_t)ts.busy;
        sw_out[1] = ts.held;
        sw_out[2] = ts.done_count;
        sw_out[3] = ts.missed;
        break;
    }
    /* Egress scheduler. Config: a0 period, a1 shaper overhead, a2 DWRR overhead, a3 quantum
     * shift. Rate: a0 period, a64 rate in bit/s, a1 core clock in kHz; out0 the rate field.
     * Queue, port, group: a0 bits 7:0 port, 15:8 queue, bit 16 DWRR member, bit 17 shaper
     * enable, bit 18 shaper given (else NULL), bits 27:24 level; a1 weight; a2 shaper rate;
     * a3 shaper burst. Queue state: a0 port, a1 queue; out0 deficit, out1 tokens. */
    case SW_SCHED_CONFIG:
        sw_rc = ita_sched_config(&sw_dev, (unsigned)sw_arg[0], (unsigned)sw_arg[1],
                                 (unsigned)sw_arg[2], (unsigned)sw_arg[3]);
        break;
    case SW_SCHED_RATE:
        sw_out[0] = ita_sched_rate(sw_arg64, (uint64_t)(uint32_t)sw_arg[1] * 1000u,
                                   (unsigned)sw_arg[0]);
        sw_rc = ITA_OK;
        break;
    case SW_SCHED_QUEUE:
    case SW_SCHED_PORT:
    case SW_SCHED_GROUP: {
        ita_shaper_t sh;
        unsigned port = (unsigned)sw_arg[0] & 0xFFu;
        unsigned queue = ((unsigned)sw_arg[0] >> 8) & 0xFFu;
        unsigned level = ((unsigned)sw_arg[0] >> 24) & 0xFu;
        const ita_shaper_t *shp = (((unsigned)sw_arg[0] >> 18) & 1u) ? &sh : NULL;
        sh.enable = ((unsigned)sw_arg[0] >> 17) & 1u;
        sh.rate = (uint32_t)sw_arg[2];
        sh.burst = (uint16_t)sw_arg[3];
        if (sw_fn == SW_SCHED_QUEUE) {
            sw_rc = ita_sched_queue(&sw_dev, port, queue, ((unsigned)sw_arg[0] >> 16) & 1u,
                                    (unsigned)sw_arg[1], shp);
        } else if (sw_fn == SW_SCHED_PORT) {
            sw_rc = ita_sched_port(&sw_dev, port, shp);
        } else {
            sw_rc = ita_sched_group(&sw_dev, port, level, shp);
        }
        break;
    }
    case SW_SCHED_QUEUE_STATE: {
        int32_t deficit = 0;
        int32_t tokens = 0;
        sw_rc = ita_sched_queue_state(&sw_dev, (unsigned)sw_arg[0], (unsigned)sw_arg[1],
                                      &deficit, &tokens);
        sw_out[0] = (uint32_t)deficit;
        sw_out[1] = (uint32_t)tokens;
        break;
    }
    default:
        if (sw_fn >= SW_NEXTHOP_WRITE) {
            sw_scenario_call();
        } else {
            sw_mcast_call();
        }
        break;
    }
    pthread_mutex_lock(&mb_lock);
    mb_state = MB_DONE;
    pthread_cond_broadcast(&mb_cond);
    pthread_mutex_unlock(&mb_lock);
    return NULL;
}

/* Starts one driver call; 0 when started, -1 when a call is still running. Arguments of the
 * MAC entry functions: a0 bit 1 valid, bit 0 static; a1 VID; a2 port; a3 index; a64 MAC. */
int ita_sw_begin(int fn, int a0, int a1, int a2, int a3, long long a64)
{
    pthread_mutex_lock(&mb_lock);
    if (mb_state != MB_IDLE) {
        pthread_mutex_unlock(&mb_lock);
        return -1;
    }
    sw_fn = fn;
    sw_arg[0] = a0;
    sw_arg[1] = a1;
    sw_arg[2] = a2;
    sw_arg[3] = a3;
    sw_arg64 = (uint64_t)a64;
    sw_rc = 0;
    memset(sw_out, 0, sizeof(sw_out));
    sw_out64 = 0;
    mb_state = MB_RUN;
    pthread_mutex_unlock(&mb_lock);
    if (pthread_create(&mb_thread, NULL, sw_worker, NULL) != 0) {
        pthread_mutex_lock(&mb_lock);
        mb_state = MB_IDLE;
        pthread_mutex_unlock(&mb_lock);
        return -1;
    }
    return 0;
}

/* Waits for the worker: 1 read of *addr, 2 write of *wdata to *addr, 3 *wdata reads of
 * read_many (ita_sw_many_addr), 0 the call returned
 * (the worker is joined), -1 no call running or the worker did not respond in time. */
int ita_sw_step(int *addr, int *wdata)
{
    struct timespec limit;
    int kind;
    clock_gettime(CLOCK_REALTIME, &limit);
    limit.tv_sec += SW_STEP_LIMIT_S;
    pthread_mutex_lock(&mb_lock);
    if (mb_state == MB_IDLE) {
        pthread_mutex_unlock(&mb_lock);
        return -1;
    }
    while (mb_state == MB_RUN) {
        if (pthread_cond_timedwait(&mb_cond, &mb_lock, &limit) != 0 && mb_state == MB_RUN) {
            pthread_mutex_unlock(&mb_lock);
            return -1;
        }
    }
    *addr = mb_addr;
    *wdata = (int)mb_data;
    kind = mb_state;
    pthread_mutex_unlock(&mb_lock);
    if (kind == MB_DONE) {
        pthread_join(mb_thread, NULL);
        pthread_mutex_lock(&mb_lock);
        mb_state = MB_IDLE;
        pthread_mutex_unlock(&mb_lock);
        return 0;
    }
    if (kind == MB_MANY) {
        *wdata = (int)mb_many_n;
        return 3;
    }
    return (kind == MB_READ) ? 1 : 2;
}

/* The k-th address of a posted read_many, and its answer (before ita_sw_reply()). */
int ita_sw_many_addr(int k)
{
    return (k >= 0 && k < SW_MANY_MAX) ? (int)mb_many_addr[k] : 0;
}

void ita_sw_many_data(int k, int data)
{
    if (k >= 0 && k < SW_MANY_MAX) {
        mb_many_data[k] = (uint32_t)data;
    }
}

/* Counter k of the last SW_COUNTER_FAST call. */
long long ita_sw_value(int k)
{
    return (k >= 0 && k < SW_VALUES_MAX) ? (long long)sw_values[k] : 0;
}

/* Word k of the rule SW_ACL_RULE_WRITE writes: 0 to 11 value, 12 to 23 mask (key bits
 * 32k + 31 to 32k); and the same word of the rule SW_ACL_RULE_READ read. */
void ita_sw_acl_word(int k, int data)
{
    if (k >= 0 && k < ITA_ACL_KEY_WORDS) {
        sw_acl_wr.value[k] = (uint32_t)data;
    } else if (k >= ITA_ACL_KEY_WORDS && k < 2 * ITA_ACL_KEY_WORDS) {
        sw_acl_wr.mask[k - ITA_ACL_KEY_WORDS] = (uint32_t)data;
    }
}

int ita_sw_acl_read_word(int k)
{
    if (k >= 0 && k < ITA_ACL_KEY_WORDS) {
        return (int)sw_acl_rd.value[k];
    }
    if (k >= ITA_ACL_KEY_WORDS && k < 2 * ITA_ACL_KEY_WORDS) {
        return (int)sw_acl_rd.mask[k - ITA_ACL_KEY_WORDS];
    }
    return 0;
}

/* The name of a driver return code (ita_strerror). */
const char *ita_sw_rc_name(int rc)
{
    return ita_strerror(rc);
}

/* Answers the posted access: err non-zero for SLVERR, rdata for a read. */
void ita_sw_reply(int err, int rdata)
{
    pthread_mutex_lock(&mb_lock);
    if (mb_state == MB_READ || mb_state == MB_WRITE || mb_state == MB_MANY) {
        if (mb_state == MB_READ) {
            mb_data = (uint32_t)rdata;
        }
        mb_err = err;
        mb_state = MB_RUN;
        pthread_cond_broadcast(&mb_cond);
    }
    pthread_mutex_unlock(&mb_lock);
}

int ita_sw_rc(void)
{
    return sw_rc;
}

int ita_sw_out(int k)
{
    return (k >= 0 && k < SW_NUM_OUT) ? (int)sw_out[k] : 0;
}

long long ita_sw_out64(void)
{
    return (long long)sw_out64;
}

#ifdef __cplusplus
}
#endif
