/*
 * ita_driver.c: register access, indirect table access, counters and interrupts of
 * Itasca-ESW. See ita_driver.h.
 */
#include "ita_driver.h"

#include <assert.h>
#include <stddef.h>
#include <string.h>

#include "ita_regs.h"

/* Byte addresses from the generated register layout. */
#define REG(name) ((uint16_t)offsetof(ita_regs_t, name))
#define REG_PORT(port, name)                                                  \
    ((uint16_t)(offsetof(ita_regs_t, PORT) +                                  \
                (size_t)(port) * sizeof(ita_regs__PORTx__stride10_t) +        \
                offsetof(ita_regs__PORTx__stride10_t, name)))

#define ITA_ID_VALUE ITA_REGS__ID__VALUE_reset

/* A field of a register or table data word, by the generated name prefix (..._bm, ..._bp). */
#define FIELD_PUT(name, value) ((((uint32_t)(value)) << name##_bp) & name##_bm)
#define FIELD_GET(name, word) ((((uint32_t)(word)) & name##_bm) >> name##_bp)
/* The largest value of a field, by its generated width. */
#define FIELD_MAX(name) ((uint32_t)(((uint64_t)1 << name##_bw) - 1u))

/* TBL_MAC entry in the table data words (layout ITA_TABLES__MAC of the register header). */
static void mac_entry_pack(const ita_mac_entry_t *entry, uint32_t words[4])
{
    uint64_t mac_hi = entry->mac >> ITA_TABLES__MAC__W0__MAC_LO_bw;
    words[0] = FIELD_PUT(ITA_TABLES__MAC__W0__PORT, entry->port) |
               FIELD_PUT(ITA_TABLES__MAC__W0__MAC_LO, entry->mac);
    words[1] = FIELD_PUT(ITA_TABLES__MAC__W1__MAC_HI, mac_hi) |
               FIELD_PUT(ITA_TABLES__MAC__W1__VID, entry->vid);
    words[2] = FIELD_PUT(ITA_TABLES__MAC__W2__VALID, entry->valid ? 1u : 0u) |
               FIELD_PUT(ITA_TABLES__MAC__W2__IS_STATIC, entry->is_static ? 1u : 0u);
    words[3] = 0;
}

static void mac_entry_unpack(const uint32_t words[4], ita_mac_entry_t *entry)
{
    uint64_t mac_hi = FIELD_GET(ITA_TABLES__MAC__W1__MAC_HI, words[1]);
    entry->port = (uint8_t)FIELD_GET(ITA_TABLES__MAC__W0__PORT, words[0]);
    entry->mac = (mac_hi << ITA_TABLES__MAC__W0__MAC_LO_bw) |
                 FIELD_GET(ITA_TABLES__MAC__W0__MAC_LO, words[0]);
    entry->vid = (uint16_t)FIELD_GET(ITA_TABLES__MAC__W1__VID, words[1]);
    entry->is_static = (int)FIELD_GET(ITA_TABLES__MAC__W2__IS_STATIC, words[2]);
    entry->valid = (int)FIELD_GET(ITA_TABLES__MAC__W2__VALID, words[2]);
}

int ita_reg_read(const ita_dev_t *dev, uint16_t addr, uint32_t *data)
{
    return dev->read(dev->ctx, addr, data) ? ITA_ERR_BUS : ITA_OK;
}

int ita_reg_write(const ita_dev_t *dev, uint16_t addr, uint32_t data)
{
    return dev->write(dev->ctx, addr, data) ? ITA_ERR_BUS : ITA_OK;
}

int ita_init(ita_dev_t *dev, ita_reg_read_fn read, ita_reg_write_fn write, void *ctx)
{
    uint32_t value;
    int rc;
    dev->read = read;
    dev->write = write;
    dev->read_many = NULL;
    dev->ctx = ctx;
    dev->num_ports = 0;
    dev->queues_per_port = 0;
    rc = ita_reg_read(dev, REG(ID), &value);
    if (rc != ITA_OK) {
        return rc;
    }
    if (value != ITA_ID_VALUE) {
        return ITA_ERR_ID;
    }
    rc = ita_reg_read(dev, REG(CFG_PORTS), &value);
    if (rc != ITA_OK) {
        return rc;
    }
    dev->num_ports = (value & ITA_REGS__CFG_PORTS__PORTS_bm) >> ITA_REGS__CFG_PORTS__PORTS_bp;
    dev->queues_per_port = (value & ITA_REGS__CFG_PORTS__QUEUES_PER_PORT_bm) >>
                           ITA_REGS__CFG_PORTS__QUEUES_PER_PORT_bp;
    return ITA_OK;
}

int ita_tbl_access(const ita_dev_t *dev, ita_table_t table, ita_tbl_op_t op, uint32_t index,
                   const uint32_t wdata[4], unsigned n_wdata, unsigned n_rdata,
                   ita_tbl_result_t *result)
{
    uint32_t cmd;
    uint32_t status;
    unsigned i;
    int rc;
    int cmd_rc;
    if (n_wdata > 4 || n_rdata > 4 || (n_wdata > 0 && wdata == NULL)) {
        return ITA_ERR_ARG;
    }
    for (i = 0; i < 4; i++) {
        result->rdata[i] = 0;
    }
    result->result_index = 0;
    result->status = ITA_TBL_OK;
    rc = ita_reg_write(dev, REG(TBL_INDEX), index & ITA_REGS__TBL_INDEX__INDEX_bm);
    if (rc != ITA_OK) {
        return rc;
    }
    for (i = 0; i < n_wdata; i++) {
        rc = ita_reg_write(dev, (uint16_t)(REG(TBL_WDATA) + 4u * i), wdata[i]);
        if (rc != ITA_OK) {
            return rc;
        }
    }
    cmd = (((uint32_t)table << ITA_REGS__TBL_CMD__TABLE_ID_bp) & ITA_REGS__TBL_CMD__TABLE_ID_bm) |
          (((uint32_t)op << ITA_REGS__TBL_CMD__OP_bp) & ITA_REGS__TBL_CMD__OP_bm) |
          ITA_REGS__TBL_CMD__GO_bm;
    /* The write is answered when the access has completed; SLVERR (timeout, range or
     * operation error) still leaves the status in TBL_STATUS, so it is read either way. A go
     * while another access is busy is ignored and also answered SLVERR: TBL_STATUS then
     * shows busy and belongs to the other access. */
    cmd_rc = ita_reg_write(dev, REG(TBL_CMD), cmd);
    rc = ita_reg_read(dev, REG(TBL_STATUS), &status);
    if (rc != ITA_OK) {
        return rc;
    }
    if (cmd_rc != ITA_OK && (status & ITA_REGS__TBL_STATUS__BUSY_bm) != 0) {
        return ITA_ERR_BUSY;
    }
    result->status = (ita_tbl_status_t)((status & ITA_REGS__TBL_STATUS__STATUS_bm) >>
                                        ITA_REGS__TBL_STATUS__STATUS_bp);
    rc = ita_reg_read(dev, REG(TBL_RESULT_INDEX), &result->result_index);
    if (rc != ITA_OK) {
        return rc;
    }
    for (i = 0; i < n_rdata; i++) {
        rc = ita_reg_read(dev, (uint16_t)(REG(TBL_RDATA) + 4u * i), &result->rdata[i]);
        if (rc != ITA_OK) {
            return rc;
        }
    }
    return (result->status == ITA_TBL_OK) ? ITA_OK : ITA_ERR_TBL_BASE - (int)result->status;
}

const char *ita_strerror(int rc)
{
    static const char *const tbl_names[] = {
        "TBL_OK", "TBL_ERR_RANGE", "TBL_ERR_FULL", "TBL_ERR_MISS", "TBL_ERR_OP",
        "TBL_ERR_TIMEOUT", "TBL_ERR_BUSY", "TBL_ERR_UNDEFINED"};
    switch (rc) {
    case ITA_OK:
        return "OK";
    case ITA_ERR_BUS:
        return "SLVERR";
    case ITA_ERR_ID:
        return "ID_MISMATCH";
    case ITA_ERR_REFUSED:
        return "REFUSED";
    case ITA_ERR_BUSY:
        return "BUSY";
    case ITA_ERR_ARG:
        return "BAD_ARGUMENT";
    default:
        break;
    }
    if (rc <= ITA_ERR_TBL_BASE && rc >= ITA_ERR_TBL_UNDEFINED) {
        return tbl_names[ITA_ERR_TBL_BASE - rc];
    }
    return "UNKNOWN";
}

/* Runs one MAC table access with a packed entry and returns the status to the caller. */
static int mac_access(const ita_dev_t *dev, ita_tbl_op_t op, uint32_t index,
                      const ita_mac_entry_t *entry, unsigned n_rdata, ita_tbl_result_t *result,
                      ita_tbl_status_t *status)
{
    uint32_t words[4] = {0, 0, 0, 0};
    int rc;
    if (entry != NULL) {
        mac_entry_pack(entry, words);
    }
    rc = ita_tbl_access(dev, ITA_TBL_MAC, op, index, words, entry != NULL ? 3u : 0u, n_rdata,
                        result);
    if (status != NULL) {
        *status = result->status;
    }
    return rc;
}

int ita_mac_insert(const ita_dev_t *dev, const ita_mac_entry_t *entry, uint32_t *index,
                   ita_tbl_status_t *status)
{
    ita_tbl_result_t result;
    int rc;
    rc = mac_access(dev, ITA_OP_INSERT, 0, entry, 0, &result, status);
    if (index != NULL) {
        *index = result.result_index;
    }
    return rc;
}

int ita_mac_delete(const ita_dev_t *dev, uint16_t vid, uint64_t mac, ita_tbl_status_t *status)
{
    ita_tbl_result_t result;
    ita_mac_entry_t key = {0, 0, 0, 0, 0};
    key.vid = vid;
    key.mac = mac;
    return mac_access(dev, ITA_OP_DELETE, 0, &key, 0, &result, status);
}

int ita_mac_search(const ita_dev_t *dev, uint16_t vid, uint64_t mac, uint32_t *index,
                   ita_mac_entry_t *entry, ita_tbl_status_t *status)
{
    ita_tbl_result_t result;
    ita_mac_entry_t key = {0, 0, 0, 0, 0};
    int rc;
    key.vid = vid;
    key.mac = mac;
    rc = mac_access(dev, ITA_OP_SEARCH, 0, &key, 3, &result, status);
    if (index != NULL) {
        *index = result.result_index;
    }
    if (entry != NULL) {
        mac_entry_unpack(result.rdata, entry);
    }
    return rc;
}

int ita_mac_read(const ita_dev_t *dev, uint32_t index, ita_mac_entry_t *entry,
                 ita_tbl_status_t *status)
{
    ita_tbl_result_t result;
    int rc;
    rc = mac_access(dev, ITA_OP_READ, index, NULL, 3, &result, status);
    if (entry != NULL) {
        mac_entry_unpack(result.rdata, entry);
    }
    return rc;
}

int ita_mac_write(const ita_dev_t *dev, uint32_t index, const ita_mac_entry_t *entry,
                  ita_tbl_status_t *status)
{
    ita_tbl_result_t result;
    return mac_access(dev, ITA_OP_WRITE, index, entry, 0, &result, status);
}

int ita_counter_snapshot(const ita_dev_t *dev, int clear_live, unsigned max_polls)
{
    uint32_t ctrl;
    unsigned polls;
    int rc;
    ctrl = ITA_REGS__SNAP_CTRL__GO_bm | (clear_live ? ITA_REGS__SNAP_CTRL__CLEAR_bm : 0u);
    rc = ita_reg_write(dev, REG(SNAP_CTRL), ctrl);
    if (rc != ITA_OK) {
        return rc;
    }
    for (polls = 0; polls < max_polls; polls++) {
        rc = ita_reg_read(dev, REG(SNAP_CTRL), &ctrl);
        if (rc != ITA_OK) {
            return rc;
        }
        if ((ctrl & ITA_REGS__SNAP_CTRL__BUSY_bm) == 0) {
            return ITA_OK;
        }
    }
    return ITA_ERR_BUSY;
}

