#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/bhm_regs.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NUM_PORTS 4
#define NUM_SLICES 4
#define NUM_AGENTS 8
#define LINE_BYTES 64
#define NUM_WINDOWS 16
#define NUM_VERSIONS 64
#define MAX_IDS 256
#define ORDER_REACH 1024
#define MAX_ERRORS_SHOWN 20

enum { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3 };
enum { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2 };
enum { WIN_COHERENT = 0, WIN_NONSNOOP = 1, WIN_BLOCKED = 2, WIN_NONE = 3 };
enum { ORD_STRICT = 0, ORD_RO = 1, ORD_RO_IDO = 2 };
enum { SNP_SR = 0, SNP_SRI = 1, SNP_SI = 2 };
enum { CRESP_MISS = 0, CRESP_CLEAN = 1, CRESP_MODIFIED = 2 };
enum { ST_I = 0, ST_S = 1, ST_E = 2, ST_M = 3 };
enum { ACC_DONE = 0, ACC_NEED_READ = 1, ACC_NEED_INV = 2, ACC_BUSY = 3 };
enum { OP_LOAD = 0, OP_STORE = 1, OP_EVICT = 2 };

typedef struct {
  uint64_t start;
  uint32_t landed;
  uint8_t data[LINE_BYTES];
  uint64_t poison;
} version_t;

typedef struct line {
  uint64_t addr;
  struct line *next;
  uint8_t mem[LINE_BYTES];
  uint64_t mem_poison;
  uint8_t val[LINE_BYTES];
  uint64_t val_poison;
  uint8_t state[NUM_AGENTS];
  int bridge_holds;
  int bridge_reader;
  int isnp_pending;
  int isnp_kind;
  int regained;
  int reader_again;
  uint32_t landed;
  version_t ver[NUM_VERSIONS];
  int nver;
  int *writes;
  int nwrites;
  int capwrites;
  uint64_t mem_writes;
  int last_write;
  uint64_t own_t[8];
  int nown;
  uint64_t rd_err_t[8];
  int rd_err_code[8];
  int nrd_err;
  int refresh_due;
  /* fetches that returned poisoned data: memory reads and SR answers with MODIFIED data, with
     their poison marks, and whether the data went unused (a memory error, or a speculative read
     whose SR was answered MODIFIED) */
  uint64_t pf_t[32];
  uint64_t pf_mask[32];
  int npf;
  uint64_t sr_mod_t;
  /* SRs seen, the last one's handshake and answer, and refreshes owed for SRs answered MODIFIED */
  uint32_t nsr;
  int sr_owed;
  /* CPU lines taken by an SRI or SI answered MODIFIED, and that answer's cycle. Each one goes to
     memory in the next full-line write of the line, as a refresh or merged into the holder's
     commit */
  int cpu_held;
  uint64_t own_mod_t;
} line_t;

typedef struct {
  int port;
  int burst;
  uint32_t idx;
  uint64_t line;
  uint64_t strb;
  uint8_t data[LINE_BYTES];
  int poison;
  int cls;
  int follow_all;
  int follow_cls;
  int lands;
  int landed;
  uint64_t t_land;
  uint32_t land_ord;
  int visible_due;
  uint64_t t_due;
  int fstate;
  /* landed by a full-line write that may instead have been the refresh of a held CPU line */
  int maybe_refresh;
  uint64_t t_maybe;
} wline_t;

typedef struct {
  int slot;
  uint64_t lanes;
  uint64_t first;
} beat_t;

typedef struct {
  int port;
  int id;
  int write;
  uint64_t addr;
  int len;
  int size;
  int kind;
  int lock;
  uint32_t user;
  int exp_resp;
  int port_err;
  int wlast_fault;
  int check_fail;
  int alt_resp;
  uint64_t t_last_w;
  int snoop;
  int mode;
  int ido;
  int cls;
  int follow_all;
  int follow_cls;
  int nslots;
  uint64_t slot_line[64 * 4 + 1];
  int first_wl;
  beat_t *beats;
  int nbeats;
  int beat_next;
  uint64_t t_issue;
  int done;
  uint32_t widx;
  /* lines failed by a fabric fault, and lines already returned */
  uint8_t slot_fail[64 * 4 + 1];
  uint8_t slot_done[64 * 4 + 1];
  /* a fabric fault may have failed the line (slot_fail 2), and what its return showed */
  uint8_t slot_state[64 * 4 + 1];
  /* SRs of the slot's line seen before the AR, and the first R beat of the slot */
  uint32_t slot_sr0[64 * 4 + 1];
  uint64_t slot_t_done[64 * 4 + 1];
  /* read collection of the current group */
  int group_slot;
  int group_first_beat;
  uint64_t group_t;
  uint8_t group_data[LINE_BYTES];
  uint64_t group_mask;
  int group_resp[256];
  int group_ruser[256];
  uint64_t group_lanes[256];
  int group_n;
} burst_t;

typedef struct {
  int enable;
  int kind;
  int ns_honour;
  uint64_t base;
  uint64_t limit;
} window_t;

static line_t **line_hash;
#define HASH_SIZE (1u << 16)

static wline_t *wl;
static int nwl, capwl;
static burst_t **bursts;
static int nbursts, capbursts;

/* per port, per id queues of outstanding burst handles */
typedef struct {
  int *h;
  int n, cap, head;
} queue_t;
static queue_t wq[NUM_PORTS][MAX_IDS], rq[NUM_PORTS][MAX_IDS];
static queue_t wdata_q[NUM_PORTS];
static int *port_wl[NUM_PORTS];
static int port_nwl[NUM_PORTS], port_capwl[NUM_PORTS];

static window_t windows[NUM_WINDOWS];

/* W beats that arrived ahead of their AW */
typedef struct {
  uint8_t data[LINE_BYTES];
  uint64_t strb;
  int last;
} early_t;
static early_t early[NUM_PORTS][1024];
static int nearly[NUM_PORTS];

static void w_beat(int port, const uint8_t *bytes, uint64_t strb, int last);
static void drain_early(int port);
static void expect_record(int code, int fatal, int src, int unit, int id, uint64_t addr);
static void expect_slice_records(int code, int fatal, int slice, uint64_t addr, int min, int max);
static void require_slice_record(int code, int fatal, int slice, uint64_t addr);
static uint8_t byte_of(const svBitVecVal *v, int b);

static int ord_mode[NUM_PORTS];
static int poison_fatal;
static uint64_t now;
static int errors;
static uint64_t rng_state = 0x9e3779b97f4a7c15ull;

/* memory errors injected on reads, write-backs and refreshes */
static uint64_t count_mem_err[3];
static uint64_t longest_request, longest_port[NUM_PORTS];
static uint64_t count_mem_writes, count_lands, count_refresh, count_reads_checked,
    count_agent_obs, count_osnp[3], count_cresp[3], count_isnp, count_value_refresh,
    count_held_fit, count_held_relanded;

static void fail(const char *fmt, ...) {
  va_list ap;
  errors++;
  if (errors > MAX_ERRORS_SHOWN) return;
  fprintf(stdout, "MODEL ERROR @%llu: ", (unsigned long long)now);
  va_start(ap, fmt);
  vfprintf(stdout, fmt, ap);
  va_end(ap);
  fprintf(stdout, "\n");
  fflush(stdout);
}

static uint64_t rnd64(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  x ^= x >> 33;
  return x;
}

static void q_push(queue_t *q, int v) {
  if (q->n == q->cap) {
    int ncap = q->cap ? q->cap * 2 : 16;
    int *nh = (int *)malloc(sizeof(int) * ncap);
    for (int i = 0; i < q->n; i++) nh[i] = q->h[(q->head + i) % (q->cap ? q->cap : 1)];
    free(q->h);
    q->h = nh;
    q->cap = ncap;
    q->head = 0;
  }
  q->h[(q->head + q->n) % q->cap] = v;
  q->n++;
}

static int q_front(queue_t *q) { return q->n ? q->h[q->head] : -1; }

static void q_pop(queue_t *q) {
  if (!q->n) return;
  q->head = (q->head + 1) % q->cap;
  q->n--;
}

static int slice_of(uint64_t line) {
  int fold = 0;
  for (int i = 0; i < 16; i++) fold ^= (int)((line >> (2 * i)) & 3);
  return fold;
}

static int class_of(uint32_t req_id) {
  int fold = 0;
  for (int i = 0; i < 16; i++)
    if (req_id >> i & 1) fold ^= 1 << (i % 3);
  return fold;
}

static line_t *get_line(uint64_t addr) {
  uint32_t h = (uint32_t)(mix(addr) & (HASH_SIZE - 1));
  for (line_t *l = line_hash[h]; l; l = l->next)
    if (l->addr == addr) return l;
  line_t *l = (line_t *)calloc(1, sizeof(line_t));
  l->addr = addr;
  l->last_write = -1;
  for (int b = 0; b < LINE_BYTES; b++) l->mem[b] = (uint8_t)mix(addr * LINE_BYTES + b);
  memcpy(l->val, l->mem, LINE_BYTES);
  l->ver[0].start = 0;
  l->ver[0].landed = 0;
  memcpy(l->ver[0].data, l->val, LINE_BYTES);
  l->nver = 1;
  l->next = line_hash[h];
  line_hash[h] = l;
  return l;
}

static void add_version(line_t *l) {
  version_t *v = &l->ver[l->nver % NUM_VERSIONS];
  v->start = now;
  v->landed = l->landed;
  memcpy(v->data, l->val, LINE_BYTES);
  v->poison = l->val_poison;
  l->nver++;
}

static int window_of(uint64_t byte_addr, int *ns_honour) {
  uint64_t page = byte_addr >> 12;
  for (int i = 0; i < NUM_WINDOWS; i++) {
    window_t *w = &windows[i];
    if (w->enable && page >= w->base && page <= w->limit) {
      if (ns_honour) *ns_honour = w->ns_honour;
      return w->kind;
    }
  }
  return WIN_NONE;
}

static int line_is_coherent(uint64_t line) {
  return window_of(line * LINE_BYTES, NULL) == WIN_COHERENT;
}

static void set_follow(int mode, int ro, int ido, int is_read, int *all, int *cls) {
  *all = 0;
  *cls = 0;
  if (mode == ORD_STRICT) {
    *all = 1;
  } else if (mode == ORD_RO) {
    *all = is_read ? 1 : !ro;
  } else {
    if (!is_read && ro)
      ;
    else if (ido)
      *cls = 1;
    else
      *all = 1;
  }
}

/* beat addresses of an AXI burst */
static uint64_t beat_addr(uint64_t addr, int size, int len, int kind, int beat) {
  uint64_t bytes = 1ull << size;
  uint64_t aligned = addr & ~(bytes - 1);
  if (kind == BURST_FIXED) return addr;
  if (beat == 0) return addr;
  if (kind == BURST_INCR) return aligned + (uint64_t)beat * bytes;
  uint64_t total = bytes * (uint64_t)(len + 1);
  uint64_t lower = addr & ~(total - 1);
  uint64_t a = aligned + (uint64_t)beat * bytes;
  if (a >= lower + total) a -= total;
  return a;
}

static uint64_t beat_lanes(uint64_t a, int size) {
  uint64_t bytes = 1ull << size;
  uint64_t aligned = a & ~(bytes - 1);
  uint64_t lanes = 0;
  for (uint64_t x = a; x < aligned + bytes; x++) lanes |= 1ull << (x % LINE_BYTES);
  return lanes;
}

