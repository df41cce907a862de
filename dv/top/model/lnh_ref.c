#include "lnh_ref.h"

#include <stdlib.h>
#include <string.h>

/* crcs */

static uint32_t lnh_ref_shift(uint32_t reg, int width, uint32_t poly, uint32_t bit) {
  uint32_t top = (reg >> (width - 1)) & 1u;
  uint32_t mask = (width == 32) ? 0xffffffffu : ((1u << width) - 1u);
  reg = (reg << 1) & mask;
  if (top ^ (bit & 1u)) reg ^= poly;
  return reg;
}

static uint32_t lnh_ref_field(uint32_t reg, int width) {
  uint32_t field = 0;
  for (int i = 0; i < width; i++) {
    if (!((reg >> (width - 1 - i)) & 1u)) field |= 1u << i;
  }
  return field;
}

uint32_t lnh_ref_crc16(uint32_t dw0, uint32_t dw1, uint32_t dw2) {
  uint32_t words[3] = {dw0, dw1, dw2};
  uint32_t reg = 0xffffu;
  for (int i = 0; i < 96; i++) reg = lnh_ref_shift(reg, 16, 0x100bu, words[i / 32] >> (i % 32));
  return lnh_ref_field(reg, 16);
}

uint32_t lnh_ref_crc5(uint32_t bits) {
  uint32_t reg = 0x1fu;
  for (int i = 0; i < 11; i++) reg = lnh_ref_shift(reg, 5, 0x05u, bits >> i);
  return lnh_ref_field(reg, 5);
}

uint32_t lnh_ref_crc32_start(void) { return 0xffffffffu; }

uint32_t lnh_ref_crc32_byte(uint32_t reg, uint8_t byte) {
  for (int i = 0; i < 8; i++) reg = lnh_ref_shift(reg, 32, 0x04c11db7u, (uint32_t)byte >> i);
  return reg;
}

uint32_t lnh_ref_crc32_field(uint32_t reg) { return lnh_ref_field(reg, 32); }

/* the residual over data and field catches a wrong bit order in either step */
int lnh_ref_selftest(void) {
  uint32_t dw0 = 0x12345678u, dw1 = 0x9abcdef0u, dw2 = 0x0f1e2d3cu;
  uint32_t field16 = lnh_ref_crc16(dw0, dw1, dw2);
  uint32_t words[3] = {dw0, dw1, dw2};
  uint32_t reg = 0xffffu;
  for (int i = 0; i < 96; i++) reg = lnh_ref_shift(reg, 16, 0x100bu, words[i / 32] >> (i % 32));
  for (int i = 0; i < 16; i++) reg = lnh_ref_shift(reg, 16, 0x100bu, field16 >> i);
  if (reg != 0xf6aau) return 1;

  for (uint32_t value = 0; value < 2048; value++) {
    uint32_t field5 = lnh_ref_crc5(value);
    reg = 0x1fu;
    for (int i = 0; i < 11; i++) reg = lnh_ref_shift(reg, 5, 0x05u, value >> i);
    for (int i = 0; i < 5; i++) reg = lnh_ref_shift(reg, 5, 0x05u, field5 >> i);
    if (reg != 0x0cu) return 2;
  }

  reg = lnh_ref_crc32_start();
  for (int i = 0; i < 100; i++) reg = lnh_ref_crc32_byte(reg, (uint8_t)(i * 7 + 3));
  uint32_t field32 = lnh_ref_crc32_field(reg);
  for (int i = 0; i < 4; i++) reg = lnh_ref_crc32_byte(reg, (uint8_t)(field32 >> (8 * i)));
  if (reg != 0xc704dd7bu) return 3;

  /* "123456789" is the usual check string, and its crc-32 is cbf43926h */
  reg = lnh_ref_crc32_start();
  for (int i = 0; i < 9; i++) reg = lnh_ref_crc32_byte(reg, (uint8_t)('1' + i));
  if (lnh_ref_crc32_field(reg) != 0xcbf43926u) return 4;
  return 0;
}

/* hub configuration and port state */

static struct {
  int num_ds;
  int depth;
  int depth_valid;
  int hub_addr;
  int tt_periodic;
  int state[LNH_REF_MAX_PORTS];
  int gen2[LNH_REF_MAX_PORTS];
  int x2[LNH_REF_MAX_PORTS];
  int configured[LNH_REF_MAX_PORTS];
  int up_type2;
  int power_mix;
  uint32_t itp_unit;
} lnh_ref_hub;