int ita_counter_read(const ita_dev_t *dev, int snapshot, uint32_t index, uint64_t *value)
{
    ita_tbl_result_t result;
    int rc;
    rc = ita_tbl_access(dev, snapshot ? ITA_TBL_SNAPSHOT : ITA_TBL_COUNTER, ITA_OP_READ, index,
                        NULL, 0, 2, &result);
    /* Both words come from one response: the 64 bits are consistent (ITA_TABLES__COUNTER). */
    *value = ((uint64_t)FIELD_GET(ITA_TABLES__COUNTER__W1__COUNT_HI, result.rdata[1])
              << ITA_TABLES__COUNTER__W0__COUNT_LO_bw) |
             FIELD_GET(ITA_TABLES__COUNTER__W0__COUNT_LO, result.rdata[0]);
    return rc;
}

/* The four words of a 128-bit row from two 64-bit values (word 0 holds bits 31:0). */
static void row_words(uint64_t lo, uint64_t hi, uint32_t w[4])
{
    w[0] = (uint32_t)lo;
    w[1] = (uint32_t)(lo >> 32);
    w[2] = (uint32_t)hi;
    w[3] = (uint32_t)(hi >> 32);
}

int ita_counter_write(const ita_dev_t *dev, uint32_t index, uint64_t frames, uint64_t bytes,
                      uint64_t *frames_now, uint64_t *bytes_now)
{
    ita_tbl_result_t result;
    uint32_t w[4];
    uint64_t lo;
    uint64_t hi;
    int rc;
    /* An odd index is a byte counter: its value goes in words 0 and 1. */
    if ((index & 1u) != 0) {
        row_words(bytes, 0, w);
    } else {
        row_words(frames, bytes, w);
    }
    rc = ita_tbl_access(dev, ITA_TBL_COUNTER, ITA_OP_WRITE, index, w, 4, 4, &result);
    lo = ((uint64_t)result.rdata[1] << 32) | result.rdata[0];
    hi = ((uint64_t)result.rdata[3] << 32) | result.rdata[2];
    if (frames_now != NULL) {
        *frames_now = ((index & 1u) != 0) ? 0 : lo;
    }
    if (bytes_now != NULL) {
        *bytes_now = ((index & 1u) != 0) ? lo : hi;
    }
    return rc;
}

/* n reads, back to back when the device can (read_many), else one at a time. */
static int read_many(const ita_dev_t *dev, const uint16_t *addr, unsigned n, uint32_t *data)
{
    unsigned i;
    int err = 0;
    if (dev->read_many != NULL) {
        return dev->read_many(dev->ctx, addr, n, data) ? ITA_ERR_BUS : ITA_OK;
    }
    for (i = 0; i < n; i++) {
        if (dev->read(dev->ctx, addr[i], &data[i]) != 0) {
            data[i] = 0;
            err = 1;
        }
    }
    return err ? ITA_ERR_BUS : ITA_OK;
}

/* Counters per read_many call: 32 rows of two counters. */
#define FAST_ROWS 32u
/* A counter index that names a counter: k = 6, 7 of a port or queue are none. */
#define CNT_KIND_MASK 0x7u
#define CNT_KINDS 6u
#define CNT_REASON_REGION 0x800u

int ita_counter_read_fast(const ita_dev_t *dev, int snapshot, uint32_t first, unsigned n,
                          uint64_t *values)
{
    uint16_t addr[4u * FAST_ROWS];
    uint32_t data[4u * FAST_ROWS];
    uint32_t row;
    uint32_t end = first + n;
    uint32_t status;
    unsigned i;
    unsigned rows;
    int rc;
    if (n == 0) {
        return ITA_OK;
    }
    if (!snapshot) {
        /* FAST_CTRL: the counter rows, both counters per step. */
        rc = ita_reg_write(dev, REG(FAST_CTRL),
                           ((uint32_t)ITA_TBL_COUNTER << ITA_REGS__FAST_CTRL__TABLE_ID_bp) |
                               (2u << ITA_REGS__FAST_CTRL__STEP_bp) |
                               (3u << ITA_REGS__FAST_CTRL__LAST_WORD_bp));
        if (rc != ITA_OK) {
            return rc;
        }
    }
    for (row = first & ~1u; row < end;) {
        uint32_t run_first = row;
        /* A run of rows that are counters, up to FAST_ROWS: k = 6, 7 end it. */
        for (rows = 0; rows < FAST_ROWS && row < end; rows++, row += 2u) {
            if (row < CNT_REASON_REGION && (row & CNT_KIND_MASK) >= CNT_KINDS) {
                break;
            }
        }
        if (rows == 0) {
            row += 2u;
            continue;
        }
        for (i = 0; i < 4u * rows; i++) {
            addr[i] = snapshot ? (uint16_t)(ITA_SNAP_WINDOW_BASE + 8u * run_first + 4u * i)
                               : (uint16_t)(REG(FAST_RDATA) + 4u * (i % 4u));
        }
        if (!snapshot) {
            rc = ita_reg_write(dev, REG(FAST_INDEX), run_first);
            if (rc != ITA_OK) {
                return rc;
            }
        }
        rc = read_many(dev, addr, 4u * rows, data);
        if (rc != ITA_OK) {
            /* The status of the row that failed (the last row read). */
            if (ita_reg_read(dev, REG(FAST_STATUS), &status) == ITA_OK) {
                status = (status & ITA_REGS__FAST_STATUS__STATUS_bm) >>
                         ITA_REGS__FAST_STATUS__STATUS_bp;
                if (status != ITA_TBL_OK) {
                    return ITA_ERR_TBL_BASE - (int)status;
                }
            }
            return rc;
        }
        for (i = 0; i < 2u * rows; i++) {
            uint32_t index = run_first + i;
            if (index >= first && index < end) {
                values[index - first] = ((uint64_t)data[2u * i + 1u] << 32) | data[2u * i];
            }
        }
    }
    /* The indices between runs (k = 6, 7) are no counters. */
    for (i = 0; i < n; i++) {
        uint32_t index = first + i;
        if (index < CNT_REASON_REGION && (index & CNT_KIND_MASK) >= CNT_KINDS) {
            values[i] = 0;
        }
    }
    return ITA_OK;
}

int ita_queue_stop(const ita_dev_t *dev, unsigned qid, int stop)
{
    uint16_t addr;
    uint32_t word;
    uint32_t bit;
    int rc;
    if (qid >= (dev->num_ports + 1u) * dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    addr = (uint16_t)(REG(QUEUE_STOP) + 4u * (qid / 32u));
    bit = 1u << (qid % 32u);
    rc = ita_reg_read(dev, addr, &word);
    if (rc != ITA_OK) {
        return rc;
    }
    word = stop ? (word | bit) : (word & ~bit);
    return ita_reg_write(dev, addr, word);
}

int ita_queue_flush(const ita_dev_t *dev, unsigned qid, unsigned max_polls, uint32_t *released)
{
    uint32_t st;
    unsigned polls;
    int rc;
    if (qid >= (dev->num_ports + 1u) * dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_write(dev, REG(FLUSH_CTRL),
                       ITA_REGS__FLUSH_CTRL__GO_bm | (qid & ITA_REGS__FLUSH_CTRL__QUEUE_bm));
    if (rc != ITA_OK) {
        return rc;
    }
    for (polls = 0; polls < max_polls; polls++) {
        rc = ita_reg_read(dev, REG(FLUSH_STATUS), &st);
        if (rc != ITA_OK) {
            return rc;
        }
        if ((st & ITA_REGS__FLUSH_STATUS__DONE_bm) != 0) {
            if (released != NULL) {
                *released = (st & ITA_REGS__FLUSH_STATUS__PACKETS_bm) >>
                            ITA_REGS__FLUSH_STATUS__PACKETS_bp;
            }
            return (st & ITA_REGS__FLUSH_STATUS__REFUSED_bm) ? ITA_ERR_REFUSED : ITA_OK;
        }
    }
    return ITA_ERR_BUSY;
}

int ita_queue_state(const ita_dev_t *dev, unsigned qid, ita_queue_state_t *state,
                    ita_tbl_status_t *status)
{
    ita_tbl_result_t result;
    int rc;
    rc = ita_tbl_access(dev, ITA_TBL_QUEUE, ITA_OP_READ, qid, NULL, 0, 4, &result);
    if (status != NULL) {
        *status = result.status;
    }
    state->head = (uint16_t)FIELD_GET(ITA_TABLES__QUEUE__W0__HEAD, result.rdata[0]);
    state->tail = (uint16_t)FIELD_GET(ITA_TABLES__QUEUE__W0__TAIL, result.rdata[0]);
    state->bytes = FIELD_GET(ITA_TABLES__QUEUE__W1__BYTES, result.rdata[1]);
    state->packets = (uint16_t)FIELD_GET(ITA_TABLES__QUEUE__W2__PACKETS, result.rdata[2]);
    state->cells = FIELD_GET(ITA_TABLES__QUEUE__W2__CELLS_LO, result.rdata[2]) |
                   (FIELD_GET(ITA_TABLES__QUEUE__W3__CELLS_HI, result.rdata[3])
                    << ITA_TABLES__QUEUE__W2__CELLS_LO_bw);
    return rc;
}

int ita_queue_set_counts(const ita_dev_t *dev, unsigned qid, uint32_t packets, uint32_t bytes,
                         uint32_t cells, ita_tbl_status_t *status)
{
    ita_tbl_result_t result;
    uint32_t w[4] = {0, 0, 0, 0};
    int rc;
    w[1] = bytes;
    w[2] = (packets << ITA_TABLES__QUEUE__W2__PACKETS_bp) & ITA_TABLES__QUEUE__W2__PACKETS_bm;
    w[2] |= (cells << ITA_TABLES__QUEUE__W2__CELLS_LO_bp) & ITA_TABLES__QUEUE__W2__CELLS_LO_bm;
    w[3] = (cells >> ITA_TABLES__QUEUE__W2__CELLS_LO_bw) & ITA_TABLES__QUEUE__W3__CELLS_HI_bm;
    rc = ita_tbl_access(dev, ITA_TBL_QUEUE, ITA_OP_WRITE, qid, w, 4, 0, &result);
    if (status != NULL) {
        *status = result.status;
    }
    return rc;
}

/* Status words of TBL_FREE_LIST before the return word (free rows of each bank, stalls). */
#define ITA_FREE_LIST_STATUS_WORDS 3u
#define ITA_CELL_BYTES 64u

int ita_free_list_return(const ita_dev_t *dev, uint32_t cell, ita_tbl_status_t *status)
{
    ita_tbl_result_t result;
    uint32_t w[4] = {0, 0, 0, 0};
    uint32_t buffer_bytes = 0;
    int rc;
    rc = ita_reg_read(dev, REG(CFG_BUFFER), &buffer_bytes);
    if (rc != ITA_OK) {
        return rc;
    }
    w[0] = (cell << ITA_TABLES__FREE_LIST_RETURN__W0__CELL_bp) &
           ITA_TABLES__FREE_LIST_RETURN__W0__CELL_bm;
    rc = ita_tbl_access(dev, ITA_TBL_FREE_LIST, ITA_OP_WRITE,
                        buffer_bytes / ITA_CELL_BYTES + ITA_FREE_LIST_STATUS_WORDS, w, 1, 0,
                        &result);
    if (status != NULL) {
        *status = result.status;
    }
    return rc;
}

int ita_irq_enable(const ita_dev_t *dev, uint32_t mask)
{
    return ita_reg_write(dev, REG(IRQ_ENABLE), mask & ITA_IRQ_ALL);
}

int ita_irq_service(const ita_dev_t *dev, uint32_t *pending)
{
    uint32_t status;
    int rc;
    rc = ita_reg_read(dev, REG(IRQ_STATUS), &status);
    if (rc != ITA_OK) {
        return rc;
    }
    *pending = status & ITA_IRQ_ALL;
    if (*pending != 0) {
        rc = ita_reg_write(dev, REG(IRQ_STATUS), *pending);
    }
    return rc;
}

int ita_free_cells(const ita_dev_t *dev, uint32_t *cells)
{
    uint32_t value = 0;
    int rc;
    rc = ita_reg_read(dev, REG(FREE_CELLS), &value);
    *cells = (value & ITA_REGS__FREE_CELLS__CELLS_bm) >> ITA_REGS__FREE_CELLS__CELLS_bp;
    return rc;
}

int ita_port_config(const ita_dev_t *dev, unsigned port, int enable, int learn, uint16_t vid)
{
    uint32_t ctrl;
    int rc;
    if (port > dev->num_ports) {
        return ITA_ERR_ARG;
    }
    ctrl = (enable ? ITA_REGS__PORTX__PORT_CTRL__ENABLE_bm : 0u) |
           (learn ? ITA_REGS__PORTX__PORT_CTRL__LEARN_ENABLE_bm : 0u);
    rc = ita_reg_write(dev, REG_PORT(port, PORT_CTRL), ctrl);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG_PORT(port, PORT_VLAN),
                         vid & ITA_REGS__PORTX__PORT_VLAN__DEFAULT_VID_bm);
}

int ita_port_learning(const ita_dev_t *dev, unsigned port, int learn, int move_trap,
                      uint16_t limit)
{
    uint32_t ctrl;
    int rc;
    if (port > dev->num_ports) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_read(dev, REG_PORT(port, PORT_CTRL), &ctrl);
    if (rc != ITA_OK) {
        return rc;
    }
    ctrl &= ~(ITA_REGS__PORTX__PORT_CTRL__LEARN_ENABLE_bm | ITA_REGS__PORTX__PORT_CTRL__MOVE_TRAP_bm);
    ctrl |= (learn ? ITA_REGS__PORTX__PORT_CTRL__LEARN_ENABLE_bm : 0u) |
            (move_trap ? ITA_REGS__PORTX__PORT_CTRL__MOVE_TRAP_bm : 0u);
    rc = ita_reg_write(dev, REG_PORT(port, PORT_CTRL), ctrl);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG_PORT(port, PORT_LEARN_LIMIT),
                         ((uint32_t)limit << ITA_REGS__PORTX__PORT_LEARN_LIMIT__LIMIT_bp) &
                             ITA_REGS__PORTX__PORT_LEARN_LIMIT__LIMIT_bm);
}