static burst_t *new_burst(int port, int id, int write, uint64_t addr, int len, int size,
                          int kind, int lock, uint32_t user) {
  burst_t *b = (burst_t *)calloc(1, sizeof(burst_t));
  b->port = port;
  b->id = id;
  b->write = write;
  b->addr = addr;
  b->len = len;
  b->size = size;
  b->kind = kind;
  b->lock = lock;
  b->user = user;
  b->t_issue = now;
  b->nbeats = len + 1;
  b->beats = (beat_t *)calloc(b->nbeats, sizeof(beat_t));
  b->group_slot = -1;
  int ns_honour = 0;
  int win = window_of(addr, &ns_honour);
  int ns = (user >> 18) & 1;
  int poison = (user >> 19) & 1;
  b->ido = (user >> 17) & 1;
  int ro = (user >> 16) & 1;
  b->cls = class_of(user & 0xffff);
  b->mode = ord_mode[port];
  set_follow(b->mode, ro, b->ido, !write, &b->follow_all, &b->follow_cls);
  uint64_t last_byte;
  if (kind == BURST_INCR) {
    uint64_t bytes = 1ull << size;
    last_byte = (addr & ~(bytes - 1)) + bytes * (uint64_t)(len + 1) - 1;
  } else {
    last_byte = addr;
  }
  int beats = len + 1;
  int illegal = kind == 3 || size > 6 ||
                (kind == BURST_WRAP && ((beats != 2 && beats != 4 && beats != 8 && beats != 16) ||
                                        (addr & ((1ull << size) - 1)) != 0)) ||
                (kind == BURST_FIXED && beats > 16);
  b->exp_resp = RESP_OKAY;
  if (illegal)
    b->exp_resp = RESP_SLVERR;
  else if (kind == BURST_INCR && (addr >> 12) != (last_byte >> 12))
    b->exp_resp = RESP_SLVERR;
  else if (win == WIN_NONE || win == WIN_BLOCKED)
    b->exp_resp = RESP_DECERR;
  else if (win == WIN_COHERENT && (kind == BURST_FIXED || lock))
    b->exp_resp = RESP_SLVERR;
  b->port_err = b->exp_resp != RESP_OKAY;
  if (!b->port_err && write && poison) b->exp_resp = RESP_SLVERR;
  b->check_fail = b->port_err || (write && poison && poison_fatal);

  /* one record for the first check that fails, or for a poisoned write */
  {
    int code = 0;
    if (illegal)
      code = BHM_ERR_ILLEGAL;
    else if (kind == BURST_INCR && (addr >> 12) != (last_byte >> 12))
      code = BHM_ERR_CROSS_4K;
    else if (win == WIN_NONE || win == WIN_BLOCKED)
      code = BHM_ERR_DECODE;
    else if (win == WIN_COHERENT && (kind == BURST_FIXED || lock))
      code = BHM_ERR_FIXED_EXCL;
    else if (write && poison)
      code = BHM_ERR_WPOISON;
    if (code)
      expect_record(code, code == BHM_ERR_WPOISON && poison_fatal, 0, port, id,
                    addr & 0xffffffffffffull);
  }
  b->snoop = win == WIN_COHERENT && !(ns_honour && ns);
  for (int i = 0; i < b->nbeats; i++) {
    uint64_t a = beat_addr(addr, size, len, kind, i);
    uint64_t line = a / LINE_BYTES;
    int slot = -1;
    if (b->nslots && b->slot_line[b->nslots - 1] == line && kind != BURST_FIXED) slot = b->nslots - 1;
    if (kind == BURST_FIXED && b->nslots) slot = 0;
    for (int s = 0; slot < 0 && s < b->nslots; s++)
      if (b->slot_line[s] == line) slot = s;
    if (slot < 0) {
      slot = b->nslots++;
      b->slot_line[slot] = line;
    }
    b->beats[i].slot = slot;
    b->beats[i].lanes = beat_lanes(a, size);
    b->beats[i].first = a;
  }
  if (nbursts == capbursts) {
    capbursts = capbursts ? capbursts * 2 : 1024;
    bursts = (burst_t **)realloc(bursts, sizeof(burst_t *) * capbursts);
  }
  bursts[nbursts++] = b;
  return b;
}

/* configuration */

void m_init(int seed) {
  if (!line_hash) line_hash = (line_t **)calloc(HASH_SIZE, sizeof(line_t *));
  rng_state = mix((uint64_t)seed + 1) | 1;
  for (int p = 0; p < NUM_PORTS; p++) ord_mode[p] = ORD_STRICT;
}

void m_set_time(long long t) { now = (uint64_t)t; }

void m_set_window(int idx, int enable, int kind, int ns_honour, long long base, long long limit) {
  windows[idx].enable = enable;
  windows[idx].kind = kind;
  windows[idx].ns_honour = ns_honour;
  windows[idx].base = (uint64_t)base;
  windows[idx].limit = (uint64_t)limit;
}

void m_set_mode(int port, int mode) { ord_mode[port] = mode; }

void m_set_policy(int fatal) { poison_fatal = fatal; }

int m_errors(void) { return errors; }

int m_slice_of(long long line) { return slice_of((uint64_t)line); }

/* error records that fabric faults, refresh errors and poisoned fetches must log */
enum { REC_CLEAN_INV = 6, REC_TIMEOUT = 7, REC_STRAY = 8, REC_RPOISON = 11, REC_REFRESH = 12 };

typedef struct {
  int code;
  int fatal;
  int slice;
  uint64_t addr;
  int min;
  int max;
  int seen;
  uint64_t t;
} rexp_t;

static rexp_t *rexp;
static int nrexp, caprexp;

static void fab_settle(void);

static void rec_expect_fatal(int code, int fatal, int slice, uint64_t addr, int min, int max) {
  if (nrexp == caprexp) {
    caprexp = caprexp ? caprexp * 2 : 256;
    rexp = (rexp_t *)realloc(rexp, sizeof(rexp_t) * caprexp);
  }
  rexp_t *r = &rexp[nrexp++];
  r->code = code;
  r->fatal = fatal;
  r->slice = slice;
  r->addr = addr;
  r->min = min;
  r->max = max;
  r->seen = 0;
  r->t = now;
  expect_slice_records(code, fatal, slice, addr, min, max);
}

static void rec_expect(int code, int slice, uint64_t addr, int min, int max) {
  rec_expect_fatal(code, 0, slice, addr, min, max);
}

static int rexp_same(const rexp_t *a, const rexp_t *b) {
  return a->code == b->code && a->fatal == b->fatal && a->slice == b->slice && a->addr == b->addr;
}

/* one more record of an optional kind is certain, taken first by an entry that has seen one */
static void rec_require(int code, int fatal, int slice, uint64_t addr) {
  rexp_t key = {code, fatal, slice, addr, 0, 0, 0, 0};
  rexp_t *pick = NULL;
  for (int i = 0; i < nrexp; i++) {
    rexp_t *r = &rexp[i];
    if (!rexp_same(r, &key) || r->min >= r->max) continue;
    if (!pick || (r->seen > r->min && pick->seen <= pick->min)) pick = r;
  }
  if (!pick) {
    rec_expect_fatal(code, fatal, slice, addr, 1, 1);
    return;
  }
  pick->min++;
  require_slice_record(code, fatal, slice, addr);
}

static int fabric_code(int code) {
  return code == REC_CLEAN_INV || code == REC_TIMEOUT || code == REC_STRAY || code == REC_REFRESH ||
         code == REC_RPOISON;
}

/* a record read from the queue head; codes of other sources are not predicted here */
void m_rec_seen(int info, long long addr) {
  int code = info & 15, fatal = info >> 4 & 1, src = info >> 5 & 1, unit = info >> 6 & 3;
  int id = info >> 8 & 255;
  if (!(info >> 31 & 1) || !fabric_code(code)) return;
  if (!src || id || (fatal && code != REC_RPOISON))
    fail("record %08x: code %d must be a non-fatal slice record with ID 0", info, code);
  rexp_t key = {code, fatal, unit, (uint64_t)addr, 0, 0, 0, 0};
  rexp_t *pick = NULL;
  for (int i = 0; i < nrexp && !pick; i++)
    if (rexp_same(&rexp[i], &key) && rexp[i].seen < rexp[i].min) pick = &rexp[i];
  for (int i = 0; i < nrexp && !pick; i++)
    if (rexp_same(&rexp[i], &key) && rexp[i].seen < rexp[i].max) pick = &rexp[i];
  if (!pick) {
    fail("unexpected record: code %d%s slice %d address 0x%llx", code, fatal ? " (fatal)" : "",
         unit, addr);
    return;
  }
  pick->seen++;
}

/* every predicted record was read, unless the queue overflowed, and the counters agree */
void m_rec_final(int overflow, long long clean_inv, long long timeout, long long stray,
                 long long refresh, long long rpoison) {
  static const int codes[5] = {REC_CLEAN_INV, REC_TIMEOUT, REC_STRAY, REC_REFRESH, REC_RPOISON};
  long long counted[5] = {clean_inv, timeout, stray, refresh, rpoison};
  fab_settle();
  for (int c = 0; c < 5; c++) {
    long long lo = 0, hi = 0;
    for (int i = 0; i < nrexp; i++)
      if (rexp[i].code == codes[c]) {
        lo += rexp[i].min;
        hi += rexp[i].max;
      }
    if (counted[c] < lo || counted[c] > hi)
      fail("error counter of code %d reads %lld, expected %lld to %lld", codes[c], counted[c], lo,
           hi);
    printf("model: records of code %d: %lld (expected %lld to %lld)\n", codes[c], counted[c], lo,
           hi);
  }
  /* entries of one code and address are taken in any order, so they are summed */
  uint8_t *done = (uint8_t *)calloc(nrexp ? nrexp : 1, 1);
  for (int i = 0; i < nrexp; i++) {
    if (done[i]) continue;
    int lo = 0, hi = 0, seen = 0;
    for (int j = i; j < nrexp; j++)
      if (!done[j] && rexp_same(&rexp[i], &rexp[j])) {
        done[j] = 1;
        lo += rexp[j].min;
        hi += rexp[j].max;
        seen += rexp[j].seen;
      }
    if (seen > hi)
      fail("%d records of code %d for slice %d address 0x%llx, at most %d predicted", seen,
           rexp[i].code, rexp[i].slice, (unsigned long long)rexp[i].addr, hi);
    if (!overflow && seen < lo)
      fail("%d records of code %d for slice %d address 0x%llx, at least %d predicted (fault at "
           "%llu)", seen, rexp[i].code, rexp[i].slice, (unsigned long long)rexp[i].addr, lo,
           (unsigned long long)rexp[i].t);
  }
  free(done);
}

/* the one outstanding request that a snoop of this kind to the line can serve */
typedef struct {
  burst_t *b;
  int slot;
  wline_t *w;
  int n;
} cand_t;

static cand_t fab_candidate(int kind, uint64_t line) {
  cand_t c = {NULL, 0, NULL, 0};
  if (kind == SNP_SR) {
    for (int h = nbursts - 1; h >= 0 && h >= nbursts - 4096; h--) {
      burst_t *b = bursts[h];
      if (b->write || b->done || b->port_err || !b->snoop) continue;
      for (int s = 0; s < b->nslots; s++)
        if (b->slot_line[s] == line && !b->slot_done[s]) {
          c.b = b;
          c.slot = s;
          c.n++;
        }
    }
  } else {
    line_t *l = get_line(line);
    for (int k = 0; k < l->nwrites; k++) {
      wline_t *w = &wl[l->writes[k]];
      burst_t *b = bursts[w->burst];
      if (b->done || b->port_err || !b->snoop || w->landed) continue;
      c.w = w;
      c.n++;
    }
  }
  return c;
}