void lnh_ref_config(int depth, int depth_valid, int hub_addr, int tt_periodic) {
  lnh_ref_hub.depth = depth & 7;
  lnh_ref_hub.depth_valid = depth_valid & 1;
  lnh_ref_hub.hub_addr = hub_addr & 0x7f;
  lnh_ref_hub.tt_periodic = tt_periodic & 0xff;
}

/* a port in the unsupported Gen 1x2 counts as down whatever state it reports */
void lnh_ref_port(int port, int state, int gen2, int x2) {
  if (port < 0 || port >= LNH_REF_MAX_PORTS) return;
  if (!lnh_ref_mode_ok(gen2, x2)) state = LNH_REF_DOWN;
  lnh_ref_hub.state[port] = state;
  lnh_ref_hub.gen2[port] = gen2;
  lnh_ref_hub.x2[port] = x2;
  if (state != LNH_REF_U0) lnh_ref_itp_supersede(port);
  if (state == LNH_REF_U0) lnh_ref_hub.configured[port] = 1;
  if (state == LNH_REF_DOWN || state == LNH_REF_POLLING) lnh_ref_hub.configured[port] = 0;
}

/* modes and the figures that follow from them */

void lnh_ref_up_type2(int buffers) { lnh_ref_hub.up_type2 = buffers; }

int lnh_ref_mode_ok(int gen2, int x2) { return gen2 || !x2; }

/* remote credits per class, which is also the number of LCRD letters */
int lnh_ref_credit_max(int x2) { return x2 ? 7 : 4; }

int lnh_ref_seq_window(int gen2) { return gen2 ? 15 : 7; }

int lnh_ref_pm_lc_us(int x2) { return x2 ? 8 : 4; }

int lnh_ref_pm_entry_us(int x2) { return x2 ? 16 : 8; }

int lnh_ref_lanes(int port) { return port == 0 ? 8 : 4; }

/* words in 1,800 cycles */
int lnh_ref_rate(int port, int gen2, int x2) {
  if (port != 0) return gen2 ? 1210 : 500;
  if (!gen2) return 250;
  return x2 ? 1210 : 605;
}

/* credits the hub advertises on a port in each class, the three slots forming one class on Gen 1 */
int lnh_ref_hub_credits(int port, int gen2, int cls) {
  int type2 = port == 0 ? lnh_ref_hub.up_type2 : 2;
  if (!gen2) return cls == 0 ? 3 : 0;
  return cls == 0 ? 1 : type2;
}

/* configuration as completed by the lmp exchange, which lnh_ref_port otherwise assumes at u0 */
void lnh_ref_configured(int port, int configured) {
  if (port < 0 || port >= LNH_REF_MAX_PORTS) return;
  lnh_ref_hub.configured[port] = configured != 0;
}

/* with power transitions mixed into traffic a header to a port in u1 or u2 is predicted as forwarded, and its
   deferred copy stands for it */
void lnh_ref_power_mix(int on) {
  lnh_ref_hub.power_mix = on != 0;
}

/* class 0 is type 1, class 1 is type 2 */
int lnh_ref_class(uint32_t dw0, uint32_t dw1) {
  uint32_t type = dw0 & 0x1fu;
  uint32_t tt = (dw1 >> 12) & 7u;
  if (type != 0x08u) return 0;
  return ((lnh_ref_hub.tt_periodic >> tt) & 1) ? 0 : 1;
}