int ita_port_learned(const ita_dev_t *dev, unsigned port, uint32_t *entries)
{
    uint32_t value;
    int rc;
    if (port > dev->num_ports) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_read(dev, REG_PORT(port, PORT_LEARN_LIMIT), &value);
    *entries = (value & ITA_REGS__PORTX__PORT_LEARN_LIMIT__LEARNED_bm) >>
               ITA_REGS__PORTX__PORT_LEARN_LIMIT__LEARNED_bp;
    return rc;
}

/* AGE_TIME units per second: 625e6 core cycles / 1024 = 610351.5625. */
#define ITA_AGE_UNITS_PER_S_X16 9765625u /* 16 times the units per second */
#define ITA_AGE_MAX_S 7036u

int ita_aging_config(const ita_dev_t *dev, int enable, uint32_t seconds)
{
    uint64_t units;
    int rc;
    if (seconds > ITA_AGE_MAX_S) {
        return ITA_ERR_ARG;
    }
    units = ((uint64_t)seconds * ITA_AGE_UNITS_PER_S_X16 + 8u) / 16u;
    rc = ita_reg_write(dev, REG(AGE_TIME), (uint32_t)units & ITA_REGS__AGE_TIME__UNITS_bm);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(AGE_CTRL), enable ? ITA_REGS__AGE_CTRL__ENABLE_bm : 0u);
}

int ita_learn_counter(const ita_dev_t *dev, ita_learn_event_t event, uint32_t *value)
{
    if ((unsigned)event > (unsigned)ITA_AGE_SWEEPS) {
        return ITA_ERR_ARG;
    }
    return ita_reg_read(dev, (uint16_t)(REG(LEARN_NEW) + 4u * (unsigned)event), value);
}

/* TBL_SCHED index ranges (egress scheduler chapter, "TBL_SCHED"); the entry layout is
 * ITA_TABLES__SCHED of the register header. */
#define SCHED_INDEX_QUEUE 0x000u
#define SCHED_INDEX_PORT 0x100u
#define SCHED_INDEX_GROUP 0x200u
#define SCHED_RATE_MAX FIELD_MAX(ITA_TABLES__SCHED__W1__RATE)
#define SCHED_TIMEBASE_MIN 8u   /* SCHED_TIMEBASE values below it act as it */

int ita_sched_config(const ita_dev_t *dev, unsigned period, unsigned shaper_overhead,
                     unsigned dwrr_overhead, unsigned quantum_shift)
{
    uint32_t overhead;
    int rc;
    rc = ita_reg_write(dev, REG(SCHED_TIMEBASE),
                       ((uint32_t)period << ITA_REGS__SCHED_TIMEBASE__PERIOD_bp) &
                           ITA_REGS__SCHED_TIMEBASE__PERIOD_bm);
    if (rc != ITA_OK) {
        return rc;
    }
    overhead = (((uint32_t)shaper_overhead << ITA_REGS__SCHED_OVERHEAD__SHAPER_bp) &
                ITA_REGS__SCHED_OVERHEAD__SHAPER_bm) |
               (((uint32_t)dwrr_overhead << ITA_REGS__SCHED_OVERHEAD__DWRR_bp) &
                ITA_REGS__SCHED_OVERHEAD__DWRR_bm);
    rc = ita_reg_write(dev, REG(SCHED_OVERHEAD), overhead);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(SCHED_QUANTUM),
                         ((uint32_t)quantum_shift << ITA_REGS__SCHED_QUANTUM__SHIFT_bp) &
                             ITA_REGS__SCHED_QUANTUM__SHIFT_bm);
}

uint32_t ita_sched_rate(uint64_t rate_bps, uint64_t core_hz, unsigned period)
{
    /* rate_bps = rate * 8 * core_hz / (period * 2^13) */
    uint64_t eff_period = (period < SCHED_TIMEBASE_MIN) ? SCHED_TIMEBASE_MIN : period;
    uint64_t den = 8u * core_hz;
    uint64_t rate;
    if (period == 0u || core_hz == 0u) {
        return 0u;
    }
    rate = (rate_bps * eff_period * 8192u + den / 2u) / den;
    return (uint32_t)(rate > SCHED_RATE_MAX ? SCHED_RATE_MAX : rate);
}

/* A signed field of width bits (at most 32) as a signed value. */
static int32_t sign_extend(uint32_t value, unsigned width)
{
    uint32_t sign = 1u << (width - 1u);
    uint32_t low = (width >= 32u) ? value : (value & ((sign << 1) - 1u));
    return (int32_t)(low ^ sign) - (int32_t)sign;
}

static void shaper_pack(const ita_shaper_t *shaper, uint32_t words[4])
{
    if (shaper != NULL) {
        words[0] |= FIELD_PUT(ITA_TABLES__SCHED__W0__ENABLE, shaper->enable ? 1u : 0u);
        words[1] = FIELD_PUT(ITA_TABLES__SCHED__W1__RATE, shaper->rate);
        words[2] = FIELD_PUT(ITA_TABLES__SCHED__W2__BURST, shaper->burst);
    }
}

static int sched_write(const ita_dev_t *dev, uint32_t index, const uint32_t words[4])
{
    ita_tbl_result_t result;
    return ita_tbl_access(dev, ITA_TBL_SCHED, ITA_OP_WRITE, index, words, 3u, 0u, &result);
}

int ita_sched_queue(const ita_dev_t *dev, unsigned port, unsigned queue, int dwrr,
                    unsigned weight, const ita_shaper_t *shaper)
{
    uint32_t words[4] = {0u, 0u, 0u, 0u};
    if (port > dev->num_ports || queue >= dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    words[0] = FIELD_PUT(ITA_TABLES__SCHED__W0__WEIGHT, weight) |
               FIELD_PUT(ITA_TABLES__SCHED__W0__DWRR, dwrr ? 1u : 0u);
    shaper_pack(shaper, words);
    return sched_write(dev, SCHED_INDEX_QUEUE + port * dev->queues_per_port + queue, words);
}

int ita_sched_port(const ita_dev_t *dev, unsigned port, const ita_shaper_t *shaper)
{
    uint32_t words[4] = {0u, 0u, 0u, 0u};
    if (port > dev->num_ports) {
        return ITA_ERR_ARG;
    }
    shaper_pack(shaper, words);
    return sched_write(dev, SCHED_INDEX_PORT + port, words);
}

int ita_sched_group(const ita_dev_t *dev, unsigned port, unsigned level,
                    const ita_shaper_t *shaper)
{
    uint32_t words[4] = {0u, 0u, 0u, 0u};
    if (port > dev->num_ports || level > dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    words[0] = FIELD_PUT(ITA_TABLES__SCHED__W0__DWRR_LEVEL, level);
    shaper_pack(shaper, words);
    return sched_write(dev, SCHED_INDEX_GROUP + port, words);
}

int ita_sched_queue_state(const ita_dev_t *dev, unsigned port, unsigned queue,
                          int32_t *deficit, int32_t *tokens)
{
    ita_tbl_result_t result;
    int rc;
    if (port > dev->num_ports || queue >= dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    rc = ita_tbl_access(dev, ITA_TBL_SCHED, ITA_OP_READ,
                        SCHED_INDEX_QUEUE + port * dev->queues_per_port + queue, NULL, 0u, 4u,
                        &result);
    if (rc != ITA_OK) {
        return rc;
    }
    *deficit = sign_extend(FIELD_GET(ITA_TABLES__SCHED__W2__DEFICIT, result.rdata[2]),
                           ITA_TABLES__SCHED__W2__DEFICIT_bw);
    *tokens = sign_extend(FIELD_GET(ITA_TABLES__SCHED__W3__TOKENS, result.rdata[3]),
                          ITA_TABLES__SCHED__W3__TOKENS_bw);
    return ITA_OK;
}

/* ---------------------------------------------------------------------------------------- */
/* Routing                                                                                   */
/* ---------------------------------------------------------------------------------------- */

#define ITA_L3_READY_ALL                                                   \
    (ITA_REGS__L3_STATUS__V4_READY_bm | ITA_REGS__L3_STATUS__V6_READY_bm | \
     ITA_REGS__L3_STATUS__NH_READY_bm)
/* TBL_ROUTE_V4 and TBL_ROUTE_V6 share one layout (ITA_TABLES__ROUTE_V4, __ROUTE_V6). */
#define ROUTE_LEN_MAX FIELD_MAX(ITA_TABLES__ROUTE_V4__W2__LEN)
static_assert(ITA_TABLES__ROUTE_V4__W2__LEN_bm == ITA_TABLES__ROUTE_V6__W2__LEN_bm &&
                   ITA_TABLES__ROUTE_V4__W2__NEXTHOP_bm == ITA_TABLES__ROUTE_V6__W2__NEXTHOP_bm &&
                   ITA_TABLES__ROUTE_V4__W0__KEY_LO_bw == ITA_TABLES__ROUTE_V6__W0__KEY_LO_bw,
               "the two route tables share one layout");

int ita_l3_wait_ready(const ita_dev_t *dev, unsigned max_polls)
{
    uint32_t value = 0;
    int rc;
    for (unsigned poll = 0; poll < max_polls; poll++) {
        rc = ita_reg_read(dev, REG(L3_STATUS), &value);
        if (rc != ITA_OK) {
            return rc;
        }
        if ((value & ITA_L3_READY_ALL) == ITA_L3_READY_ALL) {
            return ITA_OK;
        }
    }
    return ITA_ERR_BUSY;
}

int ita_router_mac_set(const ita_dev_t *dev, unsigned port, uint64_t mac)
{
    uint16_t base;
    int rc;
    if (port > dev->num_ports) {
        return ITA_ERR_ARG;
    }
    base = (uint16_t)(offsetof(ita_regs_t, ROUTER_MAC) +
                      (size_t)port * sizeof(ita_regs__ROUTER_MACx_t));
    rc = ita_reg_write(dev, base + (uint16_t)offsetof(ita_regs__ROUTER_MACx_t, ROUTER_MAC_LO),
                       (uint32_t)mac);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, base + (uint16_t)offsetof(ita_regs__ROUTER_MACx_t, ROUTER_MAC_HI),
                         FIELD_PUT(ITA_REGS__ROUTER_MACX__ROUTER_MAC_HI__MAC_HI,
                                   mac >> ITA_REGS__ROUTER_MACX__ROUTER_MAC_LO__MAC_LO_bw));
}

int ita_l3_config(const ita_dev_t *dev, uint32_t l3_ctrl, uint32_t router_ipv4,
                  const uint32_t router_ipv6[4])
{
    int rc;
    rc = ita_reg_write(dev, REG(ROUTER_IPV4), router_ipv4);
    for (unsigned word = 0; word < 4 && rc == ITA_OK; word++) {
        rc = ita_reg_write(dev, (uint16_t)(REG(ROUTER_IPV6) + 4u * word),
                           router_ipv6 != NULL ? router_ipv6[word] : 0u);
    }
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(L3_CTRL), l3_ctrl);
}

/* One route access; *installed receives the family's prefix count and *nexthop the next hop
 * of a search (either may be NULL). */
static int route_access(const ita_dev_t *dev, ita_tbl_op_t op, int ipv6, uint64_t key,
                        unsigned len, uint16_t nexthop_in, uint32_t *installed,
                        uint16_t *nexthop, ita_tbl_status_t *status)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    uint32_t words[4];
    int rc;
    if (len > ROUTE_LEN_MAX) {
        return ITA_ERR_ARG;
    }
    words[0] = FIELD_PUT(ITA_TABLES__ROUTE_V4__W0__KEY_LO, key);
    words[1] = FIELD_PUT(ITA_TABLES__ROUTE_V4__W1__KEY_HI, key >> ITA_TABLES__ROUTE_V4__W0__KEY_LO_bw);
    words[2] = FIELD_PUT(ITA_TABLES__ROUTE_V4__W2__LEN, len) |
               FIELD_PUT(ITA_TABLES__ROUTE_V4__W2__NEXTHOP, nexthop_in);
    words[3] = 0;
    rc = ita_tbl_access(dev, ipv6 ? ITA_TBL_ROUTE_V6 : ITA_TBL_ROUTE_V4, op, 0, words, 3, 3,
                        &result);
    if (status != NULL) {
        *status = result.status;
    }
    if (installed != NULL) {
        *installed = result.result_index;
    }
    if (nexthop != NULL) {
        *nexthop = (uint16_t)FIELD_GET(ITA_TABLES__ROUTE_V4__W2__NEXTHOP, result.rdata[2]);
    }
    return rc;
}