int m_fab_can_fail(int kind, long long line) {
  cand_t c = fab_candidate(kind, (uint64_t)line);
  return c.n == 1 && (!c.w || c.w->lands == 1);
}

/* a fault that fails a request is placed on a snoop, so it fails exactly one of the requests
   that could have issued the snoop (at most one for an answer inside the declaration window).
   each candidate is decided by its response or by an ordering rule, and the faults are matched
   to the failed requests once the traffic is done */
enum { FS_NONE = 0, FS_OPEN = 1, FS_FAILED = 2, FS_KEPT = 3, FS_EITHER = 4 };
#define TICKET_CANDS 64

typedef struct {
  int read;
  int index;
  int slot;
} fref_t;

typedef struct {
  int code;
  int slice;
  int optional;
  int reported;
  uint64_t line;
  uint64_t t;
  int rexp;
  int n;
  fref_t cand[TICKET_CANDS];
} ticket_t;

static ticket_t *tickets;
static int ntickets, captickets;
static uint64_t count_fab_shared, count_window[3];

static int fstate_get(fref_t r) {
  return r.read ? bursts[r.index]->slot_state[r.slot] : wl[r.index].fstate;
}

static void fstate_set(fref_t r, int st) {
  if (r.read)
    bursts[r.index]->slot_state[r.slot] = (uint8_t)st;
  else
    wl[r.index].fstate = st;
}

static int same_ref(fref_t a, fref_t b) {
  return a.read == b.read && a.index == b.index && (!a.read || a.slot == b.slot);
}

/* every beat of the line has arrived, so its snoop may have been issued */
static int write_line_in(wline_t *w) {
  burst_t *b = bursts[w->burst];
  for (int i = b->beat_next; i < b->nbeats; i++)
    if (&wl[b->first_wl + b->beats[i].slot] == w) return 0;
  return 1;
}

/* The election takes the oldest waiter of its group, and two requests of one port in one queue
   reach the slice in port order. A younger read cannot take the line before an older read of its
   port has issued its first SR there, which has not happened while the line has seen no SR since
   the older read's AR other than the one being placed */
static int read_behind_older(int h, uint64_t line) {
  burst_t *b = bursts[h];
  line_t *l = get_line(line);
  for (int g = h - 1; g >= 0 && g >= h - 4096; g--) {
    burst_t *o = bursts[g];
    if (o->port != b->port || o->write || o->done || o->port_err || !o->snoop) continue;
    for (int s = 0; s < o->nslots; s++)
      if (o->slot_line[s] == line && !o->slot_done[s] && o->slot_fail[s] != 1 &&
          l->nsr - o->slot_sr0[s] <= 1)
        return 1;
  }
  return 0;
}

/* A write ordered after an older write of its port to the same line is elected only after that
   write has left the line, which a write that lands does at its data handshake. A commit head is
   never younger than an uncounted write of its port, and a released or yielded write keeps its
   age. An older write that may have failed, was aborted or has no byte to write is not counted */
static int write_behind_older(wline_t *w, line_t *l) {
  for (int k = 0; k < l->nwrites; k++) {
    wline_t *u = &wl[l->writes[k]];
    if (u == w) break;
    if (u->port != w->port || u->burst == w->burst || u->landed || u->lands != 1 || !u->strb)
      continue;
    if (u->fstate != FS_NONE) continue;
    burst_t *ub = bursts[u->burst];
    if (ub->done || ub->port_err || ub->check_fail) continue;
    if (w->follow_all || (w->follow_cls && u->cls == w->cls)) return 1;
  }
  return 0;
}

/* the outstanding requests that a snoop of this kind to the line can serve, at its handshake */
static int cand_list(int kind, uint64_t line, fref_t *out) {
  int n = 0;
  if (kind == SNP_SR) {
    for (int h = nbursts - 1; h >= 0 && h >= nbursts - 4096; h--) {
      burst_t *b = bursts[h];
      if (b->write || b->done || b->port_err || !b->snoop) continue;
      for (int s = 0; s < b->nslots; s++) {
        if (b->slot_line[s] != line || b->slot_done[s] || b->slot_fail[s] == 1) continue;
        if (b->slot_state[s] == FS_FAILED || b->slot_state[s] == FS_KEPT) continue;
        if (read_behind_older(h, line)) continue;
        if (n < TICKET_CANDS) out[n] = (fref_t){1, h, s};
        n++;
      }
    }
  } else {
    line_t *l = get_line(line);
    for (int k = 0; k < l->nwrites; k++) {
      wline_t *w = &wl[l->writes[k]];
      burst_t *b = bursts[w->burst];
      if (b->done || b->port_err || b->check_fail || !b->snoop || w->landed) continue;
      if (w->fstate == FS_FAILED || w->fstate == FS_KEPT || !write_line_in(w)) continue;
      if ((kind == SNP_SI) != (w->strb == ~0ull)) continue;
      if (write_behind_older(w, l)) continue;
      if (n < TICKET_CANDS) out[n] = (fref_t){0, l->writes[k], 0};
      n++;
    }
  }
  return n;
}

int m_fab_candidates(int kind, long long line) {
  fref_t c[TICKET_CANDS];
  int n = cand_list(kind, (uint64_t)line, c);
  return n > TICKET_CANDS ? 0 : n;
}

static void fail_write(wline_t *w) {
  burst_t *b = bursts[w->burst];
  if (w->lands == 1) {
    w->lands = 0;
    w->visible_due = 0;
    if (b->exp_resp == RESP_OKAY) b->exp_resp = RESP_SLVERR;
  }
  w->fstate = FS_FAILED;
}

static void fab_ticket(int slice, int kind, uint64_t line, int code, int optional) {
  fref_t c[TICKET_CANDS];
  int n = cand_list(kind, line, c);
  if (n == 0 || n > TICKET_CANDS) {
    fail("fabric fault on line 0x%llx: %d requests could have issued the snoop",
         (unsigned long long)line, n);
    return;
  }
  if (n > 1) count_fab_shared++;
  if (ntickets == captickets) {
    captickets = captickets ? captickets * 2 : 64;
    tickets = (ticket_t *)realloc(tickets, sizeof(ticket_t) * captickets);
  }
  ticket_t *t = &tickets[ntickets++];
  t->code = code;
  t->slice = slice;
  t->optional = optional;
  t->reported = 0;
  t->line = line;
  t->t = now;
  t->n = n;
  memcpy(t->cand, c, sizeof(fref_t) * n);
  rec_expect(code, slice, line * LINE_BYTES, optional ? 0 : 1, 1);
  t->rexp = nrexp - 1;
  /* a single candidate that no other fault names fails now */
  if (!optional && n == 1 && fstate_get(c[0]) == FS_NONE) {
    if (c[0].read)
      bursts[c[0].index]->slot_fail[c[0].slot] = 1;
    else
      fail_write(&wl[c[0].index]);
    fstate_set(c[0], FS_FAILED);
    return;
  }
  for (int i = 0; i < n; i++) {
    if (fstate_get(c[i]) != FS_NONE) continue;
    if (c[i].read) {
      bursts[c[i].index]->slot_fail[c[i].slot] = 2;
      fstate_set(c[i], FS_OPEN);
    } else {
      fstate_set(c[i], wl[c[i].index].lands == 1 ? FS_OPEN : FS_EITHER);
    }
  }
}

/* the snoop's request fails with SLVERR and logs one record of the code */
void m_fab_fail(int slice, int kind, long long line_in, int code) {
  fab_ticket(slice, kind, (uint64_t)line_in, code, 0);
}

/* the complete answer arrives between T and T + 256 cycles: taken, or a timeout */
void m_fab_window(int slice, int kind, long long line_in, int modified) {
  fab_ticket(slice, kind, (uint64_t)line_in, REC_TIMEOUT, 1);
  /* after an SR the CPU line is written to memory either way */
  if (modified && kind == SNP_SR) {
    line_t *l = get_line((uint64_t)line_in);
    l->refresh_due++;
    if (l->sr_owed > 0) l->sr_owed--;
  }
}

/* an open candidate shown to have failed must not land later, and its burst answers SLVERR */
static void open_write_failed(wline_t *w) {
  if (w->fstate != FS_OPEN) return;
  fail_write(w);
}

/* augmenting paths over faults and candidates */
typedef struct {
  int nl, nr;
  uint8_t *adj;
  int *match_r;
  uint8_t *seen;
} bip_t;

static int bip_try(bip_t *g, int u) {
  for (int v = 0; v < g->nr; v++) {
    if (!g->adj[u * g->nr + v] || g->seen[v]) continue;
    g->seen[v] = 1;
    if (g->match_r[v] < 0 || bip_try(g, g->match_r[v])) {
      g->match_r[v] = u;
      return 1;
    }
  }
  return 0;
}

/* every fault failed a request of its own, and every failed candidate has a fault */
static void fab_settle(void) {
  static int reported_failed;
  if (!ntickets) return;
  fref_t *refs = (fref_t *)malloc(sizeof(fref_t) * ntickets * TICKET_CANDS);
  int nref = 0;
  for (int t = 0; t < ntickets; t++)
    for (int i = 0; i < tickets[t].n; i++) {
      int k;
      for (k = 0; k < nref && !same_ref(refs[k], tickets[t].cand[i]); k++)
        ;
      if (k == nref) refs[nref++] = tickets[t].cand[i];
    }
  uint8_t *in = (uint8_t *)calloc((size_t)ntickets * nref, 1);
  for (int t = 0; t < ntickets; t++)
    for (int i = 0; i < tickets[t].n; i++)
      for (int k = 0; k < nref; k++)
        if (same_ref(refs[k], tickets[t].cand[i])) in[t * nref + k] = 1;

  /* each required fault to a distinct candidate that may have failed */
  bip_t g = {ntickets, nref, (uint8_t *)calloc((size_t)ntickets * nref, 1),
             (int *)malloc(sizeof(int) * (nref ? nref : 1)), (uint8_t *)malloc(nref ? nref : 1)};
  for (int t = 0; t < ntickets; t++)
    for (int k = 0; k < nref; k++) {
      int st = fstate_get(refs[k]);
      g.adj[t * nref + k] = in[t * nref + k] && !tickets[t].optional && st != FS_KEPT;
    }
  for (int k = 0; k < nref; k++) g.match_r[k] = -1;
  for (int t = 0; t < ntickets; t++) {
    if (tickets[t].optional) continue;
    memset(g.seen, 0, nref ? nref : 1);
    if (!bip_try(&g, t) && !tickets[t].reported) {
      tickets[t].reported = 1;
      fail("fabric fault of code %d on line 0x%llx at cycle %llu failed none of the %d requests "
           "that could have issued its snoop, or one that another fault failed",
           tickets[t].code, (unsigned long long)tickets[t].line, (unsigned long long)tickets[t].t,
           tickets[t].n);
    }
  }

  /* each failed candidate to a distinct fault */
  bip_t h = {nref, ntickets, (uint8_t *)calloc((size_t)ntickets * nref, 1),
             (int *)malloc(sizeof(int) * ntickets), (uint8_t *)malloc(ntickets)};
  for (int k = 0; k < nref; k++)
    for (int t = 0; t < ntickets; t++) h.adj[k * ntickets + t] = in[t * nref + k];
  for (int t = 0; t < ntickets; t++) h.match_r[t] = -1;
  for (int k = 0; k < nref; k++) {
    if (fstate_get(refs[k]) != FS_FAILED) continue;
    memset(h.seen, 0, ntickets);
    if (!bip_try(&h, k) && !reported_failed) {
      reported_failed = 1;
      if (refs[k].read)
        fail("port %d read of line 0x%llx failed, but every fabric fault on its line is taken by "
             "another request", bursts[refs[k].index]->port,
             (unsigned long long)bursts[refs[k].index]->slot_line[refs[k].slot]);
      else
        fail("port %d write #%u to line 0x%llx failed, but every fabric fault on its line is "
             "taken by another request", wl[refs[k].index].port, wl[refs[k].index].idx,
             (unsigned long long)wl[refs[k].index].line);
    }
  }

  /* a window answer logs its record exactly when its request failed */
  count_window[0] = count_window[1] = count_window[2] = 0;
  for (int t = 0; t < ntickets; t++) {
    ticket_t *tk = &tickets[t];
    if (!tk->optional) continue;
    int failed = 0, kept = 0, shared = 0;
    for (int i = 0; i < tk->n; i++) {
      int st = fstate_get(tk->cand[i]);
      if (st == FS_FAILED) failed++;
      if (st == FS_KEPT) kept++;
      for (int u = 0; u < ntickets; u++)
        if (u != t && st == FS_FAILED)
          for (int j = 0; j < tickets[u].n; j++)
            if (same_ref(tickets[u].cand[j], tk->cand[i])) shared = 1;
    }
    if (kept == tk->n) {
      rexp[tk->rexp].max = 0;
      count_window[0]++;
    } else if (failed == 1 && kept == tk->n - 1 && !shared) {
      rexp[tk->rexp].min = 1;
      count_window[1]++;
    } else {
      count_window[2]++;
    }
  }
  free(refs);
  free(in);
  free(g.adj);
  free(g.match_r);
  free(g.seen);
  free(h.adj);
  free(h.match_r);
  free(h.seen);
}