int lnh_ref_route(int ingress, uint32_t dw0, uint32_t dw1, int *egress, int *copy, int *lcw_bits) {
  uint32_t type = dw0 & 0x1fu;
  (void)dw1;
  *egress = -1;
  *copy = 0;
  *lcw_bits = 0;

  if (type == 0x00u) return LNH_REF_LMP_DROP;
  if (type == 0x0cu) return ingress == 0 ? LNH_REF_ITP : LNH_REF_ITP_DROP;

  if (ingress != 0) {
    *egress = 0;
    return LNH_REF_FORWARD;
  }

  /* a hub depth above 4 counts as not valid */
  if (!lnh_ref_hub.depth_valid || lnh_ref_hub.depth > 4) {
    *egress = LNH_REF_CONTROLLER_PORT;
    return LNH_REF_CONTROLLER;
  }

  int nibble = (int)((dw0 >> (5 + 4 * lnh_ref_hub.depth)) & 0xfu);
  int address = (int)((dw0 >> 25) & 0x7fu);
  if (nibble == 0) {
    if (address == lnh_ref_hub.hub_addr) {
      *egress = LNH_REF_CONTROLLER_PORT;
      return LNH_REF_CONTROLLER;
    }
    return LNH_REF_MISROUTE;
  }
  if (nibble > lnh_ref_hub.num_ds) return LNH_REF_MISROUTE;

  int state = lnh_ref_hub.state[nibble];
  int awake = state == LNH_REF_U0 || state == LNH_REF_RECOVERY ||
              (lnh_ref_hub.power_mix && (state == LNH_REF_U1 || state == LNH_REF_U2));
  int ready = lnh_ref_hub.configured[nibble] && awake;
  if (ready) {
    *egress = nibble;
    return LNH_REF_FORWARD;
  }
  *egress = 0;
  *copy = (state == LNH_REF_U1 || state == LNH_REF_U2) ? nibble : 0;
  *lcw_bits = (1 << 10) | ((lnh_ref_hub.depth & 7) << 6);
  return LNH_REF_DEFER;
}

/* expected delivery, per (ingress, egress, class) in arrival order */

enum { LNH_REF_PENDING = 0, LNH_REF_DELIVERED = 1, LNH_REF_LOSSY = 2 };

#define LNH_REF_ENDS (LNH_REF_MAX_PORTS + 1)
#define LNH_REF_HASH_BITS 20

typedef struct {
  uint32_t id;
  int ingress;
  int egress;
  int cls;
  int state;
  int itp;
  int may_skip;
} lnh_ref_record_t;

typedef struct {
  int *slots;
  int head;
  int tail;
  int size;
} lnh_ref_fifo_t;

static lnh_ref_record_t *lnh_ref_records;
static int lnh_ref_used;
static int lnh_ref_capacity;
static int *lnh_ref_hash;
static lnh_ref_fifo_t lnh_ref_fifos[LNH_REF_ENDS][LNH_REF_ENDS][2];
static int lnh_ref_counts[8];

static uint32_t lnh_ref_key(int egress, uint32_t id) {
  uint64_t key = ((uint64_t)(uint32_t)egress << 32) | id;
  key *= 0x9e3779b97f4a7c15ull;
  return (uint32_t)(key >> (64 - LNH_REF_HASH_BITS));
}

static int lnh_ref_find(int egress, uint32_t id) {
  uint32_t slot = lnh_ref_key(egress, id);
  for (;;) {
    int index = lnh_ref_hash[slot];
    if (index < 0) return -1;
    if (lnh_ref_records[index].egress == egress && lnh_ref_records[index].id == id) return index;
    slot = (slot + 1) & ((1u << LNH_REF_HASH_BITS) - 1u);
  }
}

static void lnh_ref_fifo_push(lnh_ref_fifo_t *fifo, int index) {
  if (fifo->tail == fifo->size) {
    if (fifo->head > 0) {
      memmove(fifo->slots, fifo->slots + fifo->head, (size_t)(fifo->tail - fifo->head) * sizeof(int));
      fifo->tail -= fifo->head;
      fifo->head = 0;
    }
    if (fifo->tail == fifo->size) {
      fifo->size = fifo->size ? 2 * fifo->size : 64;
      fifo->slots = (int *)realloc(fifo->slots, (size_t)fifo->size * sizeof(int));
    }
  }
  fifo->slots[fifo->tail++] = index;
}

void lnh_ref_reset(int num_ds) {
  memset(&lnh_ref_hub, 0, sizeof(lnh_ref_hub));
  lnh_ref_hub.num_ds = num_ds;
  lnh_ref_hub.up_type2 = 2;
  lnh_ref_hub.tt_periodic = 0;
  lnh_ref_hub.itp_unit = 0x10000u;
  for (int i = 0; i < LNH_REF_ENDS; i++) {
    for (int j = 0; j < LNH_REF_ENDS; j++) {
      for (int c = 0; c < 2; c++) {
        free(lnh_ref_fifos[i][j][c].slots);
        memset(&lnh_ref_fifos[i][j][c], 0, sizeof(lnh_ref_fifo_t));
      }
    }
  }
  free(lnh_ref_records);
  lnh_ref_records = NULL;
  lnh_ref_used = 0;
  lnh_ref_capacity = 0;
  if (!lnh_ref_hash) lnh_ref_hash = (int *)malloc(sizeof(int) << LNH_REF_HASH_BITS);
  memset(lnh_ref_hash, 0xff, sizeof(int) << LNH_REF_HASH_BITS);
  memset(lnh_ref_counts, 0, sizeof(lnh_ref_counts));
}