int ita_route_add(const ita_dev_t *dev, const ita_route_t *route, uint32_t *installed,
                  ita_tbl_status_t *status)
{
    return route_access(dev, ITA_OP_INSERT, route->ipv6, route->key, route->len, route->nexthop,
                        installed, NULL, status);
}

int ita_route_delete(const ita_dev_t *dev, int ipv6, uint64_t key, unsigned len,
                     uint32_t *installed, ita_tbl_status_t *status)
{
    return route_access(dev, ITA_OP_DELETE, ipv6, key, len, 0, installed, NULL, status);
}

int ita_route_lookup(const ita_dev_t *dev, int ipv6, uint64_t key, unsigned len,
                     uint16_t *nexthop, ita_tbl_status_t *status)
{
    return route_access(dev, ITA_OP_SEARCH, ipv6, key, len, 0, NULL, nexthop, status);
}

/* TBL_NEXTHOP entry (layout ITA_TABLES__NEXTHOP of the register header). An NH_GROUP entry names
 * its group in the low bits of the destination MAC, as many as a MAC entry's group has. */
#define NH_GROUP_MAX FIELD_MAX(ITA_TABLES__MAC__W2__GROUP)

static void nexthop_pack(const ita_nexthop_t *nh, uint32_t words[4])
{
    uint32_t dmac_lo = (uint32_t)nh->dmac;
    if (nh->action == ITA_NH_GROUP) {
        dmac_lo = (dmac_lo & ~NH_GROUP_MAX) | (nh->group & NH_GROUP_MAX);
    }
    words[0] = FIELD_PUT(ITA_TABLES__NEXTHOP__W0__ACTION, nh->action) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W0__VLAN_OP, nh->vlan_op) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W0__PORT, nh->port) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W0__VLAN_VID, nh->vid) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W0__MPLS_OP, nh->mpls_op) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W0__MPLS_TWO, nh->mpls_two ? 1u : 0u) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W0__VLAN_TPID, nh->vlan_qinq ? 1u : 0u) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W0__LABEL0_LO, nh->label0);
    words[1] = FIELD_PUT(ITA_TABLES__NEXTHOP__W1__LABEL0_HI,
                         nh->label0 >> ITA_TABLES__NEXTHOP__W0__LABEL0_LO_bw) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W1__LABEL1, nh->label1);
    words[2] = FIELD_PUT(ITA_TABLES__NEXTHOP__W2__DMAC_LO, dmac_lo);
    words[3] = FIELD_PUT(ITA_TABLES__NEXTHOP__W3__DMAC_HI,
                         nh->dmac >> ITA_TABLES__NEXTHOP__W2__DMAC_LO_bw) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W3__VLAN_PCP, nh->vlan_pcp) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W3__VLAN_DEI, nh->vlan_dei ? 1u : 0u) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W3__MPLS_TC, nh->mpls_tc) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W3__MPLS_TTL_SET, nh->mpls_ttl_set ? 1u : 0u) |
               FIELD_PUT(ITA_TABLES__NEXTHOP__W3__MPLS_TTL, nh->mpls_ttl);
}

static void nexthop_unpack(const uint32_t words[4], ita_nexthop_t *nh)
{
    uint64_t dmac_hi = FIELD_GET(ITA_TABLES__NEXTHOP__W3__DMAC_HI, words[3]);
    nh->action = FIELD_GET(ITA_TABLES__NEXTHOP__W0__ACTION, words[0]);
    nh->vlan_op = FIELD_GET(ITA_TABLES__NEXTHOP__W0__VLAN_OP, words[0]);
    nh->port = FIELD_GET(ITA_TABLES__NEXTHOP__W0__PORT, words[0]);
    nh->vid = (uint16_t)FIELD_GET(ITA_TABLES__NEXTHOP__W0__VLAN_VID, words[0]);
    nh->mpls_op = FIELD_GET(ITA_TABLES__NEXTHOP__W0__MPLS_OP, words[0]);
    nh->mpls_two = (int)FIELD_GET(ITA_TABLES__NEXTHOP__W0__MPLS_TWO, words[0]);
    nh->vlan_qinq = (int)FIELD_GET(ITA_TABLES__NEXTHOP__W0__VLAN_TPID, words[0]);
    nh->label0 = FIELD_GET(ITA_TABLES__NEXTHOP__W0__LABEL0_LO, words[0]) |
                 (FIELD_GET(ITA_TABLES__NEXTHOP__W1__LABEL0_HI, words[1])
                  << ITA_TABLES__NEXTHOP__W0__LABEL0_LO_bw);
    nh->label1 = FIELD_GET(ITA_TABLES__NEXTHOP__W1__LABEL1, words[1]);
    nh->dmac = (dmac_hi << ITA_TABLES__NEXTHOP__W2__DMAC_LO_bw) |
               FIELD_GET(ITA_TABLES__NEXTHOP__W2__DMAC_LO, words[2]);
    nh->group = (nh->action == ITA_NH_GROUP) ? ((uint32_t)nh->dmac & NH_GROUP_MAX) : 0u;
    nh->vlan_pcp = FIELD_GET(ITA_TABLES__NEXTHOP__W3__VLAN_PCP, words[3]);
    nh->vlan_dei = (int)FIELD_GET(ITA_TABLES__NEXTHOP__W3__VLAN_DEI, words[3]);
    nh->mpls_tc = FIELD_GET(ITA_TABLES__NEXTHOP__W3__MPLS_TC, words[3]);
    nh->mpls_ttl_set = (int)FIELD_GET(ITA_TABLES__NEXTHOP__W3__MPLS_TTL_SET, words[3]);
    nh->mpls_ttl = FIELD_GET(ITA_TABLES__NEXTHOP__W3__MPLS_TTL, words[3]);
}

int ita_parse_depth_policy(const ita_dev_t *dev, int drop)
{
    return ita_reg_write(dev, REG(PARSE_CTRL), drop ? ITA_REGS__PARSE_CTRL__DEPTH_DROP_bm : 0u);
}

int ita_edit_port_set(const ita_dev_t *dev, unsigned port, int untag_default)
{
    if (port > dev->num_ports) {
        return ITA_ERR_ARG;
    }
    return ita_reg_write(dev,
                         (uint16_t)(offsetof(ita_regs_t, EDIT_PORT) + (size_t)port * 4u),
                         untag_default ? ITA_REGS__EDIT_PORTX__UNTAG_DEFAULT_bm : 0u);
}

int ita_edit_port_get(const ita_dev_t *dev, unsigned port, int *untag_default)
{
    uint32_t value = 0;
    int rc;
    if (port > dev->num_ports || untag_default == NULL) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_read(dev, (uint16_t)(offsetof(ita_regs_t, EDIT_PORT) + (size_t)port * 4u),
                      &value);
    *untag_default = (int)((value & ITA_REGS__EDIT_PORTX__UNTAG_DEFAULT_bm) != 0u);
    return rc;
}

int ita_edit_ctrl_set(const ita_dev_t *dev, int uniform)
{
    return ita_reg_write(dev, REG(EDIT_CTRL),
                         uniform ? ITA_REGS__EDIT_CTRL__MPLS_TTL_UNIFORM_bm : 0u);
}

int ita_edit_ctrl_get(const ita_dev_t *dev, int *uniform)
{
    uint32_t value = 0;
    int rc;
    if (uniform == NULL) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_read(dev, REG(EDIT_CTRL), &value);
    *uniform = (int)((value & ITA_REGS__EDIT_CTRL__MPLS_TTL_UNIFORM_bm) != 0u);
    return rc;
}

int ita_nexthop_write(const ita_dev_t *dev, uint32_t index, const ita_nexthop_t *nh,
                      ita_tbl_status_t *status)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    uint32_t words[4];
    int rc;
    nexthop_pack(nh, words);
    rc = ita_tbl_access(dev, ITA_TBL_NEXTHOP, ITA_OP_WRITE, index, words, 4, 0, &result);
    if (status != NULL) {
        *status = result.status;
    }
    return rc;
}

int ita_nexthop_read(const ita_dev_t *dev, uint32_t index, ita_nexthop_t *nh,
                     ita_tbl_status_t *status)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    int rc;
    rc = ita_tbl_access(dev, ITA_TBL_NEXTHOP, ITA_OP_READ, index, NULL, 0, 4, &result);
    if (status != NULL) {
        *status = result.status;
    }
    if (nh != NULL) {
        nexthop_unpack(result.rdata, nh);
    }
    return rc;
}

/* ------------------------------------------------------------------------------------------ */
/* 802.1Q bridging                                                                            */
/* ------------------------------------------------------------------------------------------ */

int ita_vlan_write(const ita_dev_t *dev, unsigned vid, const ita_vlan_t *vlan,
                   ita_tbl_status_t *status)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    uint32_t words[4] = {0, 0, 0, 0};
    int rc;
    if (vlan == NULL) {
        return ITA_ERR_ARG;
    }
    words[0] = ((vlan->member << ITA_TABLES__VLAN__W0__MEMBER_bp) &
                ITA_TABLES__VLAN__W0__MEMBER_bm) |
               ((vlan->untagged << ITA_TABLES__VLAN__W0__UNTAGGED_bp) &
                ITA_TABLES__VLAN__W0__UNTAGGED_bm) |
               (vlan->learn ? ITA_TABLES__VLAN__W0__LEARN_bm : 0u);
    rc = ita_tbl_access(dev, ITA_TBL_VLAN, ITA_OP_WRITE, vid, words, 1, 0, &result);
    if (status != NULL) {
        *status = result.status;
    }
    return rc;
}