void m_fab_report(void) {
  fab_settle();
  printf("model: %d request-failing fabric faults, %llu of them on a snoop that several requests "
         "could have issued\n", ntickets, (unsigned long long)count_fab_shared);
  printf("model: answers between T and T + 256 cycles: %llu taken, %llu treated as late, %llu "
         "undecided\n", (unsigned long long)count_window[0], (unsigned long long)count_window[1],
         (unsigned long long)count_window[2]);
}

long long m_fab_shared(void) { return (long long)count_fab_shared; }

/* a poisoned fetch may log RPOISON, and the read that it serves must (see check_group) */
static void poison_fetch(line_t *l, uint64_t mask) {
  l->pf_t[l->npf % 32] = now;
  l->pf_mask[l->npf % 32] = mask;
  l->npf++;
  rec_expect_fatal(REC_RPOISON, poison_fatal, slice_of(l->addr), l->addr * LINE_BYTES, 0, 1);
}

/* an agent's write-back accepted by the home node after the snoop and before its answer */
void m_fab_writeback(long long line_in, const svBitVecVal *data, long long poison) {
  line_t *l = get_line((uint64_t)line_in);
  for (int b = 0; b < LINE_BYTES; b++) l->mem[b] = byte_of(data, b);
  l->mem_poison = (uint64_t)poison;
  if (memcmp(l->mem, l->val, LINE_BYTES) != 0 || l->mem_poison != l->val_poison)
    fail("fabric model: write-back of line 0x%llx is not the line's current value", line_in);
}

/* a duplicate or a stray beat: STRAY records with address 0 */
void m_fab_stray(int slice, int count) { rec_expect(REC_STRAY, slice, 0, count, count); }

/* MODIFIED without its data: the CPU line is lost by the fabric, memory is the line's value */
void m_fab_lost(long long line_in) {
  line_t *l = get_line((uint64_t)line_in);
  if (l->sr_mod_t == now + 1 && l->sr_owed > 0) l->sr_owed--;
  if (l->own_mod_t == now + 1 && l->cpu_held > 0) l->cpu_held--;
  for (int a = 0; a < NUM_AGENTS; a++) l->state[a] = ST_I;
  memcpy(l->val, l->mem, LINE_BYTES);
  l->val_poison = l->mem_poison;
  add_version(l);
}

/* MODIFIED with its data after the timeout: the CPU line must be written to memory */
void m_fab_late_modified(long long line_in) {
  line_t *l = get_line((uint64_t)line_in);
  l->refresh_due++;
  if (l->sr_mod_t == now + 1 && l->sr_owed > 0) l->sr_owed--;
  if (l->own_mod_t == now + 1 && l->cpu_held > 0) l->cpu_held--;
}

/* the CPU line is delivered with poison marks, which it keeps from now on */
void m_fab_poison(long long line_in, long long mask) {
  line_t *l = get_line((uint64_t)line_in);
  int fresh = l->val_poison == 0 && mask != 0;
  l->val_poison |= (uint64_t)mask;
  add_version(l);
  if (fresh && l->sr_mod_t == now + 1)
    poison_fetch(l, l->val_poison);
  else if (l->sr_mod_t == now + 1 && l->npf > 0 && l->pf_t[(l->npf - 1) % 32] == now)
    l->pf_mask[(l->npf - 1) % 32] = l->val_poison;
}

/* reset of the whole system: every outstanding transaction is abandoned */
void m_reset(void) {
  for (int p = 0; p < NUM_PORTS; p++) {
    for (int i = 0; i < MAX_IDS; i++) {
      while (wq[p][i].n) {
        bursts[q_front(&wq[p][i])]->done = 2;
        q_pop(&wq[p][i]);
      }
      while (rq[p][i].n) {
        bursts[q_front(&rq[p][i])]->done = 2;
        q_pop(&rq[p][i]);
      }
    }
    while (wdata_q[p].n) q_pop(&wdata_q[p]);
    nearly[p] = 0;
  }
  /* unlanded writes may or may not have reached memory */
  for (int i = 0; i < nwl; i++)
    if (!wl[i].landed) wl[i].lands = -1;
  for (uint32_t h = 0; h < HASH_SIZE; h++)
    for (line_t *l = line_hash[h]; l; l = l->next) {
      for (int a = 0; a < NUM_AGENTS; a++) {
        if (l->state[a] == ST_M) {
          memcpy(l->mem, l->val, LINE_BYTES);
          l->mem_poison = l->val_poison;
        }
        l->state[a] = ST_I;
      }
      memcpy(l->val, l->mem, LINE_BYTES);
      l->val_poison = l->mem_poison;
      l->bridge_holds = l->bridge_reader = l->isnp_pending = l->regained = l->reader_again = 0;
      l->refresh_due = 0;
      l->sr_owed = 0;
      l->cpu_held = 0;
      add_version(l);
    }
  nrexp = 0;
  ntickets = 0;
}

/* device requests, called at the handshakes */

int m_aw(int port, int id, long long addr, int len, int size, int kind, int lock, int user) {
  burst_t *b = new_burst(port, id, 1, (uint64_t)addr, len, size, kind, lock, (uint32_t)user);
  int h = nbursts - 1;
  int poison = (user >> 19) & 1;
  int ro = (user >> 16) & 1;
  b->first_wl = nwl;
  for (int s = 0; s < b->nslots; s++) {
    if (nwl == capwl) {
      capwl = capwl ? capwl * 2 : 4096;
      wl = (wline_t *)realloc(wl, sizeof(wline_t) * capwl);
    }
    wline_t *w = &wl[nwl];
    memset(w, 0, sizeof(*w));
    w->port = port;
    w->burst = h;
    w->line = b->slot_line[s];
    w->poison = poison;
    w->cls = b->cls;
    set_follow(b->mode, ro, b->ido, 0, &w->follow_all, &w->follow_cls);
    w->lands = !b->port_err && !(poison && poison_fatal);
    if (port_nwl[port] == port_capwl[port]) {
      port_capwl[port] = port_capwl[port] ? port_capwl[port] * 2 : 4096;
      port_wl[port] = (int *)realloc(port_wl[port], sizeof(int) * port_capwl[port]);
    }
    w->idx = port_nwl[port];
    port_wl[port][port_nwl[port]++] = nwl;
    line_t *l = get_line(w->line);
    if (l->nwrites == l->capwrites) {
      l->capwrites = l->capwrites ? l->capwrites * 2 : 8;
      l->writes = (int *)realloc(l->writes, sizeof(int) * l->capwrites);
    }
    l->writes[l->nwrites++] = nwl;
    nwl++;
  }
  q_push(&wq[port][id], h);
  q_push(&wdata_q[port], h);
  drain_early(port);
  return h;
}