/* the table is sized for about half a million headers per run */
void lnh_ref_expect(int ingress, int egress, int cls, uint32_t id) {
  if (ingress < 0 || ingress >= LNH_REF_ENDS || egress < 0 || egress >= LNH_REF_ENDS) return;
  if (lnh_ref_used == lnh_ref_capacity) {
    lnh_ref_capacity = lnh_ref_capacity ? 2 * lnh_ref_capacity : 4096;
    lnh_ref_records = (lnh_ref_record_t *)realloc(lnh_ref_records, (size_t)lnh_ref_capacity * sizeof(lnh_ref_record_t));
  }
  int index = lnh_ref_used++;
  lnh_ref_records[index] = (lnh_ref_record_t){id, ingress, egress, cls & 1, LNH_REF_PENDING, 0, 0};
  uint32_t slot = lnh_ref_key(egress, id);
  while (lnh_ref_hash[slot] >= 0) slot = (slot + 1) & ((1u << LNH_REF_HASH_BITS) - 1u);
  lnh_ref_hash[slot] = index;
  lnh_ref_fifo_push(&lnh_ref_fifos[ingress][egress][cls & 1], index);
  lnh_ref_counts[0]++;
}

int lnh_ref_deliver(int egress, int cls, uint32_t id, int *ingress) {
  (void)cls;
  *ingress = -1;
  int index = lnh_ref_find(egress, id);
  if (index < 0) {
    lnh_ref_counts[2]++;
    return LNH_REF_UNKNOWN;
  }
  lnh_ref_record_t *record = &lnh_ref_records[index];
  *ingress = record->ingress;
  if (record->state == LNH_REF_DELIVERED) {
    lnh_ref_counts[3]++;
    return LNH_REF_DUPLICATE;
  }
  if (record->state == LNH_REF_LOSSY) {
    record->state = LNH_REF_DELIVERED;
    lnh_ref_counts[5]++;
    return LNH_REF_LATE;
  }

  lnh_ref_fifo_t *fifo = &lnh_ref_fifos[record->ingress][egress][record->cls];
  int result = LNH_REF_OK;
  while (fifo->head < fifo->tail) {
    int head = fifo->slots[fifo->head];
    if (head == index) break;
    if (lnh_ref_records[head].state == LNH_REF_PENDING && lnh_ref_records[head].may_skip) {
      lnh_ref_records[head].state = LNH_REF_LOSSY;
      lnh_ref_counts[7]++;
    } else if (lnh_ref_records[head].state == LNH_REF_PENDING) {
      result = LNH_REF_REORDER;
      lnh_ref_records[head].state = LNH_REF_LOSSY;
    }
    fifo->head++;
  }
  if (fifo->head < fifo->tail) fifo->head++;
  record->state = LNH_REF_DELIVERED;
  lnh_ref_counts[1]++;
  if (result == LNH_REF_REORDER) lnh_ref_counts[4]++;
  return result;
}

void lnh_ref_flush(int egress) {
  for (int i = 0; i < LNH_REF_ENDS; i++) {
    for (int c = 0; c < 2; c++) {
      lnh_ref_fifo_t *fifo = &lnh_ref_fifos[i][egress][c];
      for (int k = fifo->head; k < fifo->tail; k++) {
        lnh_ref_record_t *record = &lnh_ref_records[fifo->slots[k]];
        if (record->state == LNH_REF_PENDING) {
          record->state = LNH_REF_LOSSY;
          lnh_ref_counts[6]++;
        }
      }
      fifo->head = fifo->tail;
    }
  }
}

void lnh_ref_forget(uint32_t id) {
  for (int egress = 0; egress < LNH_REF_ENDS; egress++) {
    int index = lnh_ref_find(egress, id);
    if (index >= 0 && lnh_ref_records[index].state == LNH_REF_PENDING) {
      lnh_ref_records[index].state = LNH_REF_LOSSY;
      lnh_ref_counts[6]++;
    }
  }
}