int ita_vlan_read(const ita_dev_t *dev, unsigned vid, ita_vlan_t *vlan, ita_tbl_status_t *status)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    int rc;
    rc = ita_tbl_access(dev, ITA_TBL_VLAN, ITA_OP_READ, vid, NULL, 0, 1, &result);
    if (status != NULL) {
        *status = result.status;
    }
    if (vlan != NULL) {
        vlan->member = (result.rdata[0] & ITA_TABLES__VLAN__W0__MEMBER_bm) >>
                       ITA_TABLES__VLAN__W0__MEMBER_bp;
        vlan->untagged = (result.rdata[0] & ITA_TABLES__VLAN__W0__UNTAGGED_bm) >>
                         ITA_TABLES__VLAN__W0__UNTAGGED_bp;
        vlan->learn = (result.rdata[0] & ITA_TABLES__VLAN__W0__LEARN_bm) != 0u;
    }
    return rc;
}

int ita_vlan_enable(const ita_dev_t *dev, int enable)
{
    return ita_reg_write(dev, REG(VLAN_CTRL), enable ? ITA_REGS__VLAN_CTRL__ENABLE_bm : 0u);
}

/* ------------------------------------------------------------------------------------------ */
/* Flow hash, ECMP and link aggregation                                                       */
/* ------------------------------------------------------------------------------------------ */

int ita_hash_config(const ita_dev_t *dev, uint32_t seed, uint32_t fields, int symmetric)
{
    int rc;
    rc = ita_reg_write(dev, REG(HASH_SEED), seed);
    if (rc != ITA_OK) {
        return rc;
    }
    rc = ita_reg_write(dev, REG(HASH_FIELDS), fields & ITA_REGS__HASH_FIELDS__FIELDS_bm);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(HASH_CTRL), symmetric ? ITA_REGS__HASH_CTRL__SYMMETRIC_bm : 0u);
}

/* One-word table write; status (optional) takes the block's answer. */
static int lb_write(const ita_dev_t *dev, ita_table_t table, uint32_t index, uint32_t word,
                    ita_tbl_status_t *status)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    uint32_t words[4] = {0, 0, 0, 0};
    int rc;
    words[0] = word;
    rc = ita_tbl_access(dev, table, ITA_OP_WRITE, index, words, 1, 0, &result);
    if (status != NULL) {
        *status = result.status;
    }
    return rc;
}

int ita_ecmp_member_write(const ita_dev_t *dev, uint32_t index, unsigned nexthop, unsigned port,
                          int enable, ita_tbl_status_t *status)
{
    uint32_t w;
    w = ((nexthop << ITA_TABLES__ECMP_GROUP__W0__NEXTHOP_bp) &
         ITA_TABLES__ECMP_GROUP__W0__NEXTHOP_bm) |
        ((port << ITA_TABLES__ECMP_GROUP__W0__PORT_bp) & ITA_TABLES__ECMP_GROUP__W0__PORT_bm) |
        (enable ? ITA_TABLES__ECMP_GROUP__W0__ENABLE_bm : 0u);
    return lb_write(dev, ITA_TBL_ECMP_GROUP, index, w, status);
}

int ita_ecmp_bucket_write(const ita_dev_t *dev, uint32_t index, unsigned member,
                          ita_tbl_status_t *status)
{
    return lb_write(dev, ITA_TBL_ECMP_BUCKET, index,
                    (member << ITA_TABLES__ECMP_BUCKET__W0__MEMBER_bp) &
                        ITA_TABLES__ECMP_BUCKET__W0__MEMBER_bm,
                    status);
}

int ita_lag_member_write(const ita_dev_t *dev, uint32_t index, unsigned port, int enable,
                         ita_tbl_status_t *status)
{
    uint32_t w;
    w = ((port << ITA_TABLES__LAG_GROUP__W0__PORT_bp) & ITA_TABLES__LAG_GROUP__W0__PORT_bm) |
        (enable ? ITA_TABLES__LAG_GROUP__W0__ENABLE_bm : 0u);
    return lb_write(dev, ITA_TBL_LAG_GROUP, index, w, status);
}

int ita_lag_bucket_write(const ita_dev_t *dev, uint32_t index, unsigned member,
                         ita_tbl_status_t *status)
{
    return lb_write(dev, ITA_TBL_LAG_BUCKET, index,
                    (member << ITA_TABLES__LAG_BUCKET__W0__MEMBER_bp) &
                        ITA_TABLES__LAG_BUCKET__W0__MEMBER_bm,
                    status);
}

int ita_lag_member_disable(const ita_dev_t *dev, unsigned group, uint32_t members)
{
    if (group >= sizeof(((ita_regs_t *)0)->LAG_MEMBER_DISABLE) / sizeof(uint32_t)) {
        return ITA_ERR_ARG;
    }
    return ita_reg_write(dev, (uint16_t)(REG(LAG_MEMBER_DISABLE) + 4u * group),
                         members & ITA_REGS__LAG_MEMBER_DISABLEX__DISABLE_bm);
}

/* ------------------------------------------------------------------------------------------ */
/* Multicast groups, flooding and mirroring                                                   */
/* ------------------------------------------------------------------------------------------ */

/* TBL_MAC destination actions: mcast, group and mirror of word 2 (ITA_TABLES__MAC__W2). */
int ita_mac_insert_action(const ita_dev_t *dev, const ita_mac_entry_t *entry,
                          const ita_mac_action_t *action, uint32_t *index,
                          ita_tbl_status_t *status)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    uint32_t words[4] = {0, 0, 0, 0};
    int rc;
    mac_entry_pack(entry, words);
    if (action != NULL) {
        words[2] |= FIELD_PUT(ITA_TABLES__MAC__W2__MCAST, action->mcast ? 1u : 0u) |
                    FIELD_PUT(ITA_TABLES__MAC__W2__GROUP, action->group) |
                    FIELD_PUT(ITA_TABLES__MAC__W2__MIRROR, action->mirror ? 1u : 0u);
    }
    rc = ita_tbl_access(dev, ITA_TBL_MAC, ITA_OP_INSERT, 0, words, 3, 0, &result);
    if (status != NULL) {
        *status = result.status;
    }
    if (index != NULL) {
        *index = result.result_index;
    }
    return rc;
}

/* TBL_MCAST entries and TBL_MCAST_LIST nodes: layouts ITA_TABLES__MCAST and
 * ITA_TABLES__MCAST_LIST of the register header. */

static int mcast_group_write(const ita_dev_t *dev, unsigned group, uint32_t base, uint32_t count,
                             int prune_ingress)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    uint32_t words[4] = {0, 0, 0, 0};
    words[0] = FIELD_PUT(ITA_TABLES__MCAST__W0__BASE, base) |
               FIELD_PUT(ITA_TABLES__MCAST__W0__COUNT, count) |
               FIELD_PUT(ITA_TABLES__MCAST__W0__PRUNE_INGRESS, prune_ingress ? 1u : 0u);
    return ita_tbl_access(dev, ITA_TBL_MCAST, ITA_OP_WRITE, group, words, 1, 0, &result);
}

static int mcast_group_get(const ita_dev_t *dev, unsigned group, uint32_t *base, uint32_t *count,
                           int *prune_ingress)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    int rc;
    rc = ita_tbl_access(dev, ITA_TBL_MCAST, ITA_OP_READ, group, NULL, 0, 1, &result);
    *base = FIELD_GET(ITA_TABLES__MCAST__W0__BASE, result.rdata[0]);
    *count = FIELD_GET(ITA_TABLES__MCAST__W0__COUNT, result.rdata[0]);
    *prune_ingress = (int)FIELD_GET(ITA_TABLES__MCAST__W0__PRUNE_INGRESS, result.rdata[0]);
    return rc;
}

static int mcast_node_write(const ita_dev_t *dev, uint32_t node, const ita_mcast_member_t *m)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    uint32_t words[4] = {0, 0, 0, 0};
    words[0] = FIELD_PUT(ITA_TABLES__MCAST_LIST__W0__PORT, m->port) |
               FIELD_PUT(ITA_TABLES__MCAST_LIST__W0__QUEUE_ID, m->queue) |
               FIELD_PUT(ITA_TABLES__MCAST_LIST__W0__EDIT_IDX, m->edit_idx);
    return ita_tbl_access(dev, ITA_TBL_MCAST_LIST, ITA_OP_WRITE, node, words, 1, 0, &result);
}

static int mcast_node_read(const ita_dev_t *dev, uint32_t node, ita_mcast_member_t *m)
{
    ita_tbl_result_t result = {ITA_TBL_OK, 0, {0, 0, 0, 0}};
    int rc;
    rc = ita_tbl_access(dev, ITA_TBL_MCAST_LIST, ITA_OP_READ, node, NULL, 0, 1, &result);
    m->port = FIELD_GET(ITA_TABLES__MCAST_LIST__W0__PORT, result.rdata[0]);
    m->queue = FIELD_GET(ITA_TABLES__MCAST_LIST__W0__QUEUE_ID, result.rdata[0]);
    m->edit_idx = (uint16_t)FIELD_GET(ITA_TABLES__MCAST_LIST__W0__EDIT_IDX, result.rdata[0]);
    return rc;
}

static int node_used(const ita_mcast_state_t *state, uint32_t node)
{
    return (int)((state->used[node / 32u] >> (node % 32u)) & 1u);
}

static void nodes_mark(ita_mcast_state_t *state, uint32_t base, uint32_t count, int used)
{
    for (uint32_t node = base; node < base + count; node++) {
        if (used) {
            state->used[node / 32u] |= 1u << (node % 32u);
        } else {
            state->used[node / 32u] &= ~(1u << (node % 32u));
        }
    }
}

/* First run of count free nodes; returns 0 and *base, or ITA_ERR_BUSY. */
static int nodes_alloc(ita_mcast_state_t *state, uint32_t count, uint32_t *base)
{
    uint32_t run = 0;
    for (uint32_t node = 0; node < state->list_nodes; node++) {
        run = node_used(state, node) ? 0u : run + 1u;
        if (run == count) {
            *base = node + 1u - count;
            nodes_mark(state, *base, count, 1);
            return ITA_OK;
        }
    }
    return ITA_ERR_BUSY;
}

/* Writes the members into a new run of nodes, switches the group to it and frees the old run
 * (the group write is answered once no walk reads the old run). */
static int mcast_group_replace(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group,
                               const ita_mcast_member_t *members, uint32_t count,
                               int prune_ingress, uint32_t old_base, uint32_t old_count)
{
    uint32_t base = 0;
    int rc = ITA_OK;
    if (count != 0u) {
        rc = nodes_alloc(state, count, &base);
    }
    for (uint32_t k = 0; k < count && rc == ITA_OK; k++) {
        rc = mcast_node_write(dev, base + k, &members[k]);
    }
    if (rc == ITA_OK) {
        rc = mcast_group_write(dev, group, base, count, prune_ingress);
    }
    if (rc != ITA_OK) {
        if (count != 0u) {
            nodes_mark(state, base, count, 0);
        }
        return rc;
    }
    nodes_mark(state, old_base, old_count, 0);
    return ITA_OK;
}