/* pick write data that differs from the line's current value and from every pending write */
void m_gen_beat(long long addr, int size, svBitVecVal *data) {
  uint64_t a = (uint64_t)addr;
  uint64_t lanes = beat_lanes(a, size);
  line_t *l = get_line(a / LINE_BYTES);
  uint8_t bytes[LINE_BYTES];
  for (int b = 0; b < LINE_BYTES; b++) {
    uint8_t v = (uint8_t)rnd64();
    if (lanes >> b & 1) {
      for (int tries = 0; tries < 256; tries++) {
        int clash = v == l->val[b];
        for (int k = l->nwrites - 1; !clash && k >= 0 && k >= l->nwrites - 64; k--) {
          wline_t *w = &wl[l->writes[k]];
          if (!w->landed && (w->strb >> b & 1) && w->data[b] == v) clash = 1;
        }
        if (!clash) break;
        v++;
      }
    }
    bytes[b] = v;
  }
  for (int i = 0; i < 16; i++)
    data[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 |
              (uint32_t)bytes[4 * i + 2] << 16 | (uint32_t)bytes[4 * i + 3] << 24;
}

/* the burst's WLAST is misplaced on purpose: it is aborted and no line of it lands */
void m_wlast_fault(int h) {
  burst_t *b = bursts[h];
  b->wlast_fault = 1;
  if (b->check_fail) return;
  expect_record(BHM_ERR_WLAST, 0, 0, b->port, b->id, b->addr & 0xffffffffffffull);
  b->exp_resp = RESP_SLVERR;
  for (int s = 0; s < b->nslots; s++) wl[b->first_wl + s].lands = 0;
}

static uint8_t byte_of(const svBitVecVal *v, int b) { return (uint8_t)(v[b / 4] >> (8 * (b % 4))); }


void m_w_beat(int port, const svBitVecVal *data, long long strb, int last) {
  uint8_t bytes[LINE_BYTES];
  for (int i = 0; i < LINE_BYTES; i++) bytes[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  if (q_front(&wdata_q[port]) < 0 || nearly[port]) {
    if (nearly[port] == 1024) {
      fail("port %d: more than 1024 W beats ahead of their AW", port);
      return;
    }
    early_t *e = &early[port][nearly[port]++];
    memcpy(e->data, bytes, LINE_BYTES);
    e->strb = (uint64_t)strb;
    e->last = last;
    return;
  }
  w_beat(port, bytes, (uint64_t)strb, last);
}

static void drain_early(int port) {
  int used = 0;
  while (used < nearly[port] && q_front(&wdata_q[port]) >= 0) {
    early_t *e = &early[port][used++];
    w_beat(port, e->data, e->strb, e->last);
  }
  memmove(early[port], early[port] + used, sizeof(early_t) * (nearly[port] - used));
  nearly[port] -= used;
}

static void w_beat(int port, const uint8_t *bytes, uint64_t strb_in, int last) {
  long long strb = (long long)strb_in;
  int h = q_front(&wdata_q[port]);
  burst_t *b = bursts[h];
  beat_t *bt = &b->beats[b->beat_next];
  if (last != (b->beat_next == b->len) && !b->wlast_fault)
    fail("port %d id %d: testbench WLAST placement differs from AWLEN (beat %d)", port, b->id,
         b->beat_next);
  wline_t *w = &wl[b->first_wl + bt->slot];
  uint64_t m = bt->lanes & (uint64_t)strb;
  for (int i = 0; i < LINE_BYTES; i++)
    if (m >> i & 1) w->data[i] = bytes[i];
  w->strb |= m;
  b->beat_next++;
  if (b->beat_next == b->nbeats) {
    q_pop(&wdata_q[port]);
    b->t_last_w = now;
  }
}

int m_ar(int port, int id, long long addr, int len, int size, int kind, int lock, int user) {
  burst_t *b = new_burst(port, id, 0, (uint64_t)addr, len, size, kind, lock, (uint32_t)user);
  b->widx = port_nwl[port];
  for (int s = 0; s < b->nslots; s++) b->slot_sr0[s] = get_line(b->slot_line[s])->nsr;
  int h = nbursts - 1;
  q_push(&rq[port][id], h);
  return h;
}

/* writes that a device write or read must follow, closed over the port's order */
typedef void (*visit_fn)(wline_t *w, void *ctx);

static void walk_required(int port, uint32_t below, int all, int cls_bit, int cls, visit_fn fn,
                          void *ctx) {
  int req_all = all;
  uint8_t req_cls = cls_bit ? (uint8_t)(1u << cls) : 0;
  if (!req_all && !req_cls) return;
  for (int64_t i = (int64_t)below - 1; i >= 0 && i >= (int64_t)below - ORDER_REACH; i--) {
    wline_t *w = &wl[port_wl[port][i]];
    if (!(req_all || (req_cls >> w->cls & 1))) continue;
    /* an aborted or failed line is counted at once and orders nothing behind it */
    if (w->lands != 0) {
      if (w->follow_all) req_all = 1;
      if (w->follow_cls) req_cls |= (uint8_t)(1u << w->cls);
    }
    fn(w, ctx);
  }
}

static void mark_due(wline_t *w, void *ctx) {
  (void)ctx;
  if (w->lands == 1 && !w->visible_due) {
    w->visible_due = 1;
    w->t_due = now;
  }
}

/* a line observed by an agent must hold every write that has to be visible by now */
static void check_fresh(line_t *l, const char *who) {
  for (int k = 0; k < l->nwrites; k++) {
    wline_t *w = &wl[l->writes[k]];
    if (w->visible_due && !w->landed && w->fstate == FS_OPEN) {
      /* it can only have failed */
      open_write_failed(w);
    } else if (w->visible_due && !w->landed && w->lands == 1) {
      fail("%s observed line 0x%llx without port %d write #%u, which had to be visible since "
           "cycle %llu because a later write of its port landed",
           who, (unsigned long long)l->addr, w->port, w->idx, (unsigned long long)w->t_due);
      w->visible_due = 0;
    }
  }
}

/* home node */

void m_mem_read(int slice, long long line, svBitVecVal *data, long long *poison) {
  line_t *l = get_line((uint64_t)line);
  if (slice_of((uint64_t)line) != slice)
    fail("memory read of line 0x%llx on slice %d, its slice is %d", line, slice,
         slice_of((uint64_t)line));
  for (int i = 0; i < 16; i++)
    data[i] = (uint32_t)l->mem[4 * i] | (uint32_t)l->mem[4 * i + 1] << 8 |
              (uint32_t)l->mem[4 * i + 2] << 16 | (uint32_t)l->mem[4 * i + 3] << 24;
  *poison = (long long)l->mem_poison;
  /* a read issued after the line's last SR was answered MODIFIED is that SR's speculative read,
     whose data is discarded */
  if (l->mem_poison)
    poison_fetch(l, l->mem_poison);
}

static int write_may_land(wline_t *w) {
  if (w->lands != 1 || w->landed) return 0;
  burst_t *b = bursts[w->burst];
  if (b->beat_next < b->nbeats) {
    /* every beat of this line must be in */
    for (int i = b->beat_next; i < b->nbeats; i++)
      if (&wl[b->first_wl + b->beats[i].slot] == w) return 0;
  }
  line_t *l = get_line(w->line);
  for (int k = 0; k < l->nwrites; k++) {
    wline_t *u = &wl[l->writes[k]];
    if (u == w) break;
    if (u->port != w->port || u->landed || u->lands != 1 || u->burst == w->burst) continue;
    if (u->fstate == FS_OPEN) continue;
    if (w->follow_all || (w->follow_cls && u->cls == w->cls)) return 0;
  }
  return 1;
}

/* an older write of the port that the landed one follows and that has not landed has failed */
static void older_open_failed(wline_t *w) {
  line_t *l = get_line(w->line);
  for (int k = 0; k < l->nwrites; k++) {
    wline_t *u = &wl[l->writes[k]];
    if (u == w) break;
    if (u->port != w->port || u->landed || u->fstate != FS_OPEN || u->burst == w->burst) continue;
    if (w->follow_all || (w->follow_cls && u->cls == w->cls)) open_write_failed(u);
  }
}

/* the landing of a device write counts for the ordering of its port */
static void confirm_landing(wline_t *w) {
  if (w->fstate == FS_OPEN) w->fstate = FS_KEPT;
  older_open_failed(w);
  walk_required(w->port, wl[bursts[w->burst]->first_wl].idx, w->follow_all, w->follow_cls, w->cls,
                mark_due, NULL);
}

/* a memory write carries every byte of device write w with its poison, and the line's current
   value in its other strobed bytes */
static int bytes_fit(const wline_t *w, const line_t *l, const svBitVecVal *data, uint64_t strb,
                     uint64_t poison) {
  if ((w->strb & ~strb) != 0) return 0;
  for (int b = 0; b < LINE_BYTES; b++) {
    if (!(strb >> b & 1)) continue;
    int pb = (int)(poison >> b & 1);
    if (w->strb >> b & 1) {
      if (byte_of(data, b) != w->data[b] || pb != w->poison) return 0;
    } else if (byte_of(data, b) != l->val[b] || pb != (int)(l->val_poison >> b & 1)) {
      return 0;
    }
  }
  return 1;
}

/* a device write taken as landed by a full-line write that fitted a held CPU line as well, whose
   bytes now reach memory again before its B: that first write was the refresh */
static wline_t *landed_again(line_t *l, const svBitVecVal *data, uint64_t strb, uint64_t poison) {
  for (int k = 0; k < l->nwrites; k++) {
    wline_t *w = &wl[l->writes[k]];
    if (!w->maybe_refresh || !w->landed || bursts[w->burst]->done) continue;
    int ok = bytes_fit(w, l, data, strb, poison);
    /* no later write of its port that follows it may have landed in between */
    for (int j = k + 1; j < l->nwrites && ok; j++) {
      wline_t *u = &wl[l->writes[j]];
      if (u->port != w->port || u->burst == w->burst || !u->landed || u->t_land < w->t_maybe)
        continue;
      if (u->follow_all || (u->follow_cls && u->cls == w->cls)) ok = 0;
    }
    if (ok) return w;
  }
  return NULL;
}

void m_mem_write(int slice, long long line, const svBitVecVal *data, long long strb_in,
                 long long poison_in) {
  uint64_t strb = (uint64_t)strb_in, poison = (uint64_t)poison_in;
  line_t *l = get_line((uint64_t)line);
  count_mem_writes++;
  l->mem_writes++;
  if (slice_of((uint64_t)line) != slice)
    fail("memory write of line 0x%llx on slice %d, its slice is %d", line, slice,
         slice_of((uint64_t)line));
  int coherent = line_is_coherent((uint64_t)line);
  wline_t *match = NULL;
  for (int k = 0; k < l->nwrites && !match; k++) {
    wline_t *w = &wl[l->writes[k]];
    if (!write_may_land(w)) continue;
    if (bytes_fit(w, l, data, strb, poison)) match = w;
  }
  int refresh = 1;
  for (int b = 0; b < LINE_BYTES && refresh; b++)
    if (strb >> b & 1)
      refresh = byte_of(data, b) == l->val[b] && (poison >> b & 1) == (l->val_poison >> b & 1);
  /* a device write whose bytes equal the line's value cannot be told from a refresh by its data.
     An agent keeps a shared copy through the refresh after an SR answered MODIFIED (design review,
     DR-3), and a device write lands only after its SRI or SI removed every copy, so such a write is
     the refresh. So is one while the refresh of an SR answered MODIFIED, or of a late MODIFIED
     answer, is still owed for the line */
  int full = strb == ~0ull, held_fit = 0;
  if (match && refresh && coherent) {
    int shared = 0;
    for (int a = 0; a < NUM_AGENTS; a++) shared |= l->state[a] == ST_S;
    if (shared || l->sr_owed > 0 || l->refresh_due > 0) {
      match = NULL;
      count_value_refresh++;
    } else if (full && l->cpu_held > 0) {
      /* the holder's commit or the refresh of its CPU line. Take the device write as landed,
         and count it for its port's order only at its B, unless its bytes come again before */
      held_fit = 1;
      count_held_fit++;
    }
  }
  wline_t *again = NULL;
  if (!match && !refresh && coherent) {
    again = landed_again(l, data, strb, poison);
    match = again;
  }
  if (coherent) {
    for (int a = 0; a < NUM_AGENTS; a++) {
      if (l->state[a] == ST_M || l->state[a] == ST_E)
        fail("memory write of line 0x%llx while agent %d holds it %s", line, a,
             l->state[a] == ST_M ? "modified" : "exclusive");
      else if (l->state[a] == ST_S && match)
        fail("device write lands on line 0x%llx while agent %d holds a shared copy", line, a);
    }
  }
  if (!match && !refresh) {
    int k;
    for (k = 0; k < LINE_BYTES; k++)
      if (strb >> k & 1 && byte_of(data, k) != l->val[k]) break;
    fail("memory write of line 0x%llx (strobes %016llx) matches no accepted device write and is "
         "not the line's current value (first differing byte %d: written %02x, current %02x)",
         line, (unsigned long long)strb, k, k < 64 ? byte_of(data, k) : 0,
         k < 64 ? l->val[k] : 0);
  }
  for (int b = 0; b < LINE_BYTES; b++)
    if (strb >> b & 1) {
      l->mem[b] = byte_of(data, b);
      l->mem_poison = (l->mem_poison & ~(1ull << b)) | ((poison >> b & 1) << b);
    }
  if (match) {
    for (int b = 0; b < LINE_BYTES; b++)
      if (match->strb >> b & 1) {
        l->val[b] = match->data[b];
        l->val_poison = (l->val_poison & ~(1ull << b)) | ((uint64_t)match->poison << b);
      }
    l->last_write = (int)(match - wl);
    match->landed = 1;
    match->t_land = now;
    match->land_ord = l->landed++;
    add_version(l);
    if (again) {
      count_held_relanded++;
      count_refresh++;
    } else {
      count_lands++;
    }
    if (full && l->cpu_held > 0) l->cpu_held--;
    match->maybe_refresh = held_fit;
    match->t_maybe = now;
    if (!held_fit) confirm_landing(match);
  } else if (refresh) {
    l->last_write = -1;
    count_refresh++;
    if (l->refresh_due > 0)
      l->refresh_due--;
    else if (l->sr_owed > 0)
      l->sr_owed--;
    else if (full && l->cpu_held > 0)
      l->cpu_held--;
  } else {
    memcpy(l->val, l->mem, LINE_BYTES);
    l->val_poison = l->mem_poison;
    add_version(l);
  }
  if (coherent || window_of((uint64_t)line * LINE_BYTES, NULL) == WIN_NONSNOOP) {
    if (memcmp(l->mem, l->val, LINE_BYTES) != 0 || l->mem_poison != l->val_poison) {
      int k;
      for (k = 0; k < LINE_BYTES; k++)
        if (l->mem[k] != l->val[k]) break;
      fail("after a memory write line 0x%llx differs from its coherent value at byte %d "
           "(memory %02x, expected %02x): a held CPU line was not merged or written back",
           line, k, k < 64 ? l->mem[k] : 0, k < 64 ? l->val[k] : 0);
      memcpy(l->mem, l->val, LINE_BYTES);
      l->mem_poison = l->val_poison;
    }
  }
}

/* the home node answered an error: a device write-back fails its burst, a read may fail its line */
void m_mem_error(long long line_in, int code, int is_write) {
  line_t *l = get_line((uint64_t)line_in);
  int mem_code = code == RESP_DECERR ? BHM_ERR_MEM_DECERR : BHM_ERR_MEM_SLVERR;
  uint64_t addr = (uint64_t)line_in * LINE_BYTES;
  if (is_write) {
    /* a write that carried no device write is a refresh, logged only */
    count_mem_err[l->last_write >= 0 ? 1 : 2]++;
    if (l->last_write >= 0) {
      expect_record(mem_code, 0, 1, slice_of((uint64_t)line_in), 0, addr);
      bursts[wl[l->last_write].burst]->alt_resp |= 1 << code;
    } else {
      rec_expect(REC_REFRESH, slice_of(l->addr), l->addr * LINE_BYTES, 1, 1);
    }
  } else {
    expect_record(mem_code, 0, 1, slice_of((uint64_t)line_in), 0, addr);
    count_mem_err[0]++;
    l->rd_err_t[l->nrd_err % 8] = now;
    l->rd_err_code[l->nrd_err % 8] = code;
    l->nrd_err++;
  }
}

int m_last_writer(long long line) {
  line_t *l = get_line((uint64_t)line);
  return l->last_write >= 0 ? wl[l->last_write].port : -1;
}

long long m_line_writes(long long line) { return (long long)get_line((uint64_t)line)->mem_writes; }

/* responses at the root ports */

void m_b(int port, int id, int resp) {
  int h = q_front(&wq[port][id]);
  if (h < 0) {
    fail("port %d: B with id %d but no write burst outstanding with that id", port, id);
    return;
  }
  q_pop(&wq[port][id]);
  burst_t *b = bursts[h];
  b->done = 1;
  {
    uint64_t start = b->t_last_w > b->t_issue ? b->t_last_w : b->t_issue;
    if (now - start > longest_request) longest_request = now - start;
    if (now - start > longest_port[port]) longest_port[port] = now - start;
  }
  /* a line that a fabric fault may have failed is decided by its memory write */
  int maybe = 0;
  for (int s = 0; s < b->nslots; s++) {
    wline_t *w = &wl[b->first_wl + s];
    /* its only write may have been the refresh of the CPU line that a failed write held */
    if (w->maybe_refresh) {
      w->maybe_refresh = 0;
      if (w->fstate == FS_OPEN && resp != RESP_OKAY) {
        w->fstate = FS_EITHER;
        maybe = 1;
      } else {
        confirm_landing(w);
      }
      continue;
    }
    if (w->fstate != FS_OPEN) continue;
    if (w->landed) {
      w->fstate = FS_KEPT;
    } else if (w->strb) {
      fail_write(w);
    } else {
      w->fstate = FS_EITHER;
      maybe = 1;
    }
  }
  int allowed = b->alt_resp ? b->alt_resp | (b->exp_resp == RESP_SLVERR ? 1 << RESP_SLVERR : 0)
                            : 1 << b->exp_resp;
  if (maybe) allowed |= 1 << RESP_SLVERR;
  if (!(allowed >> resp & 1))
    fail("port %d id %d: B %d, expected one of the codes in mask %x (addr 0x%llx len %d size %d "
         "burst %d user %05x)",
         port, id, resp, allowed, (unsigned long long)b->addr, b->len, b->size, b->kind, b->user);
  if (b->beat_next < b->nbeats)
    fail("port %d id %d: B before the last W beat", port, id);
  for (int s = 0; s < b->nslots; s++) {
    wline_t *w = &wl[b->first_wl + s];
    if (w->lands == 1 && !w->landed && w->strb)
      fail("port %d id %d: B before line 0x%llx of the burst reached memory", port, id,
           (unsigned long long)w->line);
  }
}

typedef struct {
  uint64_t line;
  uint32_t need;
  int missing;
  wline_t *miss_w;
  uint64_t t_lo;
  wline_t *unwritten;
} read_ctx_t;

/* latest ownership answer (SRI or SI) delivered for the line no later than t */
static uint64_t own_time(line_t *l, uint64_t t) {
  uint64_t best = 0;
  for (int i = 0; i < 8 && i < l->nown; i++)
    if (l->own_t[i] <= t && l->own_t[i] > best) best = l->own_t[i];
  return best;
}

static void read_need(wline_t *w, void *ctx) {
  read_ctx_t *c = (read_ctx_t *)ctx;
  if (w->lands != 1) return;
  /* the ordering point lies after every required write was counted, which is no earlier than
     its ownership, or its data handshake when it skipped the snoop */
  if (!bursts[w->burst]->snoop) {
    if (w->landed) {
      if (w->t_land > c->t_lo) c->t_lo = w->t_land;
    } else if (w->strb) {
      c->unwritten = w;
    }
  } else {
    uint64_t t = own_time(get_line(w->line), w->landed ? w->t_land : now);
    if (t > c->t_lo) c->t_lo = t;
  }
  if (w->line != c->line) return;
  if (!w->landed && w->fstate == FS_OPEN) {
    open_write_failed(w);
  } else if (!w->landed) {
    c->missing = 1;
    c->miss_w = w;
  } else if (w->land_ord + 1 > c->need) {
    c->need = w->land_ord + 1;
  }
}

static void check_group(burst_t *b) {
  if (b->group_slot < 0 || b->group_n == 0) return;
  uint64_t line = b->slot_line[b->group_slot];
  line_t *l = get_line(line);
  int exp_resp = b->exp_resp;
  int first_group = !b->slot_done[b->group_slot];
  count_reads_checked++;
  b->slot_done[b->group_slot] = 1;
  if (first_group) b->slot_t_done[b->group_slot] = b->group_t;
  if (exp_resp == RESP_OKAY && b->slot_fail[b->group_slot] == 1) exp_resp = RESP_SLVERR;
  /* a line that a fabric fault may have failed: SLVERR on every beat says it did */
  if (exp_resp == RESP_OKAY && b->slot_fail[b->group_slot] == 2 &&
      b->slot_state[b->group_slot] == FS_OPEN) {
    int failed = 1;
    for (int i = 0; i < b->group_n; i++)
      if (b->group_resp[i] != RESP_SLVERR) failed = 0;
    if (failed) {
      int other = 0;
      for (int i = 0; i < 8 && i < l->nrd_err; i++)
        if (l->rd_err_code[i] == RESP_SLVERR && l->rd_err_t[i] >= b->t_issue &&
            l->rd_err_t[i] <= b->group_t)
          other = 1;
      for (int i = 0; i < 32 && i < l->npf; i++)
        if (poison_fatal && l->pf_t[i] >= b->t_issue && l->pf_t[i] <= b->group_t &&
            (l->pf_mask[i] & b->group_mask) != 0)
          other = 1;
      b->slot_state[b->group_slot] = other ? FS_EITHER : FS_FAILED;
      exp_resp = RESP_SLVERR;
    } else {
      b->slot_state[b->group_slot] = FS_KEPT;
    }
  }
  if (exp_resp != RESP_OKAY) {
    for (int i = 0; i < b->group_n; i++)
      if (b->group_resp[i] != exp_resp || b->group_ruser[i] != 0)
        fail("port %d id %d: R beat %d resp %d ruser %d, expected resp %d ruser 0 (addr 0x%llx)",
             b->port, b->id, b->group_first_beat + i, b->group_resp[i], b->group_ruser[i],
             exp_resp, (unsigned long long)b->addr);
    for (int x = 0; x < LINE_BYTES; x++)
      if (b->group_mask >> x & 1 && b->group_data[x] != 0) {
        fail("port %d id %d: failed read line 0x%llx returns nonzero data", b->port, b->id,
             (unsigned long long)line);
        break;
      }
    b->group_n = 0;
    return;
  }
  /* a memory error in the read's lifetime may fail the line */
  if (b->group_resp[0] != RESP_OKAY) {
    int code = b->group_resp[0], seen = 0;
    for (int i = 0; i < 8 && i < l->nrd_err; i++)
      if (l->rd_err_code[i] == code && l->rd_err_t[i] >= b->t_issue && l->rd_err_t[i] <= b->group_t)
        seen = 1;
    if (seen) {
      for (int i = 0; i < b->group_n; i++)
        if (b->group_resp[i] != code || b->group_ruser[i] != 0)
          fail("port %d id %d: line 0x%llx failed by memory, beat resp %d ruser %d", b->port,
               b->id, (unsigned long long)line, b->group_resp[i], b->group_ruser[i]);
      for (int x = 0; x < LINE_BYTES; x++)
        if (b->group_mask >> x & 1 && b->group_data[x] != 0) {
          fail("port %d id %d: failed read line 0x%llx returns nonzero data", b->port, b->id,
               (unsigned long long)line);
          break;
        }
      b->group_n = 0;
      return;
    }
  }
  read_ctx_t c = {line, 0, 0, NULL, b->t_issue, NULL};
  walk_required(b->port, b->widx, b->follow_all, b->follow_cls, b->cls, read_need, &c);
  if (c.unwritten) {
    fail("port %d id %d: read of line 0x%llx returned before its ordering point: port %d "
         "non-snooped write #%u to line 0x%llx has not reached memory",
         b->port, b->id, (unsigned long long)line, c.unwritten->port, c.unwritten->idx,
         (unsigned long long)c.unwritten->line);
    b->group_n = 0;
    return;
  }
  for (int k = 0; k < l->nwrites; k++) {
    wline_t *w = &wl[l->writes[k]];
    if (w->visible_due && w->t_due <= b->t_issue && w->lands == 1) {
      if (!w->landed && w->fstate == FS_OPEN) {
        open_write_failed(w);
      } else if (!w->landed) {
        c.missing = 1;
        c.miss_w = w;
      } else if (w->land_ord + 1 > c.need)
        c.need = w->land_ord + 1;
    }
  }
  if (c.missing) {
    fail("port %d id %d: read of line 0x%llx returned before port %d write #%u that it must "
         "follow reached memory",
         b->port, b->id, (unsigned long long)line, c.miss_w->port, c.miss_w->idx);
    b->group_n = 0;
    return;
  }
  int first = l->nver > NUM_VERSIONS ? l->nver - NUM_VERSIONS : 0;
  int found = -1;
  for (int i = l->nver - 1; i >= first && found < 0; i--) {
    version_t *v = &l->ver[i % NUM_VERSIONS];
    uint64_t end = i == l->nver - 1 ? UINT64_MAX : l->ver[(i + 1) % NUM_VERSIONS].start;
    if (v->start > b->group_t) continue;
    if (end < c.t_lo && i != first) break;
    if (v->landed < c.need) break;
    int ok = 1;
    /* under the fatal policy a line whose returned bytes include a poisoned one fails whole, with
       zero data */
    int failed = poison_fatal && (v->poison & b->group_mask) != 0;
    for (int x = 0; x < LINE_BYTES && ok; x++)
      if (b->group_mask >> x & 1) ok = b->group_data[x] == (failed ? 0 : v->data[x]);
    if (!ok) continue;
    for (int j = 0; j < b->group_n && ok; j++) {
      int p = (v->poison & b->group_lanes[j]) != 0;
      if (b->group_resp[j] != (failed ? RESP_SLVERR : RESP_OKAY) ||
          b->group_ruser[j] != (p && !failed))
        ok = 0;
    }
    if (ok) found = i;
  }
  /* one RPOISON record when the returned value has poisoned bytes of the read. a fetch whose data
     was not returned may log as well (see poison_fetch) but need not */
  if (found >= 0 && first_group && (l->ver[found % NUM_VERSIONS].poison & b->group_mask) != 0)
    rec_require(REC_RPOISON, poison_fatal, slice_of(line), line * LINE_BYTES);
  if (found < 0) {
    version_t *v = &l->ver[(l->nver - 1) % NUM_VERSIONS];
    int x;
    for (x = 0; x < LINE_BYTES; x++)
      if (b->group_mask >> x & 1 && b->group_data[x] != v->data[x]) break;
    fail("port %d id %d: read of line 0x%llx (AR at %llu, ordering point no earlier than %llu, "
         "data at %llu) matches no value the line held in that interval; first byte differing "
         "from the current value: %d (read %02x, current %02x), resp %d ruser %d",
         b->port, b->id, (unsigned long long)line, (unsigned long long)b->t_issue,
         (unsigned long long)c.t_lo,
         (unsigned long long)b->group_t, x, x < 64 ? b->group_data[x] : 0,
         x < 64 ? v->data[x] : 0, b->group_resp[0], b->group_ruser[0]);
  }
  b->group_n = 0;
}

void m_r_beat(int port, int id, const svBitVecVal *data, int resp, int ruser, int last) {
  int h = q_front(&rq[port][id]);
  if (h < 0) {
    fail("port %d: R with id %d but no read burst outstanding with that id", port, id);
    return;
  }
  burst_t *b = bursts[h];
  int i = b->beat_next;
  beat_t *bt = &b->beats[i];
  if (last != (i == b->len)) fail("port %d id %d: RLAST %d on beat %d of %d", port, id, last, i, b->len + 1);
  if (b->group_slot != bt->slot || b->kind == BURST_FIXED || b->group_n == 256) {
    check_group(b);
    b->group_slot = bt->slot;
    b->group_first_beat = i;
    b->group_t = now;
    b->group_mask = 0;
  }
  for (int x = 0; x < LINE_BYTES; x++)
    if (bt->lanes >> x & 1) b->group_data[x] = byte_of(data, x);
  b->group_mask |= bt->lanes;
  b->group_resp[b->group_n] = resp;
  b->group_ruser[b->group_n] = ruser;
  b->group_lanes[b->group_n] = bt->lanes;
  b->group_n++;
  b->beat_next++;
  if (b->beat_next == b->nbeats || last) {
    check_group(b);
    q_pop(&rq[port][id]);
    b->done = 1;
    if (now - b->t_issue > longest_request) longest_request = now - b->t_issue;
    if (now - b->t_issue > longest_port[port]) longest_port[port] = now - b->t_issue;
  }
}

/* fabric: outbound snoops, ordered at their handshake */

int m_osnp(int slice, int kind, long long line_in, svBitVecVal *data, long long *poison) {
  uint64_t line = (uint64_t)line_in;
  line_t *l = get_line(line);
  count_osnp[kind < 3 ? kind : 0]++;
  if (slice_of(line) != slice)
    fail("snoop of line 0x%llx on slice %d, its slice is %d", line_in, slice, slice_of(line));
  if (!line_is_coherent(line))
    fail("snoop of line 0x%llx outside every coherent window", line_in);
  int owner = -1, sharers = 0;
  for (int a = 0; a < NUM_AGENTS; a++) {
    if (l->state[a] == ST_M) owner = a;
    if (l->state[a] != ST_I) sharers++;
  }
  int resp;
  for (int i = 0; i < 16; i++)
    data[i] = (uint32_t)l->val[4 * i] | (uint32_t)l->val[4 * i + 1] << 8 |
              (uint32_t)l->val[4 * i + 2] << 16 | (uint32_t)l->val[4 * i + 3] << 24;
  *poison = (long long)l->val_poison;
  if (kind == SNP_SR) {
    l->nsr++;
    if (owner >= 0) {
      resp = CRESP_MODIFIED;
      l->state[owner] = ST_S;
      l->bridge_holds = 1;
      if (l->isnp_pending) l->regained = 1;
      l->sr_mod_t = now + 1;
      l->sr_owed++;
      if (l->val_poison) poison_fetch(l, l->val_poison);
    } else {
      resp = sharers ? CRESP_CLEAN : CRESP_MISS;
    }
    for (int a = 0; a < NUM_AGENTS; a++)
      if (l->state[a] == ST_E) l->state[a] = ST_S;
    l->bridge_reader = 1;
    if (l->isnp_pending) l->reader_again = 1;
  } else {
    resp = owner >= 0 ? CRESP_MODIFIED : CRESP_MISS;
    if (owner >= 0) {
      l->cpu_held++;
      l->own_mod_t = now + 1;
    }
    for (int a = 0; a < NUM_AGENTS; a++) l->state[a] = ST_I;
    l->bridge_holds = 1;
    l->bridge_reader = 1;
    if (l->isnp_pending) {
      l->regained = 1;
      l->reader_again = 1;
    }
  }
  count_cresp[resp]++;
  return resp;
}

/* an SRI or SI answer reaches the bridge: it owns the line from then on */
void m_own_answer(long long line_in, long long t) {
  line_t *l = get_line((uint64_t)line_in);
  l->own_t[l->nown % 8] = (uint64_t)t;
  l->nown++;
}

/* fabric: inbound snoop answered by the bridge */
void m_isnp_answer(long long line_in, int resp) {
  line_t *l = get_line((uint64_t)line_in);
  if (!l->isnp_pending) {
    fail("inbound answer for line 0x%llx with no inbound snoop outstanding", line_in);
    return;
  }
  l->isnp_pending = 0;
  if (!l->regained && (memcmp(l->mem, l->val, LINE_BYTES) != 0 || l->mem_poison != l->val_poison)) {
    int k;
    for (k = 0; k < LINE_BYTES; k++)
      if (l->mem[k] != l->val[k]) break;
    fail("inbound snoop to line 0x%llx answered %s while memory does not hold the line's current "
         "value (byte %d: memory %02x, current %02x)",
         line_in, resp ? "RELEASED" : "MISS", k, k < 64 ? l->mem[k] : 0, k < 64 ? l->val[k] : 0);
  }
  if (!l->regained) l->bridge_holds = 0;
  if (l->isnp_kind == 1 && !l->reader_again) l->bridge_reader = 0;
  l->regained = 0;
  l->reader_again = 0;
}

/* an inbound READ that the fabric sends on its own, which it may do for any line; returns 0
   while another inbound snoop of the line is outstanding */
int m_isnp_probe(long long line_in) {
  line_t *l = get_line((uint64_t)line_in);
  if (l->isnp_pending) return 0;
  l->isnp_pending = 1;
  l->isnp_kind = 0;
  l->regained = 0;
  l->reader_again = 0;
  count_isnp++;
  return 1;
}

static void fill_check(line_t *l, int agent) {
  char who[32];
  snprintf(who, sizeof who, "agent %d", agent);
  count_agent_obs++;
  if (memcmp(l->mem, l->val, LINE_BYTES) != 0) {
    int k;
    for (k = 0; k < LINE_BYTES; k++)
      if (l->mem[k] != l->val[k]) break;
    fail("agent %d filled line 0x%llx from memory holding a stale byte %d (memory %02x, current "
         "value %02x)",
         agent, (unsigned long long)l->addr, k, l->mem[k], l->val[k]);
    memcpy(l->mem, l->val, LINE_BYTES);
  }
  check_fresh(l, who);
}

/* one agent access; returns ACC_DONE or what the fabric must do first */
int m_agent_access(int agent, long long line_in, int op) {
  uint64_t line = (uint64_t)line_in;
  line_t *l = get_line(line);
  int win = window_of(line * LINE_BYTES, NULL);
  if (win != WIN_COHERENT) {
    /* uncached access to a non-snooped line */
    if (win == WIN_NONSNOOP && op == OP_LOAD) fill_check(l, agent);
    if (win == WIN_NONSNOOP && op == OP_STORE) {
      uint64_t r = rnd64();
      int first = (int)(r % LINE_BYTES);
      for (int i = 0; i < 8 && first + i < LINE_BYTES; i++) {
        l->val[first + i] = (uint8_t)(r >> 16) + (uint8_t)i * 29 + 1;
        l->val_poison &= ~(1ull << (first + i));
      }
      memcpy(l->mem, l->val, LINE_BYTES);
      l->mem_poison = l->val_poison;
      add_version(l);
    }
    return ACC_DONE;
  }
  if (op == OP_EVICT) {
    if (l->state[agent] == ST_M) {
      memcpy(l->mem, l->val, LINE_BYTES);
      l->mem_poison = l->val_poison;
    }
    l->state[agent] = ST_I;
    return ACC_DONE;
  }
  int st = l->state[agent];
  if (op == OP_LOAD && st != ST_I) {
    char who[32];
    snprintf(who, sizeof who, "agent %d (cached)", agent);
    count_agent_obs++;
    check_fresh(l, who);
    return ACC_DONE;
  }
  if (op == OP_STORE && (st == ST_M || st == ST_E)) {
    l->state[agent] = ST_M;
  } else {
    if (l->isnp_pending) return ACC_BUSY;
    if (l->bridge_holds || (op == OP_STORE && l->bridge_reader)) {
      l->isnp_pending = 1;
      l->isnp_kind = op == OP_STORE ? 1 : (l->bridge_holds ? 0 : 1);
      l->regained = 0;
      l->reader_again = 0;
      count_isnp++;
      return l->isnp_kind ? ACC_NEED_INV : ACC_NEED_READ;
    }
    int others = 0;
    for (int a = 0; a < NUM_AGENTS; a++) {
      if (a == agent) continue;
      if (l->state[a] == ST_M) {
        memcpy(l->mem, l->val, LINE_BYTES);
        l->mem_poison = l->val_poison;
      }
      if (op == OP_STORE) {
        l->state[a] = ST_I;
      } else if (l->state[a] != ST_I) {
        l->state[a] = ST_S;
        others++;
      }
    }
    if (st == ST_I) fill_check(l, agent);
    if (op == OP_STORE)
      l->state[agent] = ST_M;
    else
      l->state[agent] = (others || l->bridge_reader) ? ST_S : ST_E;
  }
  if (op == OP_STORE) {
    uint64_t r = rnd64();
    int first = (int)(r % LINE_BYTES);
    int count = 1 + (int)((r >> 8) % 16);
    for (int i = 0; i < count && first + i < LINE_BYTES; i++) {
      l->val[first + i] = (uint8_t)(r >> 16) + (uint8_t)i * 37 + 1;
      l->val_poison &= ~(1ull << (first + i));
    }
    add_version(l);
  }
  return ACC_DONE;
}

/* outstanding requests older than the limit */
int m_overdue(long long limit) {
  int n = 0;
  for (int h = nbursts - 1; h >= 0 && h >= nbursts - 4096; h--) {
    burst_t *b = bursts[h];
    if (b->write && b->beat_next < b->nbeats) continue;
    uint64_t start = b->write && b->t_last_w > b->t_issue ? b->t_last_w : b->t_issue;
    if (!b->done && now - start > (uint64_t)limit) {
      if (n < 4)
        fail("port %d %s id %d addr 0x%llx accepted at %llu has no response after %lld cycles",
             b->port, b->write ? "write" : "read", b->id, (unsigned long long)b->addr,
             (unsigned long long)b->t_issue, limit);
      n++;
      b->done = 3;
    }
  }
  return n;
}

long long m_longest(int port) { return (long long)longest_port[port]; }

int m_outstanding(void) {
  int n = 0;
  for (int h = 0; h < nbursts; h++)
    if (!bursts[h]->done) n++;
  return n;
}

void m_final(void) {
  fab_settle();
  for (uint32_t h = 0; h < HASH_SIZE; h++)
    for (line_t *l = line_hash[h]; l; l = l->next) {
      if (l->refresh_due > 0)
        fail("line 0x%llx: a MODIFIED answer that arrived after its snoop timed out was never "
             "written to memory", (unsigned long long)l->addr);
      if (l->cpu_held > 0)
        fail("line 0x%llx: a CPU line delivered for an SRI or SI was never written to memory",
             (unsigned long long)l->addr);
    }
  for (int h = 0; h < nbursts; h++) {
    burst_t *b = bursts[h];
    if (!b->done)
      fail("port %d %s id %d addr 0x%llx accepted at %llu never got its response", b->port,
           b->write ? "write" : "read", b->id, (unsigned long long)b->addr,
           (unsigned long long)b->t_issue);
  }
  for (int i = 0; i < nwl; i++) {
    wline_t *w = &wl[i];
    if (w->lands == 1 && !w->landed && w->strb && bursts[w->burst]->done == 1)
      fail("port %d write #%u to line 0x%llx was accepted and answered but never reached memory",
           w->port, w->idx, (unsigned long long)w->line);
  }
  printf("model: %d bursts, %d write lines, %llu memory writes (%llu device lines, %llu CPU "
         "lines), %llu read lines checked, %llu agent observations\n",
         nbursts, nwl, (unsigned long long)count_mem_writes, (unsigned long long)count_lands,
         (unsigned long long)count_refresh, (unsigned long long)count_reads_checked,
         (unsigned long long)count_agent_obs);
  printf("model: snoops SR %llu SRI %llu SI %llu, responses MISS %llu CLEAN %llu MODIFIED %llu, "
         "inbound snoops %llu\n",
         (unsigned long long)count_osnp[0], (unsigned long long)count_osnp[1],
         (unsigned long long)count_osnp[2], (unsigned long long)count_cresp[0],
         (unsigned long long)count_cresp[1], (unsigned long long)count_cresp[2],
         (unsigned long long)count_isnp);
  printf("model: longest request %llu cycles (write from its last W or AW, read from AR, to its "
         "response)\n",
         (unsigned long long)longest_request);
  if (count_value_refresh)
    printf("model: %llu refreshes also fitted a pending device write of the same bytes\n",
           (unsigned long long)count_value_refresh);
  if (count_held_fit)
    printf("model: %llu full-line writes fitted both a held CPU line and a pending device write, "
           "%llu of those device writes reached memory again\n",
           (unsigned long long)count_held_fit, (unsigned long long)count_held_relanded);
  fflush(stdout);
}

/* error records: every fault predicts one, and the records read back over APB must match them */

typedef struct {
  int code;
  int fatal;
  int src;
  int unit;
  int id;
  uint64_t addr;
  uint64_t t;
  int matched;
  int optional;
} record_t;

static record_t *recs;
static int nrecs, caprecs, rec_seen;

static void expect_record(int code, int fatal, int src, int unit, int id, uint64_t addr) {
  if (nrecs == caprecs) {
    caprecs = caprecs ? caprecs * 2 : 256;
    recs = (record_t *)realloc(recs, sizeof(record_t) * caprecs);
  }
  record_t *r = &recs[nrecs++];
  r->code = code;
  r->fatal = fatal;
  r->src = src;
  r->unit = unit;
  r->id = src ? 0 : id;
  r->addr = addr;
  r->t = now;
  r->matched = 0;
  r->optional = 0;
}

/* between min and max records of a slice, where the count is not exactly known */
static void expect_slice_records(int code, int fatal, int slice, uint64_t addr, int min, int max) {
  for (int i = 0; i < max; i++) {
    expect_record(code, fatal, 1, slice, 0, addr);
    recs[nrecs - 1].optional = i >= min;
  }
}

/* an optional record becomes certain; one already read back goes first */
static void require_slice_record(int code, int fatal, int slice, uint64_t addr) {
  record_t *pick = NULL;
  for (int i = 0; i < nrecs; i++) {
    record_t *r = &recs[i];
    if (!r->optional || r->code != code || r->fatal != fatal || !r->src || r->unit != slice ||
        r->addr != addr)
      continue;
    if (!pick || (r->matched && !pick->matched)) pick = r;
  }
  if (pick)
    pick->optional = 0;
  else
    expect_record(code, fatal, 1, slice, 0, addr);
}

static int record_fits(const record_t *r, uint32_t info, uint64_t addr) {
  return r->code == (int)(info & BHM_ERR_CODE_MASK) && r->fatal == !!(info & BHM_ERR_FATAL) &&
         r->src == !!(info & BHM_ERR_SRC_SLICE) &&
         r->unit == (int)((info & BHM_ERR_UNIT_MASK) >> BHM_ERR_UNIT_SHIFT) &&
         r->id == (int)((info & BHM_ERR_ID_MASK) >> BHM_ERR_ID_SHIFT) && r->addr == addr;
}

/* a record read from the queue head takes the oldest unmatched prediction it fits */
void m_record(int info_in, long long addr_in) {
  uint32_t info = (uint32_t)info_in;
  uint64_t addr = (uint64_t)addr_in & 0xffffffffffffull;
  rec_seen++;
  for (int i = 0; i < nrecs; i++)
    if (!recs[i].matched && record_fits(&recs[i], info, addr)) {
      recs[i].matched = 1;
      return;
    }
  fail("error record %08x address 0x%llx (code %u, %s %u, id %u, fatal %u) was not predicted "
       "or is a second record of one fault",
       info, (unsigned long long)addr, info & BHM_ERR_CODE_MASK,
       info & BHM_ERR_SRC_SLICE ? "slice" : "port", (info & BHM_ERR_UNIT_MASK) >> BHM_ERR_UNIT_SHIFT,
       (info & BHM_ERR_ID_MASK) >> BHM_ERR_ID_SHIFT, !!(info & BHM_ERR_FATAL));
}

/* the first-error registers hold one of the predicted events */
void m_first_record(int info_in, long long addr_in) {
  uint32_t info = (uint32_t)info_in;
  uint64_t addr = (uint64_t)addr_in & 0xffffffffffffull;
  for (int i = 0; i < nrecs; i++)
    if (record_fits(&recs[i], info, addr)) return;
  fail("first-error registers hold %08x address 0x%llx, which no fault predicted", info,
       (unsigned long long)addr);
}

/* code -1 counts every certain record and 16 the fatal ones */
int m_records_expected(int code) {
  int n = 0;
  for (int i = 0; i < nrecs; i++)
    if (!recs[i].optional && (code < 0 ? 1 : code == 16 ? recs[i].fatal : recs[i].code == code))
      n++;
  return n;
}

/* after the queue has been read empty: every prediction matched, except those lost to overflow */
void m_records_final(int overflow) {
  int missing = 0, optional = 0;
  fab_settle();
  for (int i = 0; i < nrecs; i++)
    if (!recs[i].matched) {
      if (recs[i].optional)
        optional++;
      else
        missing++;
    }
  printf("model: %d error records predicted, %d read back, %d lost to overflow\n", nrecs, rec_seen,
         overflow);
  printf("model: memory errors injected on reads %llu, write-backs %llu, refreshes %llu\n",
         (unsigned long long)count_mem_err[0], (unsigned long long)count_mem_err[1],
         (unsigned long long)count_mem_err[2]);
  if (overflow < missing || overflow > missing + optional) {
    int shown = 0;
    for (int i = 0; i < nrecs && shown < 8; i++)
      if (!recs[i].matched && !recs[i].optional) {
        printf("model: unmatched prediction code %d %s %d id %d address 0x%llx fatal %d (cycle "
               "%llu)\n",
               recs[i].code, recs[i].src ? "slice" : "port", recs[i].unit, recs[i].id,
               (unsigned long long)recs[i].addr, recs[i].fatal, (unsigned long long)recs[i].t);
        shown++;
      }
    fail("%d predicted error records were not read back, but the overflow count is %d", missing,
         overflow);
  }
}

int m_mem_current(long long line) {
  line_t *l = get_line((uint64_t)line);
  return memcmp(l->mem, l->val, LINE_BYTES) == 0 && l->mem_poison == l->val_poison;
}

/* the line's current value, read only, for tests that keep their own expected data */
void m_line_value(long long line, svBitVecVal *data) {
  line_t *l = get_line((uint64_t)line);
  for (int i = 0; i < 16; i++)
    data[i] = (uint32_t)l->val[4 * i] | (uint32_t)l->val[4 * i + 1] << 8 |
              (uint32_t)l->val[4 * i + 2] << 16 | (uint32_t)l->val[4 * i + 3] << 24;
}

void m_fail(const char *msg) { fail("%s", msg); }

/* register offsets as software sees them */
int m_reg(const char *name, int n) {
  if (!strcmp(name, "CTRL")) return BHM_CTRL;
  if (!strcmp(name, "STATUS")) return BHM_STATUS;
  if (!strcmp(name, "TIMEOUT")) return BHM_TIMEOUT;
  if (!strcmp(name, "ORD_MODE")) return BHM_ORD_MODE;
  if (!strcmp(name, "ERR_FIRST_INFO")) return BHM_ERR_FIRST_INFO;
  if (!strcmp(name, "ERR_FIRST_ADDR_LO")) return BHM_ERR_FIRST_ADDR_LO;
  if (!strcmp(name, "ERR_FIRST_ADDR_HI")) return BHM_ERR_FIRST_ADDR_HI;
  if (!strcmp(name, "ERR_LOG_INFO")) return BHM_ERR_LOG_INFO;
  if (!strcmp(name, "ERR_LOG_ADDR_LO")) return BHM_ERR_LOG_ADDR_LO;
  if (!strcmp(name, "ERR_LOG_ADDR_HI")) return BHM_ERR_LOG_ADDR_HI;
  if (!strcmp(name, "ERR_LOG_POP")) return BHM_ERR_LOG_POP;
  if (!strcmp(name, "ERR_LOG_OVERFLOW")) return BHM_ERR_LOG_OVERFLOW;
  if (!strcmp(name, "IRQ_STATUS")) return BHM_IRQ_STATUS;
  if (!strcmp(name, "IRQ_ENABLE")) return BHM_IRQ_ENABLE;
  if (!strcmp(name, "WIN_BASE_LO")) return BHM_WIN_BASE_LO(n);
  if (!strcmp(name, "WIN_BASE_HI")) return BHM_WIN_BASE_HI(n);
  if (!strcmp(name, "WIN_LIMIT_LO")) return BHM_WIN_LIMIT_LO(n);
  if (!strcmp(name, "WIN_LIMIT_HI")) return BHM_WIN_LIMIT_HI(n);
  if (!strcmp(name, "WIN_CTRL")) return BHM_WIN_CTRL(n);
  if (!strcmp(name, "CNT_LO")) return BHM_CNT_LO(n);
  if (!strcmp(name, "CNT_HI")) return BHM_CNT_HI(n);
  if (!strcmp(name, "CNT_CTRL")) return BHM_CNT_CTRL;
  fail("unknown register %s", name);
  return 0xffc;
}

#ifdef __cplusplus
}
#endif