int lnh_ref_pending(int egress) {
  int pending = 0;
  for (int i = 0; i < LNH_REF_ENDS; i++) {
    for (int c = 0; c < 2; c++) {
      lnh_ref_fifo_t *fifo = &lnh_ref_fifos[i][egress][c];
      for (int k = fifo->head; k < fifo->tail; k++) {
        if (lnh_ref_records[fifo->slots[k]].state == LNH_REF_PENDING) pending++;
      }
    }
  }
  return pending;
}

uint32_t lnh_ref_oldest(int egress) {
  for (int i = 0; i < LNH_REF_ENDS; i++) {
    for (int c = 0; c < 2; c++) {
      lnh_ref_fifo_t *fifo = &lnh_ref_fifos[i][egress][c];
      for (int k = fifo->head; k < fifo->tail; k++) {
        if (lnh_ref_records[fifo->slots[k]].state == LNH_REF_PENDING) return lnh_ref_records[fifo->slots[k]].id;
      }
    }
  }
  return 0;
}

/* a header that the hub may drop is skipped without a reorder when a later one of its queue arrives */
void lnh_ref_may_lose(uint32_t id) {
  for (int egress = 0; egress < LNH_REF_ENDS; egress++) {
    int index = lnh_ref_find(egress, id);
    if (index >= 0) lnh_ref_records[index].may_skip = 1;
  }
}

/* state of the first record of the header (0 pending, 1 delivered, 2 lossy), or -1 without one */
int lnh_ref_state(uint32_t id, int *egress) {
  *egress = -1;
  for (int end = 0; end < LNH_REF_ENDS; end++) {
    int index = lnh_ref_find(end, id);
    if (index >= 0) {
      *egress = end;
      return lnh_ref_records[index].state;
    }
  }
  return -1;
}

/* 0 expected, 1 delivered, 2 unknown, 3 duplicate, 4 reorder, 5 late, 6 flushed, 7 itp copies skipped */
int lnh_ref_count(int what) { return (what >= 0 && what < 8) ? lnh_ref_counts[what] : 0; }

/* itp copies and their correction */

/*
 * An itp copy is queued like a type 1 header from the upstream port, so that it is checked against the host's
 * headers to the same port. A copy that may never be sent (replaced by a later itp, or withdrawn because its
 * port left u0) is skipped without a reorder.
 */
void lnh_ref_expect_itp(int egress, uint32_t id) {
  lnh_ref_expect(0, egress, 0, id);
  lnh_ref_records[lnh_ref_used - 1].itp = 1;
}

void lnh_ref_itp_supersede(int egress) {
  for (int first = 1; first <= lnh_ref_hub.num_ds && first < LNH_REF_ENDS; first++) {
    if (egress >= 0 && first != egress) continue;
    lnh_ref_fifo_t *fifo = &lnh_ref_fifos[0][first][0];
    for (int k = fifo->head; k < fifo->tail; k++) {
      lnh_ref_record_t *record = &lnh_ref_records[fifo->slots[k]];
      if (record->itp && record->state == LNH_REF_PENDING) record->may_skip = 1;
    }
  }
}

#define LNH_REF_CORR_MAX 0x1fffu

void lnh_ref_itp_unit(uint32_t unit) { lnh_ref_hub.itp_unit = unit & 0xffffffu; }

/* bit p set for every downstream port that gets a copy of an itp from this ingress */
int lnh_ref_itp_targets(int ingress) {
  int targets = 0;
  if (ingress != 0) return 0;
  for (int port = 1; port <= lnh_ref_hub.num_ds && port < LNH_REF_MAX_PORTS; port++) {
    if (lnh_ref_hub.state[port] == LNH_REF_U0 && lnh_ref_hub.configured[port]) targets |= 1 << port;
  }
  return targets;
}

/*
 * The counter's integer part moves by floor(cycles x unit / 2^16) or one more over a residence of that many
 * cycles, whatever its fraction was at the start. Returns 1 when the residence is past the counter's range.
 */
int lnh_ref_itp_window(uint32_t corr_in, uint32_t cycles, int *low, int *high) {
  uint64_t units = ((uint64_t)cycles * lnh_ref_hub.itp_unit) >> 16;
  uint64_t least = (uint64_t)(corr_in & LNH_REF_CORR_MAX) + units;
  uint64_t most = least + 1;
  *low = (int)(least > LNH_REF_CORR_MAX ? LNH_REF_CORR_MAX : least);
  *high = (int)(most > LNH_REF_CORR_MAX ? LNH_REF_CORR_MAX : most);
  return units >= (1ull << 24);
}