int ita_mcast_init(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned max_polls)
{
    uint32_t value = 0;
    int rc = ITA_ERR_BUSY;
    for (unsigned poll = 0; poll < max_polls; poll++) {
        rc = ita_reg_read(dev, REG(MCAST_STATUS), &value);
        if (rc != ITA_OK) {
            return rc;
        }
        if ((value & ITA_REGS__MCAST_STATUS__READY_bm) != 0u) {
            break;
        }
        rc = ITA_ERR_BUSY;
    }
    if (rc != ITA_OK) {
        return rc;
    }
    rc = ita_reg_read(dev, REG(CFG_TABLES), &value);
    if (rc != ITA_OK) {
        return rc;
    }
    state->groups = (value & ITA_REGS__CFG_TABLES__GROUPS_bm) >> ITA_REGS__CFG_TABLES__GROUPS_bp;
    rc = ita_reg_read(dev, REG(MCAST_INFO), &value);
    if (rc != ITA_OK) {
        return rc;
    }
    state->list_nodes = (value & ITA_REGS__MCAST_INFO__LIST_NODES_bm) >>
                        ITA_REGS__MCAST_INFO__LIST_NODES_bp;
    state->max_members = (value & ITA_REGS__MCAST_INFO__MAX_NODES_bm) >>
                         ITA_REGS__MCAST_INFO__MAX_NODES_bp;
    if (state->list_nodes > ITA_MCAST_MAX_NODES) {
        return ITA_ERR_ARG;
    }
    for (unsigned word = 0; word < ITA_MCAST_MAX_NODES / 32u; word++) {
        state->used[word] = 0;
    }
    return ITA_OK;
}

/* Empties a group: its entry names no node and its old nodes are freed. */
static int mcast_group_empty(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group,
                             int prune_ingress)
{
    uint32_t base;
    uint32_t count;
    int prune;
    int rc;
    if (group >= state->groups) {
        return ITA_ERR_ARG;
    }
    rc = mcast_group_get(dev, group, &base, &count, &prune);
    if (rc != ITA_OK) {
        return rc;
    }
    return mcast_group_replace(dev, state, group, NULL, 0, prune_ingress, base, count);
}

int ita_mcast_group_create(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group,
                           int prune_ingress)
{
    return mcast_group_empty(dev, state, group, prune_ingress);
}

int ita_mcast_group_read(const ita_dev_t *dev, unsigned group, ita_mcast_member_t *members,
                         unsigned max, unsigned *count, int *prune_ingress)
{
    uint32_t base;
    uint32_t nodes;
    int rc;
    rc = mcast_group_get(dev, group, &base, &nodes, prune_ingress);
    *count = 0;
    for (uint32_t k = 0; k < nodes && rc == ITA_OK; k++) {
        if (k < max) {
            rc = mcast_node_read(dev, base + k, &members[k]);
            *count = k + 1u;
        }
    }
    return rc;
}

int ita_mcast_member_add(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group,
                         const ita_mcast_member_t *member)
{
    ita_mcast_member_t members[16];
    unsigned count = 0;
    uint32_t base;
    uint32_t nodes;
    int prune;
    int rc;
    if (group >= state->groups || member->port > dev->num_ports ||
        member->queue >= dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    rc = mcast_group_get(dev, group, &base, &nodes, &prune);
    if (rc == ITA_OK && nodes >= state->max_members) {
        return ITA_ERR_ARG;
    }
    if (rc == ITA_OK) {
        rc = ita_mcast_group_read(dev, group, members, 16, &count, &prune);
    }
    if (rc != ITA_OK) {
        return rc;
    }
    members[count] = *member;
    return mcast_group_replace(dev, state, group, members, count + 1u, prune, base, nodes);
}

int ita_mcast_member_remove(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group,
                            unsigned port, unsigned queue)
{
    ita_mcast_member_t members[16];
    unsigned count = 0;
    unsigned kept = 0;
    int found = 0;
    uint32_t base;
    uint32_t nodes;
    int prune;
    int rc;
    if (group >= state->groups) {
        return ITA_ERR_ARG;
    }
    rc = mcast_group_get(dev, group, &base, &nodes, &prune);
    if (rc == ITA_OK) {
        rc = ita_mcast_group_read(dev, group, members, 16, &count, &prune);
    }
    if (rc != ITA_OK) {
        return rc;
    }
    for (unsigned k = 0; k < count; k++) {
        if (!found && members[k].port == port && members[k].queue == queue) {
            found = 1;
        } else {
            members[kept++] = members[k];
        }
    }
    if (!found) {
        return ITA_ERR_ARG;
    }
    return mcast_group_replace(dev, state, group, members, kept, prune, base, nodes);
}

int ita_mcast_group_delete(const ita_dev_t *dev, ita_mcast_state_t *state, unsigned group)
{
    return mcast_group_empty(dev, state, group, 0);
}

int ita_flood_config(const ita_dev_t *dev, unsigned mode, int bcast_flood)
{
    if (mode > ITA_FLOOD_VLAN) {
        return ITA_ERR_ARG;
    }
    return ita_reg_write(dev, REG(FLOOD_CTRL),
                         (mode << ITA_REGS__FLOOD_CTRL__MODE_bp) |
                             (bcast_flood ? ITA_REGS__FLOOD_CTRL__BCAST_FLOOD_bm : 0u));
}

int ita_flood_group_set(const ita_dev_t *dev, unsigned port, int enable, unsigned group)
{
    if (port > dev->num_ports) {
        return ITA_ERR_ARG;
    }
    return ita_reg_write(dev, (uint16_t)(REG(FLOOD_GROUP) + 4u * port),
                         ((group << ITA_REGS__FLOOD_GROUPX__GROUP_bp) &
                          ITA_REGS__FLOOD_GROUPX__GROUP_bm) |
                             (enable ? ITA_REGS__FLOOD_GROUPX__ENABLE_bm : 0u));
}

int ita_mirror_config(const ita_dev_t *dev, int enable, unsigned port, unsigned queue,
                      uint32_t ingress_ports)
{
    int rc;
    if (port > dev->num_ports || queue >= dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_write(dev, REG(MIRROR_INGRESS), ingress_ports & ((2u << dev->num_ports) - 1u));
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(MIRROR_CTRL),
                         (port << ITA_REGS__MIRROR_CTRL__PORT_bp) |
                             (queue << ITA_REGS__MIRROR_CTRL__QUEUE_bp) |
                             (enable ? ITA_REGS__MIRROR_CTRL__ENABLE_bm : 0u));
}

/* ---------------------------------------------------------------------------------------- */
/* Observability                                                                            */
/* ---------------------------------------------------------------------------------------- */

/* Field of a register value, by its generated mask and position. */
#define FIELD(value, name) (((value) & name##_bm) >> name##_bp)

int ita_freeze(const ita_dev_t *dev, int set)
{
    return ita_reg_write(dev, REG(FREEZE),
                         set ? ITA_REGS__FREEZE__FREEZE_bm : ITA_REGS__FREEZE__RELEASE_bm);
}

int ita_frozen(const ita_dev_t *dev, int *frozen)
{
    uint32_t value = 0;
    int rc;
    rc = ita_reg_read(dev, REG(FREEZE), &value);
    *frozen = (int)FIELD(value, ITA_REGS__FREEZE__FROZEN);
    return rc;
}

int ita_watermark_read(const ita_dev_t *dev, uint32_t index, uint32_t *cells, uint32_t *bytes)
{
    ita_tbl_result_t result;
    int rc;
    rc = ita_tbl_access(dev, ITA_TBL_WATERMARK, ITA_OP_READ, index, NULL, 0, 2, &result);
    *cells = FIELD_GET(ITA_TABLES__WATERMARK__W0__CELLS, result.rdata[0]);
    *bytes = FIELD_GET(ITA_TABLES__WATERMARK__W1__BYTES, result.rdata[1]);
    return rc;
}

int ita_watermark_write(const ita_dev_t *dev, uint32_t index, uint32_t cells, uint32_t bytes,
                        uint32_t *cells_now, uint32_t *bytes_now)
{
    ita_tbl_result_t result;
    uint32_t w[4] = {0, 0, 0, 0};
    int rc;
    w[0] = FIELD_PUT(ITA_TABLES__WATERMARK__W0__CELLS, cells);
    w[1] = FIELD_PUT(ITA_TABLES__WATERMARK__W1__BYTES, bytes);
    rc = ita_tbl_access(dev, ITA_TBL_WATERMARK, ITA_OP_WRITE, index, w, 2, 2, &result);
    if (cells_now != NULL) {
        *cells_now = FIELD_GET(ITA_TABLES__WATERMARK__W0__CELLS, result.rdata[0]);
    }
    if (bytes_now != NULL) {
        *bytes_now = FIELD_GET(ITA_TABLES__WATERMARK__W1__BYTES, result.rdata[1]);
    }
    return rc;
}

int ita_hist_config(const ita_dev_t *dev, uint32_t base, unsigned shift)
{
    uint32_t value;
    if (base > (ITA_REGS__HIST_CFG__BASE_bm >> ITA_REGS__HIST_CFG__BASE_bp) || shift > 23u) {
        return ITA_ERR_ARG;
    }
    value = (base << ITA_REGS__HIST_CFG__BASE_bp) |
            ((uint32_t)shift << ITA_REGS__HIST_CFG__SHIFT_bp);
    return ita_reg_write(dev, REG(HIST_CFG), value);
}

/* TBL_HIST index: qid * 8 + bin, bit 12 the bin of the last snapshot (entry layout
 * ITA_TABLES__HIST). */
#define HIST_INDEX_SNAPSHOT (1u << 12)

int ita_hist_read(const ita_dev_t *dev, int snapshot, unsigned qid, unsigned bin,
                  uint64_t *frames, uint64_t *bytes)
{
    ita_tbl_result_t result;
    uint32_t index;
    int rc;
    if (bin >= ITA_HIST_BINS || qid >= (dev->num_ports + 1u) * dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    index = (uint32_t)qid * ITA_HIST_BINS + bin + (snapshot ? HIST_INDEX_SNAPSHOT : 0u);
    rc = ita_tbl_access(dev, ITA_TBL_HIST, ITA_OP_READ, index, NULL, 0, 4, &result);
    *frames = ((uint64_t)FIELD_GET(ITA_TABLES__HIST__W1__FRAMES_HI, result.rdata[1])
               << ITA_TABLES__HIST__W0__FRAMES_LO_bw) |
              FIELD_GET(ITA_TABLES__HIST__W0__FRAMES_LO, result.rdata[0]);
    *bytes = ((uint64_t)FIELD_GET(ITA_TABLES__HIST__W3__BYTES_HI, result.rdata[3])
              << ITA_TABLES__HIST__W2__BYTES_LO_bw) |
             FIELD_GET(ITA_TABLES__HIST__W2__BYTES_LO, result.rdata[2]);
    return rc;
}

int ita_hist_write(const ita_dev_t *dev, unsigned qid, unsigned bin, uint64_t frames,
                   uint64_t bytes)
{
    ita_tbl_result_t result;
    uint32_t w[4];
    if (bin >= ITA_HIST_BINS || qid >= (dev->num_ports + 1u) * dev->queues_per_port) {
        return ITA_ERR_ARG;
    }
    row_words(frames, bytes, w);
    return ita_tbl_access(dev, ITA_TBL_HIST, ITA_OP_WRITE, (uint32_t)qid * ITA_HIST_BINS + bin, w,
                          4, 0, &result);
}

int ita_capture_trigger(const ita_dev_t *dev, const uint32_t match[ITA_CAP_KEY_WORDS],
                        const uint32_t mask[ITA_CAP_KEY_WORDS])
{
    unsigned word;
    int rc = ITA_OK;
    for (word = 0; word < ITA_CAP_KEY_WORDS && rc == ITA_OK; word++) {
        rc = ita_reg_write(dev, (uint16_t)(REG(CAP_MATCH) + 4u * word), match[word]);
        if (rc == ITA_OK) {
            rc = ita_reg_write(dev, (uint16_t)(REG(CAP_MASK) + 4u * word), mask[word]);
        }
    }
    return rc;
}

int ita_capture_arm(const ita_dev_t *dev, unsigned mode, int freeze, int trace, unsigned post)
{
    uint32_t ctrl;
    int rc;
    if (mode > ITA_CAP_MODE_RING) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_write(dev, REG(CAP_POST), post << ITA_REGS__CAP_POST__POST_bp);
    if (rc != ITA_OK) {
        return rc;
    }
    ctrl = ITA_REGS__CAP_CTRL__ARM_bm | ((uint32_t)mode << ITA_REGS__CAP_CTRL__MODE_bp) |
           (freeze ? ITA_REGS__CAP_CTRL__FREEZE_bm : 0u) |
           (trace ? ITA_REGS__CAP_CTRL__TRACE_bm : 0u);
    return ita_reg_write(dev, REG(CAP_CTRL), ctrl);
}

int ita_capture_stop(const ita_dev_t *dev)
{
    uint32_t ctrl = 0;
    int rc;
    /* Keeps mode, freeze and trace. */
    rc = ita_reg_read(dev, REG(CAP_CTRL), &ctrl);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(CAP_CTRL), ctrl | ITA_REGS__CAP_CTRL__STOP_bm);
}

int ita_capture_status(const ita_dev_t *dev, ita_cap_status_t *status)
{
    uint32_t value = 0;
    uint32_t index = 0;
    uint32_t matches = 0;
    int rc;
    rc = ita_reg_read(dev, REG(CAP_STATUS), &value);
    if (rc == ITA_OK) {
        rc = ita_reg_read(dev, REG(CAP_INDEX), &index);
    }
    if (rc == ITA_OK) {
        rc = ita_reg_read(dev, REG(CAP_MATCHES), &matches);
    }
    status->running = (int)FIELD(value, ITA_REGS__CAP_STATUS__RUNNING);
    status->triggered = (int)FIELD(value, ITA_REGS__CAP_STATUS__TRIGGERED);
    status->done = (int)FIELD(value, ITA_REGS__CAP_STATUS__DONE);
    status->wrapped = (int)FIELD(value, ITA_REGS__CAP_STATUS__WRAPPED);
    status->count = FIELD(value, ITA_REGS__CAP_STATUS__COUNT);
    status->wr_index = FIELD(index, ITA_REGS__CAP_INDEX__WR_INDEX);
    status->trigger_index = FIELD(index, ITA_REGS__CAP_INDEX__TRIGGER_INDEX);
    status->matches = matches;
    return rc;
}

/* TBL_CAPTURE index: entry * CAP_INDEX_STRIDE + w, the metadata at w = CAP_META_WORD. */
#define CAP_INDEX_STRIDE 16u
#define CAP_META_WORD 8u
#define CAP_WORD_BYTES (ITA_TABLES__CAPTURE__W0__BYTES_bw / 8u)
#define CAP_CHUNK_BYTES (sizeof(ita_tables__CAPTURE_t))

int ita_capture_read(const ita_dev_t *dev, unsigned entry, uint8_t hdr[ITA_CAP_HDR_BYTES],
                     uint32_t meta[4])
{
    ita_tbl_result_t result;
    unsigned word;
    unsigned byte;
    int rc;
    /* index = entry * 16 + w (observability chapter, "TBL_CAPTURE"): w 0 to 7 header bytes
     * 16w to 16w + 15 (layout ITA_TABLES__CAPTURE), w 8 the metadata (ITA_TABLES__CAPTURE_META). */
    for (word = 0; hdr != NULL && word < ITA_CAP_HDR_BYTES / CAP_CHUNK_BYTES; word++) {
        rc = ita_tbl_access(dev, ITA_TBL_CAPTURE, ITA_OP_READ, entry * CAP_INDEX_STRIDE + word,
                            NULL, 0, 4, &result);
        if (rc != ITA_OK) {
            return rc;
        }
        for (byte = 0; byte < CAP_CHUNK_BYTES; byte++) {
            uint32_t bytes = FIELD_GET(ITA_TABLES__CAPTURE__W0__BYTES,
                                       result.rdata[byte / CAP_WORD_BYTES]);
            hdr[CAP_CHUNK_BYTES * word + byte] =
                (uint8_t)(bytes >> (8u * (byte % CAP_WORD_BYTES)));
        }
    }
    rc = ita_tbl_access(dev, ITA_TBL_CAPTURE, ITA_OP_READ, entry * CAP_INDEX_STRIDE + CAP_META_WORD,
                        NULL, 0, 4, &result);
    for (word = 0; word < 4u; word++) {
        meta[word] = result.rdata[word];
    }
    return rc;
}

int ita_trace_config(const ita_dev_t *dev, int enable, uint32_t timeout)
{
    int rc;
    if (timeout > (ITA_REGS__TRACE_TIMEOUT__CYCLES_bm >> ITA_REGS__TRACE_TIMEOUT__CYCLES_bp)) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_write(dev, REG(TRACE_TIMEOUT), timeout << ITA_REGS__TRACE_TIMEOUT__CYCLES_bp);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(TRACE_CTRL), enable ? ITA_REGS__TRACE_CTRL__ENABLE_bm : 0u);
}

int ita_trace_clear(const ita_dev_t *dev)
{
    uint32_t ctrl = 0;
    int rc;
    rc = ita_reg_read(dev, REG(TRACE_CTRL), &ctrl);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(TRACE_CTRL), ctrl | ITA_REGS__TRACE_CTRL__CLEAR_bm);
}

int ita_trace_status(const ita_dev_t *dev, ita_trace_status_t *status)
{
    uint32_t value = 0;
    int rc;
    rc = ita_reg_read(dev, REG(TRACE_STATUS), &value);
    status->busy = (int)FIELD(value, ITA_REGS__TRACE_STATUS__BUSY);
    status->held = FIELD(value, ITA_REGS__TRACE_STATUS__HELD);
    status->done_count = FIELD(value, ITA_REGS__TRACE_STATUS__DONE_COUNT);
    status->missed = FIELD(value, ITA_REGS__TRACE_STATUS__MISSED);
    return rc;
}

int ita_trace_read(const ita_dev_t *dev, unsigned record, uint32_t words[4 * ITA_TRACE_WORDS])
{
    ita_tbl_result_t result;
    unsigned word;
    unsigned part;
    int rc;
    if (record >= ITA_TRACE_RECORDS) {
        return ITA_ERR_ARG;
    }
    for (word = 0; word < ITA_TRACE_WORDS; word++) {
        rc = ita_tbl_access(dev, ITA_TBL_TRACE, ITA_OP_READ, record * ITA_TRACE_WORDS + word,
                            NULL, 0, 4, &result);
        if (rc != ITA_OK) {
            return rc;
        }
        for (part = 0; part < 4u; part++) {
            words[4u * word + part] = result.rdata[part];
        }
    }
    return ITA_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Admission                                                                                  */
/* ------------------------------------------------------------------------------------------ */

int ita_adm_limits(const ita_dev_t *dev, uint32_t global_cells, uint32_t trap_cells)
{
    int rc;
    if (global_cells > ITA_REGS__ADM_GLOBAL_LIMIT__CELLS_bm ||
        trap_cells > ITA_REGS__ADM_TRAP_LIMIT__CELLS_bm) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_write(dev, REG(ADM_GLOBAL_LIMIT), global_cells);
    if (rc != ITA_OK) {
        return rc;
    }
    return ita_reg_write(dev, REG(ADM_TRAP_LIMIT), trap_cells);
}

int ita_adm_port_limit(const ita_dev_t *dev, unsigned port, uint32_t cells)
{
    if (port >= dev->num_ports || cells > ITA_REGS__ADM_PORT_LIMITX__CELLS_bm) {
        return ITA_ERR_ARG;
    }
    return ita_reg_write(dev, (uint16_t)(REG(ADM_PORT_LIMIT) + 4u * port), cells);
}

int ita_adm_queue(const ita_dev_t *dev, unsigned queue, unsigned alpha_code, uint32_t min_cells)
{
    if (queue >= dev->queues_per_port || alpha_code > ITA_REGS__ADM_QUEUEX__ALPHA_bm ||
        min_cells > (ITA_REGS__ADM_QUEUEX__MIN_CELLS_bm >> ITA_REGS__ADM_QUEUEX__MIN_CELLS_bp)) {
        return ITA_ERR_ARG;
    }
    return ita_reg_write(dev, (uint16_t)(REG(ADM_QUEUE) + 4u * queue),
                         ((uint32_t)alpha_code << ITA_REGS__ADM_QUEUEX__ALPHA_bp) |
                             (min_cells << ITA_REGS__ADM_QUEUEX__MIN_CELLS_bp));
}

/* Bits lo .. lo + width - 1 (width at most 32) of 128-bit word w of a trace record. */
static unsigned trace_bits(const uint32_t words[4 * ITA_TRACE_WORDS], unsigned w, unsigned lo,
                           unsigned width)
{
    uint64_t pair;
    unsigned part = lo / 32u;
    unsigned shift = lo % 32u;
    pair = words[4u * w + part];
    if (part < 3u) {
        pair |= (uint64_t)words[4u * w + part + 1u] << 32;
    }
    pair >>= shift;
    return (unsigned)(pair & ((width >= 32u) ? 0xFFFFFFFFull : ((1ull << width) - 1u)));
}

/* One field of a trace record, by its name in word w of ITA_TABLES__TRACE. */
#define TRACE_FIELD(words, w, name)                                  \
    trace_bits((words), (w), ITA_TABLES__TRACE__W##w##__##name##_bp, \
               ITA_TABLES__TRACE__W##w##__##name##_bw)
static_assert(sizeof(ita_tables__TRACE_t) == ITA_TRACE_WORDS * 16u,
               "a trace record is ITA_TRACE_WORDS words of 128 bits");
static_assert(ITA_TABLES__TRACE__W1__HDR_OFFSET10_bp ==
                   ITA_TABLES__TRACE__W1__HDR_OFFSET0_bp + 10u * ITA_TABLES__TRACE__W1__HDR_OFFSET0_bw,
               "the header offsets of a trace record are consecutive");
static_assert(ITA_TABLES__TRACE__W2__SRC_IP_bw == 128 && ITA_TABLES__TRACE__W3__DST_IP_bw == 128,
               "the addresses fill words 2 and 3 of a trace record");

void ita_trace_decode(const uint32_t words[4 * ITA_TRACE_WORDS], ita_trace_record_t *rec)
{
    unsigned i;
    memset(rec, 0, sizeof(*rec));
    rec->tag = TRACE_FIELD(words, 0, TAG);
    rec->seq = TRACE_FIELD(words, 0, SEQ);
    rec->stages = TRACE_FIELD(words, 0, STAGES);
    rec->by_trigger = TRACE_FIELD(words, 0, BY_TRIGGER);
    rec->verdict = TRACE_FIELD(words, 0, VERDICT);
    rec->agg_port = TRACE_FIELD(words, 0, AGG_PORT);
    rec->agg_lane = TRACE_FIELD(words, 0, AGG_LANE);
    rec->agg_cycle = TRACE_FIELD(words, 0, AGG_CYCLE);
    rec->frame_len = TRACE_FIELD(words, 0, FRAME_LEN);
    rec->presence = TRACE_FIELD(words, 1, PRESENCE);
    rec->malformed = TRACE_FIELD(words, 1, MALFORMED);
    rec->malformed_cause = TRACE_FIELD(words, 1, MALFORMED_CAUSE);
    rec->fragmented = TRACE_FIELD(words, 1, FRAGMENTED);
    rec->payload_offset = TRACE_FIELD(words, 1, PAYLOAD_OFFSET);
    rec->ip_proto = TRACE_FIELD(words, 1, IP_PROTO);
    rec->l4_src_port = TRACE_FIELD(words, 4, L4_SRC_PORT);
    rec->l4_dst_port = TRACE_FIELD(words, 4, L4_DST_PORT);
    rec->parse_cycle = TRACE_FIELD(words, 4, PARSE_CYCLE);
    rec->em_dst_hit = TRACE_FIELD(words, 4, EM_DST_HIT);
    rec->em_dst_port = TRACE_FIELD(words, 4, EM_DST_PORT);
    rec->em_src_hit = TRACE_FIELD(words, 4, EM_SRC_HIT);
    rec->em_src_port = TRACE_FIELD(words, 4, EM_SRC_PORT);
    rec->em_src_index = TRACE_FIELD(words, 4, EM_SRC_INDEX);
    rec->lpm_hit = TRACE_FIELD(words, 4, LPM_HIT);
    rec->lpm_nexthop = TRACE_FIELD(words, 4, LPM_NEXTHOP);
    rec->em_dst_index = TRACE_FIELD(words, 4, EM_DST_INDEX);
    rec->em_dst_mcast = TRACE_FIELD(words, 4, EM_DST_MCAST);
    rec->em_dst_group = TRACE_FIELD(words, 4, EM_DST_GROUP);
    rec->nh_action = TRACE_FIELD(words, 4, NH_ACTION);
    rec->nh_port = TRACE_FIELD(words, 4, NH_PORT);
    rec->action = TRACE_FIELD(words, 5, ACTION);
    rec->dst_port = TRACE_FIELD(words, 5, DST_PORT);
    rec->queue = TRACE_FIELD(words, 5, QUEUE_ID);
    rec->mcast = TRACE_FIELD(words, 5, MCAST);
    rec->mcast_group = TRACE_FIELD(words, 5, MCAST_GROUP);
    rec->mirror = TRACE_FIELD(words, 5, MIRROR);
    rec->mirror_port = TRACE_FIELD(words, 5, MIRROR_PORT);
    rec->drop_reason = TRACE_FIELD(words, 5, DROP_REASON);
    rec->trap_reason = TRACE_FIELD(words, 5, TRAP_REASON);
    rec->l3_routed = TRACE_FIELD(words, 5, L3_ROUTED);
    rec->nexthop = TRACE_FIELD(words, 5, NEXTHOP);
    rec->dec_cycle = TRACE_FIELD(words, 5, DEC_CYCLE);
    rec->head_cell = TRACE_FIELD(words, 5, HEAD_CELL);
    rec->cells = TRACE_FIELD(words, 5, CELLS);
    rec->aborted = TRACE_FIELD(words, 5, ABORTED);
    rec->abort_reason = TRACE_FIELD(words, 5, ABORT_REASON);
    rec->stored_cycle = TRACE_FIELD(words, 5, STORED_CYCLE);
    rec->qid = TRACE_FIELD(words, 6, QID);
    rec->enq_cycle = TRACE_FIELD(words, 6, ENQ_CYCLE);
    rec->deq_cycle = TRACE_FIELD(words, 6, DEQ_CYCLE);
    rec->latency = TRACE_FIELD(words, 6, LATENCY);
    rec->copy = TRACE_FIELD(words, 6, COPY);
    rec->deq_mirror = TRACE_FIELD(words, 6, DEQ_MIRROR);
    rec->copies = TRACE_FIELD(words, 6, COPIES);
    rec->refused = TRACE_FIELD(words, 6, REFUSED);
    rec->egress_port = TRACE_FIELD(words, 7, EGRESS_PORT);
    rec->tx_cycle = TRACE_FIELD(words, 7, TX_CYCLE);
    rec->tx_len = TRACE_FIELD(words, 7, TX_LEN);
    rec->ed_mac = TRACE_FIELD(words, 7, ED_MAC);
    rec->ed_ttl = TRACE_FIELD(words, 7, ED_TTL);
    rec->ed_cksum = TRACE_FIELD(words, 7, ED_CKSUM);
    rec->ed_vlan_push = TRACE_FIELD(words, 7, ED_VLAN_PUSH);
    rec->ed_vlan_pop = TRACE_FIELD(words, 7, ED_VLAN_POP);
    rec->ed_vlan_rewrite = TRACE_FIELD(words, 7, ED_VLAN_REWRITE);
    rec->ed_untag = TRACE_FIELD(words, 7, ED_UNTAG);
    rec->ed_mpls_op = TRACE_FIELD(words, 7, ED_MPLS_OP);
    rec->ed_mpls_push = TRACE_FIELD(words, 7, ED_MPLS_PUSH);
    rec->ed_len = TRACE_FIELD(words, 7, ED_LEN);
    rec->adm_qid = TRACE_FIELD(words, 7, ADM_QID);
    rec->adm_occupancy = TRACE_FIELD(words, 7, ADM_OCCUPANCY);
    rec->adm_threshold = TRACE_FIELD(words, 7, ADM_THRESHOLD);
    rec->adm_dyn_off = TRACE_FIELD(words, 7, ADM_DYN_OFF);
    rec->adm_kept = TRACE_FIELD(words, 7, ADM_KEPT);
    rec->adm_reason = TRACE_FIELD(words, 7, ADM_REASON);
    for (i = 0; i < 11u; i++) {
        rec->hdr_offset[i] =
            (uint8_t)trace_bits(words, 1,
                                ITA_TABLES__TRACE__W1__HDR_OFFSET0_bp +
                                    i * ITA_TABLES__TRACE__W1__HDR_OFFSET0_bw,
                                ITA_TABLES__TRACE__W1__HDR_OFFSET0_bw);
    }
    /* Words 2 and 3 are the source and destination addresses, bit 0 in words[4w] bit 0. */
    for (i = 0; i < 4u; i++) {
        rec->src_ip[i] = words[4u * 2u + i];
        rec->dst_ip[i] = words[4u * 3u + i];
    }
}

/* ---------------------------------------------------------------------------------------------
 * Ternary ACL: TBL_ACL_RULE index rule * 8 + word (word 0 control, 1 to 3 value, 4 to 6 mask),
 * TBL_ACL_COUNTER index rule (frames in rdata 63:0, bytes in 127:64).
 * ------------------------------------------------------------------------------------------- */

#define ACL_WORD_SHIFT 3u
#define ACL_W0_VALID_BM 0x1u
#define ACL_W0_PROFILE_BP 4u
#define ACL_W0_PROFILE_BM 0xF0u

#define ACL_PROF(name) ITA_REGS__ACL_PROFILEX__##name

int ita_acl_config(const ita_dev_t *dev, int enable, int ipv6_key)
{
    return ita_reg_write(dev, REG(ACL_CTRL),
                         (enable ? ITA_REGS__ACL_CTRL__ENABLE_bm : 0u) |
                             (ipv6_key ? ITA_REGS__ACL_CTRL__IPV6_KEY_bm : 0u));
}

int ita_acl_profile_set(const ita_dev_t *dev, unsigned n, const ita_acl_profile_t *p)
{
    uint32_t v;
    if (n >= 16u || p->kind > (ACL_PROF(KIND_bm) >> ACL_PROF(KIND_bp)) ||
        p->egress_queue > (ACL_PROF(EGRESS_QUEUE_bm) >> ACL_PROF(EGRESS_QUEUE_bp)) ||
        p->dscp > (ACL_PROF(DSCP_bm) >> ACL_PROF(DSCP_bp))) {
        return ITA_ERR_ARG;
    }
    v = (p->kind << ACL_PROF(KIND_bp)) | (p->mirror ? ACL_PROF(MIRROR_bm) : 0u) |
        (p->queue_set ? ACL_PROF(QUEUE_SET_bm) : 0u) |
        (p->egress_queue << ACL_PROF(EGRESS_QUEUE_bp)) |
        (p->dscp_set ? ACL_PROF(DSCP_SET_bm) : 0u) | (p->dscp << ACL_PROF(DSCP_bp));
    return ita_reg_write(dev, (uint16_t)(REG(ACL_PROFILE) + 4u * n), v);
}

int ita_acl_profile_get(const ita_dev_t *dev, unsigned n, ita_acl_profile_t *p)
{
    uint32_t v = 0;
    int rc;
    if (n >= 16u) {
        return ITA_ERR_ARG;
    }
    rc = ita_reg_read(dev, (uint16_t)(REG(ACL_PROFILE) + 4u * n), &v);
    p->kind = FIELD(v, ITA_REGS__ACL_PROFILEX__KIND);
    p->mirror = (v & ACL_PROF(MIRROR_bm)) != 0;
    p->queue_set = (v & ACL_PROF(QUEUE_SET_bm)) != 0;
    p->egress_queue = FIELD(v, ITA_REGS__ACL_PROFILEX__EGRESS_QUEUE);
    p->dscp_set = (v & ACL_PROF(DSCP_SET_bm)) != 0;
    p->dscp = FIELD(v, ITA_REGS__ACL_PROFILEX__DSCP);
    return rc;
}

int ita_acl_wait_idle(const ita_dev_t *dev, unsigned max_polls)
{
    uint32_t value = 0;
    int rc;
    for (unsigned poll = 0; poll < max_polls; poll++) {
        rc = ita_reg_read(dev, REG(ACL_STATUS), &value);
        if (rc != ITA_OK) {
            return rc;
        }
        if ((value & ITA_REGS__ACL_STATUS__READY_bm) != 0 &&
            (value & ITA_REGS__ACL_STATUS__BUSY_bm) == 0) {
            return ITA_OK;
        }
    }
    return ITA_ERR_BUSY;
}

/* One TBL_ACL_RULE write, retried while an update of another rule runs. */
static int acl_word_write(const ita_dev_t *dev, unsigned rule, unsigned word,
                          const uint32_t wdata[4], unsigned max_polls, ita_tbl_status_t *status)
{
    ita_tbl_result_t res;
    int rc = ITA_ERR_BUSY;
    for (unsigned poll = 0; poll <= max_polls; poll++) {
        rc = ita_tbl_access(dev, ITA_TBL_ACL_RULE, ITA_OP_WRITE,
                            (rule << ACL_WORD_SHIFT) | word, wdata, 4, 0, &res);
        *status = res.status;
        if (res.status != ITA_TBL_ERR_BUSY) {
            return rc;
        }
    }
    return rc;
}

int ita_acl_rule_write(const ita_dev_t *dev, unsigned rule, const ita_acl_rule_t *r,
                       unsigned max_polls, ita_tbl_status_t *status)
{
    uint32_t w[4];
    int rc;
    for (unsigned word = 1; word <= 6; word++) {
        const uint32_t *src = (word <= 3) ? r->value : r->mask;
        unsigned first = 4u * ((word - 1u) % 3u);
        for (unsigned i = 0; i < 4; i++) {
            w[i] = (first + i < ITA_ACL_KEY_WORDS) ? src[first + i] : 0u;
        }
        rc = acl_word_write(dev, rule, word, w, max_polls, status);
        if (rc != ITA_OK) {
            return rc;
        }
    }
    w[0] = (r->valid ? ACL_W0_VALID_BM : 0u) |
           ((r->profile << ACL_W0_PROFILE_BP) & ACL_W0_PROFILE_BM);
    w[1] = 0;
    w[2] = 0;
    w[3] = 0;
    return acl_word_write(dev, rule, 0, w, max_polls, status);
}

int ita_acl_rule_read(const ita_dev_t *dev, unsigned rule, ita_acl_rule_t *r,
                      ita_tbl_status_t *status)
{
    ita_tbl_result_t res;
    int rc;
    for (unsigned word = 0; word <= 6; word++) {
        rc = ita_tbl_access(dev, ITA_TBL_ACL_RULE, ITA_OP_READ,
                            (rule << ACL_WORD_SHIFT) | word, NULL, 0, 4, &res);
        *status = res.status;
        if (rc != ITA_OK) {
            return rc;
        }
        if (word == 0) {
            r->valid = (res.rdata[0] & ACL_W0_VALID_BM) != 0;
            r->profile = (res.rdata[0] & ACL_W0_PROFILE_BM) >> ACL_W0_PROFILE_BP;
        } else {
            uint32_t *dst = (word <= 3) ? r->value : r->mask;
            unsigned first = 4u * ((word - 1u) % 3u);
            for (unsigned i = 0; i < 4; i++) {
                if (first + i < ITA_ACL_KEY_WORDS) {
                    dst[first + i] = res.rdata[i];
                }
            }
        }
    }
    return ITA_OK;
}

int ita_acl_counter_read(const ita_dev_t *dev, unsigned rule, uint64_t *frames, uint64_t *bytes,
                         ita_tbl_status_t *status)
{
    ita_tbl_result_t res;
    int rc;
    rc = ita_tbl_access(dev, ITA_TBL_ACL_COUNTER, ITA_OP_READ, rule, NULL, 0, 4, &res);
    *status = res.status;
    if (rc != ITA_OK) {
        return rc;
    }
    *frames = ((uint64_t)res.rdata[1] << 32) | res.rdata[0];
    *bytes = ((uint64_t)res.rdata[3] << 32) | res.rdata[2];
    return ITA_OK;
}
