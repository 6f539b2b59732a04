/* ==========================================================================
 * eyd_ref.c : transaction-level model of the Eurydome-LLC home
 * ========================================================================== */

/* Every line keeps a small set of hypotheses, one per serialization order
 * that is still consistent with what was seen at the ports. Outputs of
 * different planes and destinations can overtake each other at the ports,
 * so an output is explained either by an expected message of the line or by
 * starting the next serialized transaction, possibly after some requests
 * that needed no answer from anyone. Hypotheses that fail to explain an
 * observation are dropped; an empty set is a mismatch. */

#include "eyd_ref.h"

#include <stdarg.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Sizes and kinds
 * ========================================================================== */

#define MAX_PEND     24
#define MAX_POOL     32
#ifndef MAX_HYP
#define MAX_HYP      8192
#endif
#define MAX_DEPTH    2
#ifndef MAX_STATES
#define MAX_STATES   4096
#endif
#define MAX_BURSTS   256
#define MAX_BLINES   66
#define HASH_SIZE    65536
#define NUM_SOURCES  32

enum txn_kind {
  K_NONE = 0,
  K_GETS,
  K_GETM,
  K_PUTS,
  K_PUTM,
  K_DMA_RD,
  K_DMA_WR,
  K_EVICT,
  K_SILENT,
  K_FLUSH,
  K_INVAL
};

/* maintenance operations carry a source and an ordering key of their own */
#define MAINT_SRC    31
#define MAINT_ORDER  14

enum exp_kind {
  X_DATA_RSP = 1,
  X_ERR_RSP,
  X_FWD_GETS,
  X_FWD_GETM,
  X_INV,
  X_PUT_ACK,
  X_DMA_RDATA,
  X_WACK_LINE,
  X_AR,
  X_AW
};

/* ==========================================================================
 * Records
 * ========================================================================== */

typedef struct {
  uint8_t  kind;
  uint8_t  src;       /* agent 0..11, DMA port 12..15 */
  uint8_t  order;     /* ordering key: agent, or 16 + port * 4 + stream */
  uint8_t  tid;
  uint8_t  coherent;
  uint8_t  poison;
  uint8_t  full;
  uint8_t  pad;
  uint32_t id;
  uint16_t around;    /* agents whose fence may have reached the slice after this request */
  uint16_t pad2;
  uint64_t mask;
  uint8_t  data[EYD_LINE_BYTES];
} txn_t;

typedef struct {
  uint8_t  kind;
  uint8_t  dest;
  uint8_t  tid;
  uint8_t  grant;
  uint8_t  poison;
  uint8_t  check;
  uint8_t  pad[2];
  uint32_t id;
  uint8_t  data[EYD_LINE_BYTES];
} exp_t;

typedef struct {
  uint8_t  on;
  uint8_t  need_fill;
  uint8_t  data_from;   /* agent + 1, 0 when no owner data is awaited */
  uint8_t  ack_ok;      /* a clean E owner may answer with Inv-Ack */
  uint8_t  got_data;
  uint8_t  got_dirty;
  uint8_t  got_poison;
  uint8_t  lost;        /* the awaited owner was fenced: its copy is lost */
  uint16_t need_ack;
  uint8_t  req_fence;   /* requester fenced: 1 fence set, 2 in force before the last answer */
  uint8_t  pad2;
  txn_t    t;
  uint8_t  buf[EYD_LINE_BYTES];
} act_t;

typedef struct {
  uint8_t  state;
  uint8_t  owner;
  uint8_t  dirty;
  uint8_t  poison;
  uint16_t sharers;
  uint16_t gone;      /* fenced sharers, whose bits the home keeps until their release */
  uint8_t  npend;
  uint8_t  npool;
  uint8_t  data[EYD_LINE_BYTES];
  act_t    act;
  txn_t    pend[MAX_PEND];
  exp_t    pool[MAX_POOL];
} hyp_t;

typedef struct line_s {
  uint64_t       line;
  struct line_s *next;
  struct line_s *set_next;  /* next line of the same slice and set */
  int            nhyp;
  hyp_t         *hyp;
  uint8_t        mem[EYD_LINE_BYTES];
  uint8_t        mem_poison;
  uint8_t        write_fails;
  uint8_t        lost;
  uint8_t        ignored;  /* outcome left free by a fence, no longer checked */
} line_t;

typedef struct {
  uint8_t  used;
  uint8_t  port;
  uint8_t  tid;
  uint8_t  write;
  uint8_t  stream;
  uint8_t  coherent;
  uint32_t nlines;
  uint32_t issued;  /* lines handed to their slices so far */
  uint32_t beats_needed;
  uint32_t beats_got;
  uint32_t rdata_got;  /* DMA read data messages seen, one per line */
  uint64_t addr;
  uint32_t length;
  uint64_t lines[MAX_BLINES];
  uint32_t ids[MAX_BLINES];
  uint8_t  *bytes;
} burst_t;

/* observation handed to the hypotheses of one line */
typedef struct {
  int      input;       /* 1 for a message entering the home */
  int      kind;        /* exp_kind for outputs, opcode for inputs */
  int      agent;
  int      tid;
  int      grant;
  int      poison;
  int      dirty;
  uint8_t  data[EYD_LINE_BYTES];
} obs_t;

/* ==========================================================================
 * State
 * ========================================================================== */

static int       g_sets = 2048;
static line_t   *g_hash[HASH_SIZE];
static line_t   *g_set_head[EYD_NUM_SLICES][2048];  /* every line seen, by slice and set */
static uint16_t  g_part_ways[8];  /* smallest way count of each partition since reset */
static int       g_any_victim;    /* set occupancy not checked */
static int       g_maint_slices;  /* slices with a maintenance command before its DONE */
static burst_t   g_burst[MAX_BURSTS];
static int       g_dma_open[EYD_NUM_DMA] = {-1, -1, -1, -1};
static uint8_t   g_dma_refused[EYD_NUM_DMA];  /* data beats of a refused burst follow */
static uint8_t   g_dma_err[EYD_NUM_DMA][256];  /* DMA errors owed, by port and tag */
static uint32_t  g_next_id = 1;
static uint8_t   g_parts[NUM_SOURCES];
static uint16_t  g_fence;
static uint16_t  g_fence_open;  /* fences not yet known to be in force in every slice */
static uint16_t  g_fence_window;  /* agents whose answers may be dropped by a coming fence */
static uint16_t  g_rogue;
static int       g_ack_any_tid;  /* triage only: Put-Ack matched by line, not by tag */
static long      g_rogue_dropped;
static long      g_duplicates;  /* requests answered with ERR_DUPLICATE */
static char      g_err[4096];
static long      g_requests;
static long      g_checks;
static long      g_max_hyp;
static long      g_overflow;        /* hypotheses dropped at a limit, each one a failure */
static long      g_overflow_hyps;   /* of them, past MAX_HYP on one line */
static long      g_overflow_states; /* of them, past MAX_STATES in one closure */

/* home tracker IDs seen on forwards, by slice tracker and agent */
static uint64_t  g_fwd_line[256][EYD_NUM_AGENTS];
static uint8_t   g_fwd_valid[256][EYD_NUM_AGENTS];

/* set recalls announced by the testbench after a double-bit tag error */
#define MAX_RECALLS  8
#define MAX_SETS     2048
typedef struct {
  int      used;
  int      slice;
  int      set;
  int      started;     /* first Inv-Set seen: lost lines wiped, loss flag set */
  uint16_t waiting;     /* agents sent an Inv-Set and not yet acked */
  int      nlost;
  uint64_t lost[16];
} recall_t;

static recall_t  g_recall[MAX_RECALLS];
static uint8_t   g_set_loss[EYD_NUM_SLICES][MAX_SETS];

/* requester tags, by agent and tag */
static uint64_t  g_req_line[EYD_NUM_AGENTS][256];
static uint8_t   g_req_valid[EYD_NUM_AGENTS][256];
static uint8_t   g_req_open[EYD_NUM_AGENTS][256];  /* no Data or error response seen yet */
/* a Data or error response that only the egress discard or a release excuses */
static uint8_t   g_rsp_owed[EYD_NUM_AGENTS][256];
static uint16_t  g_rsp_lossy;

/* Live requests, by agent and tag: from the cycle of the header handshake up
 * to and including the cycle of the last beat of the Data response, Put-Ack
 * or error response. A duplicate is never live. This is seen at the ports, so
 * it is kept once and not per hypothesis. The testbench hands the inputs of a
 * cycle to the model ahead of its outputs, so a header taken in the cycle of
 * that last beat finds the request still live. */
static uint8_t   g_live[EYD_NUM_AGENTS][256];
static uint64_t  g_live_line[EYD_NUM_AGENTS][256];

/* liveness of the line named by the header of the message in progress */
static uint8_t   g_head_seen[EYD_NUM_AGENTS];
static uint64_t  g_head_line[EYD_NUM_AGENTS];
static uint8_t   g_head_dup[EYD_NUM_AGENTS];

static const char *state_name[] = {"I", "V", "S", "E", "M"};

/* every call that changes the model is written here when EYD_REF_TRACE names a file */
static FILE     *g_trace;

static void trace_words(const uint32_t *w, int n) {
  if (!w) {
    fputs(" -", g_trace);
    return;
  }
  fputc(' ', g_trace);
  for (int i = 0; i < n; i++) fprintf(g_trace, "%08x", w[i]);
}

static int fail(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(g_err, sizeof g_err, fmt, ap);
  va_end(ap);
  return 1;
}

/* ==========================================================================
 * Bit helpers
 * ========================================================================== */

static uint64_t bits(const uint32_t *w, int lo, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lo + i;
    v |= (uint64_t)((w[b >> 5] >> (b & 31)) & 1u) << i;
  }
  return v;
}

static void line_bytes(const uint32_t *w, uint8_t *out) {
  for (int k = 0; k < EYD_LINE_BYTES; k++) out[k] = (uint8_t)(w[k >> 2] >> (8 * (k & 3)));
}

static void line_words(const uint8_t *in, uint32_t *w) {
  for (int i = 0; i < 16; i++) w[i] = 0;
  for (int k = 0; k < EYD_LINE_BYTES; k++) w[k >> 2] |= (uint32_t)in[k] << (8 * (k & 3));
}

/* header bits 15:12, 31 and 255:101 are reserved */
static int reserved_set(const uint32_t *w) {
  if (bits(w, 12, 4) || bits(w, 31, 1) || bits(w, 101, 27)) return 1;
  for (int i = 4; i < 8; i++)
    if (w[i]) return 1;
  return 0;
}

static int slice_of(uint64_t addr) {
  int s = 0;
  for (int k = 6; k + 1 < 40; k += 2) s ^= (int)((addr >> k) & 3);
  return s;
}

static void dump_bytes(char *out, size_t n, const uint8_t *d) {
  size_t pos = 0;
  for (int k = EYD_LINE_BYTES - 1; k >= 0 && pos + 3 < n; k--) {
    pos += (size_t)snprintf(out + pos, n - pos, "%02x", d[k]);
    if (k % 8 == 0 && k && pos + 2 < n) out[pos++] = '_';
  }
  out[pos < n ? pos : n - 1] = 0;
}

/* ==========================================================================
 * Lines
 * ========================================================================== */

static line_t *find_line(uint64_t line, int create) {
  uint32_t h = (uint32_t)((line ^ (line >> 16) ^ (line >> 32)) & (HASH_SIZE - 1));
  for (line_t *l = g_hash[h]; l; l = l->next)
    if (l->line == line) return l;
  if (!create) return NULL;
  line_t *l = (line_t *)calloc(1, sizeof *l);
  l->line = line;
  l->next = g_hash[h];
  g_hash[h] = l;
  line_t **head = &g_set_head[slice_of(line << 6)][line & (uint64_t)(g_sets - 1)];
  l->set_next = *head;
  *head = l;
  l->nhyp = 1;
  l->hyp = (hyp_t *)calloc(1, sizeof(hyp_t));
  return l;
}

static void free_all(void) {
  for (int h = 0; h < HASH_SIZE; h++) {
    line_t *l = g_hash[h];
    while (l) {
      line_t *n = l->next;
      free(l->hyp);
      free(l);
      l = n;
    }
    g_hash[h] = NULL;
  }
  memset(g_set_head, 0, sizeof g_set_head);
}

/* ==========================================================================
 * Hypothesis helpers
 * ========================================================================== */

static int pool_add(hyp_t *h, int kind, int dest, int tid, int grant, int poison, int check,
                    const uint8_t *data, uint32_t id) {
  if (h->npool >= MAX_POOL) return 0;
  exp_t *x = &h->pool[h->npool++];
  memset(x, 0, sizeof *x);
  x->kind = (uint8_t)kind;
  x->dest = (uint8_t)dest;
  x->tid = (uint8_t)tid;
  x->grant = (uint8_t)grant;
  x->poison = (uint8_t)poison;
  x->check = (uint8_t)(check && !poison);
  x->id = id;
  if (data && x->check) memcpy(x->data, data, EYD_LINE_BYTES);
  return 1;
}

static void pool_del(hyp_t *h, int i) {
  memmove(&h->pool[i], &h->pool[i + 1], (size_t)(h->npool - i - 1) * sizeof(exp_t));
  h->npool--;
  memset(&h->pool[h->npool], 0, sizeof(exp_t));
}

static int pool_find(const hyp_t *h, int kind, int dest, int tid) {
  if (kind == X_PUT_ACK && g_ack_any_tid) tid = -1;
  for (int i = 0; i < h->npool; i++) {
    const exp_t *x = &h->pool[i];
    if (x->kind != kind) continue;
    if ((kind == X_DATA_RSP || kind == X_ERR_RSP || kind == X_DMA_RDATA || kind == X_PUT_ACK) &&
        (x->dest != dest || (tid >= 0 && x->tid != tid)))
      continue;
    if ((kind == X_FWD_GETS || kind == X_FWD_GETM || kind == X_INV || kind == X_WACK_LINE) &&
        x->dest != dest)
      continue;
    return i;
  }
  return -1;
}

static int pool_sent(const hyp_t *h, int kind, int agent) {
  return pool_find(h, kind, agent, 0) < 0;
}

static void pend_del(hyp_t *h, int i) {
  memmove(&h->pend[i], &h->pend[i + 1], (size_t)(h->npend - i - 1) * sizeof(txn_t));
  h->npend--;
  memset(&h->pend[h->npend], 0, sizeof(txn_t));
}

static int exp_cmp(const void *a, const void *b) {
  return memcmp(a, b, sizeof(exp_t));
}

static void canon(hyp_t *h) {
  /* struct padding is cleared so that equal hypotheses compare equal bytewise */
  size_t data_end = offsetof(hyp_t, data) + EYD_LINE_BYTES;
  size_t flags_end = offsetof(hyp_t, act) + offsetof(act_t, pad2) + 1;
  memset((uint8_t *)h + data_end, 0, offsetof(hyp_t, act) - data_end);
  memset((uint8_t *)h + flags_end, 0, offsetof(hyp_t, act) + offsetof(act_t, t) - flags_end);
  if (h->npool > 1) qsort(h->pool, h->npool, sizeof(exp_t), exp_cmp);
  if (h->state != EYD_DIR_E && h->state != EYD_DIR_M) h->owner = 0;
  if (h->state != EYD_DIR_S) h->gone = 0;
}

static void merge_bytes(uint8_t *dst, const txn_t *t) {
  for (int k = 0; k < EYD_LINE_BYTES; k++)
    if ((t->mask >> k) & 1) dst[k] = t->data[k];
}

/* ==========================================================================
 * Transactions
 * ========================================================================== */

/* final step of a transaction once everything it waited for is in */
static int finish(hyp_t *h, line_t *l) {
  act_t *a = &h->act;
  txn_t *t = &a->t;
  int r = t->src;

  if (a->lost) {
    h->dirty = 1;
    h->poison = 1;
  }

  /* a fill replaces the line; owner data is written only when dirty */
  if (a->got_data && a->need_fill) {
    memcpy(h->data, a->buf, EYD_LINE_BYTES);
    h->poison = a->got_poison;
    h->dirty = 0;
    if (l->lost || g_set_loss[slice_of(l->line << 6)][l->line & (uint64_t)(g_sets - 1)]) {
      h->poison = 1;
      h->dirty = 1;
    }
  } else if (a->got_data && a->got_dirty) {
    memcpy(h->data, a->buf, EYD_LINE_BYTES);
    h->dirty = 1;
    h->poison = a->got_poison;
  }

  /* A fenced requester is left out and gets an error response. An owner
   * that answered a Fwd-GetS with Data keeps its copy, every other answer
   * leaves the line in V. */
  if (a->req_fence == 2 && (t->kind == K_GETS || t->kind == K_GETM)) {
    int keeps = t->kind == K_GETS && a->got_data && !a->need_fill &&
                (h->state == EYD_DIR_E || h->state == EYD_DIR_M);
    h->sharers = keeps ? (uint16_t)(1u << h->owner) : 0;
    h->state = keeps ? EYD_DIR_S : EYD_DIR_V;
    h->owner = 0;
    h->gone = 0;
    if (!pool_add(h, X_ERR_RSP, r, t->tid, 0, 0, 0, NULL, t->id)) return 0;
    memset(a, 0, sizeof *a);
    return 1;
  }

  switch (t->kind) {
  case K_GETS:
    if (h->state == EYD_DIR_E || h->state == EYD_DIR_M) {
      /* an owner that answered with Inv-Ack gave its copy up */
      h->sharers = (uint16_t)((a->got_data ? 1u << h->owner : 0u) | (1u << r));
      h->gone = 0;
      h->state = EYD_DIR_S;
      if (!pool_add(h, X_DATA_RSP, r, t->tid, 1, h->poison, 1, h->data, t->id)) return 0;
    } else {
      h->state = EYD_DIR_E;
      h->owner = (uint8_t)r;
      h->sharers = 0;
      if (!pool_add(h, X_DATA_RSP, r, t->tid, 2, h->poison, 1, h->data, t->id)) return 0;
    }
    break;
  case K_GETM:
    h->state = EYD_DIR_M;
    h->owner = (uint8_t)r;
    h->sharers = 0;
    if (!pool_add(h, X_DATA_RSP, r, t->tid, 3, h->poison, 1, h->data, t->id)) return 0;
    break;
  case K_DMA_RD:
    if (t->coherent || h->state == EYD_DIR_I) {
      h->state = EYD_DIR_V;
      h->sharers = 0;
    }
    if (!pool_add(h, X_DMA_RDATA, r - EYD_NUM_AGENTS, t->tid, 0, h->poison, 1, h->data, t->id))
      return 0;
    break;
  case K_DMA_WR:
    merge_bytes(h->data, t);
    if (t->full) h->poison = t->poison;
    else h->poison |= t->poison;
    h->dirty = 1;
    if (t->coherent || h->state == EYD_DIR_I) {
      h->state = EYD_DIR_V;
      h->sharers = 0;
    }
    if (!pool_add(h, X_WACK_LINE, r - EYD_NUM_AGENTS, t->tid, 0, h->poison, 0, NULL, t->id))
      return 0;
    break;
  case K_EVICT:
  case K_FLUSH:
    if (h->dirty)
      if (!pool_add(h, X_AW, 0, 0, 0, h->poison, 1, h->data, 0)) return 0;
    h->state = EYD_DIR_I;
    h->sharers = 0;
    h->dirty = 0;
    h->poison = 0;
    break;
  case K_INVAL:
    h->state = EYD_DIR_I;
    h->sharers = 0;
    h->dirty = 0;
    h->poison = 0;
    break;
  default:
    return 0;
  }
  if (h->state != EYD_DIR_S) h->gone = 0;
  memset(a, 0, sizeof *a);
  return 1;
}

static int input_free(const hyp_t *h, const txn_t *t);

/* A GetS to a line whose owner is fenced has two outcomes when the fence may
 * have reached the slice after the GetS was ordered there, and so has a Put
 * that leaves only fenced sharers, which keeps the line in S when ordered
 * ahead of the fence. */
static int variants(const hyp_t *h, const txn_t *t) {
  /* a full-mask DMA write miss reads memory, and discards the data, when its victim is written back */
  if (t->kind == K_DMA_WR && t->full && h->state == EYD_DIR_I) return 2;
  /* a Put that leaves only sharers being fenced may have been ordered ahead of their fence */
  if ((t->kind == K_PUTS || t->kind == K_PUTM) && h->state == EYD_DIR_S && (h->gone & t->around) &&
      !(h->sharers & ~(1u << t->src)))
    return 2;
  if (t->kind != K_GETS || (h->state != EYD_DIR_E && h->state != EYD_DIR_M)) return 1;
  if (h->owner == t->src || !((g_fence >> h->owner) & 1)) return 1;
  return ((t->around >> h->owner) & 1) ? 2 : 1;
}

/* begin a transaction; outputs go to the pool and act holds what it waits for */
static int start(hyp_t *h, line_t *l, const txn_t *t, int variant) {
  act_t *a = &h->act;
  int r = t->src;
  int s = h->state;
  int owner_state = (s == EYD_DIR_E || s == EYD_DIR_M);

  memset(a, 0, sizeof *a);
  a->t = *t;

  /* An owner fenced earlier is a lost copy when the line is next used. A
   * GetS ordered behind the fence then runs as on V and is granted E. Variant
   * 1 is a GetS ordered ahead of the fence, which forwards to the owner and
   * completes from the fence as its timeout would, with Data(S). */
  int owner_fenced = owner_state && ((g_fence >> h->owner) & 1);
  if (owner_fenced && h->owner != r && t->kind == K_GETS && !variant) {
    h->state = EYD_DIR_V;
    h->owner = 0;
    h->dirty = 1;
    h->poison = 1;
    s = EYD_DIR_V;
    owner_state = 0;
  } else if (owner_fenced && h->owner != r &&
             (t->kind == K_GETS || t->kind == K_GETM || t->kind == K_EVICT ||
              t->kind == K_FLUSH || t->kind == K_INVAL ||
              ((t->kind == K_DMA_RD || t->kind == K_DMA_WR) && t->coherent))) {
    a->on = 1;
    a->lost = 1;
    return finish(h, l);
  }

  switch (t->kind) {
  case K_GETS:
  case K_GETM:
    if (s == EYD_DIR_I) {
      a->on = 1;
      a->need_fill = 1;
      return pool_add(h, X_AR, 0, 0, 0, 0, 0, NULL, t->id);
    }
    if (owner_state) {
      if (h->owner == r) {
        memset(a, 0, sizeof *a);
        return pool_add(h, X_ERR_RSP, r, t->tid, 0, 0, 0, NULL, t->id);
      }
      a->on = 1;
      a->data_from = (uint8_t)(h->owner + 1);
      a->ack_ok = 1;
      return pool_add(h, t->kind == K_GETS ? X_FWD_GETS : X_FWD_GETM, h->owner, 0, 0, 0, 0, NULL,
                      t->id);
    }
    if (t->kind == K_GETS && s == EYD_DIR_S) {
      h->sharers |= (uint16_t)(1u << r);
      memset(a, 0, sizeof *a);
      return pool_add(h, X_DATA_RSP, r, t->tid, 1, h->poison, 1, h->data, t->id);
    }
    if (t->kind == K_GETM && s == EYD_DIR_S) {
      uint16_t others = (uint16_t)(h->sharers & ~(1u << r));
      if (others) {
        a->on = 1;
        a->need_ack = others;
        for (int k = 0; k < EYD_NUM_AGENTS; k++)
          if ((others >> k) & 1)
            if (!pool_add(h, X_INV, k, 0, 0, 0, 0, NULL, t->id)) return 0;
        return 1;
      }
    }
    return finish(h, l);

  case K_PUTS:
    if (s == EYD_DIR_S) {
      h->sharers &= (uint16_t)~(1u << r);
      if (!h->sharers && !(h->gone && variant)) h->state = EYD_DIR_V;
    } else if (s == EYD_DIR_E && h->owner == r) {
      h->state = EYD_DIR_V;
    } else if (s == EYD_DIR_M && h->owner == r) {
      memset(a, 0, sizeof *a);
      return pool_add(h, X_ERR_RSP, r, t->tid, 0, 0, 0, NULL, t->id);
    }
    memset(a, 0, sizeof *a);
    return pool_add(h, X_PUT_ACK, r, t->tid, 0, 0, 0, NULL, t->id);

  case K_PUTM:
    if (owner_state && h->owner == r) {
      memcpy(h->data, t->data, EYD_LINE_BYTES);
      h->dirty = 1;
      h->poison = t->poison;
      h->state = EYD_DIR_V;
    } else if (s == EYD_DIR_S) {
      h->sharers &= (uint16_t)~(1u << r);
      if (!h->sharers && !(h->gone && variant)) h->state = EYD_DIR_V;
    }
    memset(a, 0, sizeof *a);
    return pool_add(h, X_PUT_ACK, r, t->tid, 0, 0, 0, NULL, t->id);

  case K_DMA_RD:
  case K_DMA_WR:
    if (s == EYD_DIR_I) {
      if (t->kind == K_DMA_WR && t->full && !variant) return finish(h, l);
      a->on = 1;
      a->need_fill = 1;
      return pool_add(h, X_AR, 0, 0, 0, 0, 0, NULL, t->id);
    }
    if (t->coherent && s == EYD_DIR_S && h->sharers) {
      a->on = 1;
      a->need_ack = h->sharers;
      for (int k = 0; k < EYD_NUM_AGENTS; k++)
        if ((h->sharers >> k) & 1)
          if (!pool_add(h, X_INV, k, 0, 0, 0, 0, NULL, t->id)) return 0;
      return 1;
    }
    if (t->coherent && owner_state) {
      a->on = 1;
      a->data_from = (uint8_t)(h->owner + 1);
      a->ack_ok = 1;
      return pool_add(h, X_FWD_GETM, h->owner, 0, 0, 0, 0, NULL, t->id);
    }
    return finish(h, l);

  case K_EVICT:
    if (s == EYD_DIR_V) {
      if (!h->dirty) return 0;
      if (!pool_add(h, X_AW, 0, 0, 0, h->poison, 1, h->data, 0)) return 0;
      h->state = EYD_DIR_I;
      h->dirty = 0;
      h->poison = 0;
      memset(a, 0, sizeof *a);
      return 1;
    }
    if (s == EYD_DIR_S && !h->sharers) return finish(h, l);
    if (s == EYD_DIR_S) {
      a->on = 1;
      a->need_ack = h->sharers;
      for (int k = 0; k < EYD_NUM_AGENTS; k++)
        if ((h->sharers >> k) & 1)
          if (!pool_add(h, X_INV, k, 0, 0, 0, 0, NULL, 0)) return 0;
      return 1;
    }
    if (owner_state) {
      a->on = 1;
      a->data_from = (uint8_t)(h->owner + 1);
      a->ack_ok = 1;
      return pool_add(h, X_FWD_GETM, h->owner, 0, 0, 0, 0, NULL, 0);
    }
    return 0;

  case K_SILENT:
    if (!input_free(h, t)) return 0;
    h->state = EYD_DIR_I;
    h->poison = 0;
    memset(a, 0, sizeof *a);
    return 1;

  case K_FLUSH:
  case K_INVAL:
    if (s == EYD_DIR_I) {
      memset(a, 0, sizeof *a);
      return 1;
    }
    if (s == EYD_DIR_S && h->sharers) {
      a->on = 1;
      a->need_ack = h->sharers;
      for (int k = 0; k < EYD_NUM_AGENTS; k++)
        if ((h->sharers >> k) & 1)
          if (!pool_add(h, X_INV, k, 0, 0, 0, 0, NULL, t->id)) return 0;
      return 1;
    }
    if (owner_state) {
      a->on = 1;
      a->data_from = (uint8_t)(h->owner + 1);
      a->ack_ok = 1;
      return pool_add(h, X_FWD_GETM, h->owner, 0, 0, 0, 0, NULL, t->id);
    }
    a->on = 1;
    return finish(h, l);

  default:
    return 0;
  }
}

/* a transaction that completes without waiting for anyone */
static int input_free(const hyp_t *h, const txn_t *t) {
  int s = h->state;

  /* A fenced owner is never waited for. Its copy is lost, and every operation
   * that would recall it runs at once, so a coherent DMA line, a flush or an
   * invalidate sends nothing to the owner either. */
  if ((s == EYD_DIR_E || s == EYD_DIR_M) && ((g_fence >> h->owner) & 1) && h->owner != t->src &&
      (t->kind == K_GETS || t->kind == K_GETM || t->kind == K_FLUSH || t->kind == K_INVAL ||
       ((t->kind == K_DMA_RD || t->kind == K_DMA_WR) && t->coherent)))
    return 1;
  switch (t->kind) {
  case K_PUTS:
  case K_PUTM:
    return 1;
  case K_GETS:
    return s == EYD_DIR_V || s == EYD_DIR_S;
  case K_GETM:
    return s == EYD_DIR_V || (s == EYD_DIR_S && !(h->sharers & ~(1u << t->src)));
  case K_DMA_RD:
  case K_DMA_WR:
    if (s == EYD_DIR_I) return t->kind == K_DMA_WR && t->full;
    if (!t->coherent) return 1;
    return s == EYD_DIR_V || (s == EYD_DIR_S && !h->sharers);
  case K_EVICT:
    return s == EYD_DIR_V && h->dirty;
  case K_SILENT:
    /* sharers already fenced may still be sent the eviction's Inv, which the home then times out */
    return (s == EYD_DIR_V || (s == EYD_DIR_S && !h->sharers)) && !h->dirty;
  case K_FLUSH:
  case K_INVAL:
    return s == EYD_DIR_I || s == EYD_DIR_V || (s == EYD_DIR_S && !h->sharers);
  }
  return 0;
}

/* ==========================================================================
 * Explaining one observation
 * ========================================================================== */

typedef struct {
  hyp_t    *v;
  uint64_t *key;
  int      *slot;   /* open-addressed index into v, -1 when empty */
  int       nslot;
  int       n;
  int       cap;
} hset_t;

/* Only the used entries of pend and pool take part, because unused ones are
 * zero and would only slow the hash and the compare. */
#define HYP_HEAD offsetof(hyp_t, pend)

static uint64_t mix(uint64_t k, uint64_t v) {
  k ^= v * 0x9e3779b97f4a7c15ull;
  k = (k ^ (k >> 29)) * 0xbf58476d1ce4e5b9ull;
  return k ^ (k >> 32);
}

static uint64_t hash_bytes(uint64_t k, const void *data, size_t n) {
  const uint8_t *p = (const uint8_t *)data;
  size_t i = 0;
  for (; i + 8 <= n; i += 8) {
    uint64_t v;
    memcpy(&v, p + i, 8);
    k = mix(k, v);
  }
  uint64_t rest = 0;
  for (size_t j = 0; i + j < n; j++) rest |= (uint64_t)p[i + j] << (8 * j);
  return mix(k, rest ^ n);
}

static uint64_t hyp_key(const hyp_t *h) {
  uint64_t k = hash_bytes(0x243f6a8885a308d3ull, h, HYP_HEAD);
  k = hash_bytes(k, h->pend, (size_t)h->npend * sizeof(txn_t));
  return hash_bytes(k, h->pool, (size_t)h->npool * sizeof(exp_t));
}

static int hyp_same(const hyp_t *a, const hyp_t *b) {
  return !memcmp(a, b, HYP_HEAD) &&
         !memcmp(a->pend, b->pend, (size_t)a->npend * sizeof(txn_t)) &&
         !memcmp(a->pool, b->pool, (size_t)a->npool * sizeof(exp_t));
}

static void hset_index(hset_t *s, int i) {
  int m = s->nslot - 1;
  int p = (int)(s->key[i] & (uint64_t)m);
  while (s->slot[p] >= 0) p = (p + 1) & m;
  s->slot[p] = i;
}

/* Returns 1 when h was new and taken, 0 when already held and -1 when the
 * set is full. The index of h in the set goes to at. */
static int hset_put_at(hset_t *s, hyp_t *h, int limit, int *at) {
  canon(h);
  uint64_t k = hyp_key(h);
  if (s->nslot) {
    int m = s->nslot - 1;
    for (int p = (int)(k & (uint64_t)m); s->slot[p] >= 0; p = (p + 1) & m) {
      int i = s->slot[p];
      if (s->key[i] == k && hyp_same(&s->v[i], h)) {
        *at = i;
        return 0;
      }
    }
  }
  if (s->n >= limit) return -1;
  *at = s->n;
  if (s->n == s->cap) {
    s->cap = s->cap ? 2 * s->cap : 8;
    s->v = (hyp_t *)realloc(s->v, (size_t)s->cap * sizeof(hyp_t));
    s->key = (uint64_t *)realloc(s->key, (size_t)s->cap * sizeof(uint64_t));
  }
  s->key[s->n] = k;
  s->v[s->n++] = *h;

  /* index kept at most half full */
  if (2 * s->n > s->nslot) {
    s->nslot = s->nslot ? 2 * s->nslot : 16;
    s->slot = (int *)realloc(s->slot, (size_t)s->nslot * sizeof(int));
    memset(s->slot, 0xff, (size_t)s->nslot * sizeof(int));
    for (int i = 0; i < s->n; i++) hset_index(s, i);
  } else {
    hset_index(s, s->n - 1);
  }
  return 1;
}

static int hset_put(hset_t *s, hyp_t *h, int limit) {
  int at;
  return hset_put_at(s, h, limit, &at);
}

static void hset_add(hset_t *s, hyp_t *h) {
  if (hset_put(s, h, MAX_HYP) < 0) {
    g_overflow++;
    g_overflow_hyps++;
  }
}

static void hset_free(hset_t *s) {
  free(s->v);
  free(s->key);
  free(s->slot);
}

/* A hypothesis dropped at a limit could be the true order, so the call fails. */
static int overflow_check(long before, const line_t *l, const char *what) {
  if (g_overflow == before) return 0;
  return fail("model limit: %s of line 0x%010llx dropped %ld orders (%ld past %d hypotheses per "
              "line, %ld past %d closure states in this run)",
              what, (unsigned long long)(l->line << 6), g_overflow - before, g_overflow_hyps,
              MAX_HYP, g_overflow_states, MAX_STATES);
}

/* the set's hypotheses become the line's own */
static void hset_take(hset_t *s, line_t *l) {
  free(l->hyp);
  free(s->key);
  free(s->slot);
  l->hyp = s->v;
  l->nhyp = s->n;
}

/* match an output against the expected pool; returns 1 when consumed */
static int take_output(hyp_t *h, const obs_t *o) {
  int i = pool_find(h, o->kind, o->agent, o->tid);
  if (i < 0) return 0;
  exp_t *x = &h->pool[i];
  if (x->kind == X_DATA_RSP && x->grant != o->grant) return 0;
  if ((x->kind == X_DATA_RSP || x->kind == X_DMA_RDATA || x->kind == X_AW) &&
      x->poison != o->poison)
    return 0;
  if (x->check && memcmp(x->data, o->data, EYD_LINE_BYTES)) return 0;
  pool_del(h, i);
  return 1;
}

/* owner data, Inv-Ack or fill toward the active transaction */
static int take_input(hyp_t *h, line_t *l, const obs_t *o) {
  act_t *a = &h->act;
  if (!a->on) return 0;

  if (o->kind == EYD_MEM_R + 0x100) {
    if (!a->need_fill || pool_find(h, X_AR, 0, 0) >= 0) return 0;
    a->need_fill = 1;
    a->got_data = 1;
    a->got_dirty = 0;
    a->got_poison = (uint8_t)o->poison;
    memcpy(a->buf, o->data, EYD_LINE_BYTES);
    return finish(h, l);
  }

  int ag = o->agent;
  if (o->kind == EYD_OP_INV_ACK) {
    if ((a->need_ack >> ag) & 1) {
      if (!pool_sent(h, X_INV, ag)) return 0;
      a->need_ack &= (uint16_t)~(1u << ag);
    } else if (a->data_from == ag + 1 && a->ack_ok) {
      int fk = a->t.kind == K_GETS ? X_FWD_GETS : X_FWD_GETM;
      if (!pool_sent(h, fk, ag)) return 0;
      a->data_from = 0;
    } else {
      return 0;
    }
  } else if (o->kind == EYD_OP_DATA) {
    if (a->data_from != ag + 1) return 0;
    int fk = a->t.kind == K_GETS ? X_FWD_GETS : X_FWD_GETM;
    if (!pool_sent(h, fk, ag)) return 0;
    a->data_from = 0;
    a->got_data = 1;
    a->got_dirty = (uint8_t)o->dirty;
    a->got_poison = (uint8_t)o->poison;
    memcpy(a->buf, o->data, EYD_LINE_BYTES);
  } else {
    return 0;
  }

  if (a->need_ack || a->data_from) return 1;
  return finish(h, l);
}

/* candidate may start only behind no older request of its own ordering key */
static int first_of_key(const hyp_t *h, int i) {
  for (int j = 0; j < i; j++)
    if (h->pend[j].order == h->pend[i].order) return 0;
  return 1;
}


static void try_final(const hyp_t *h, line_t *l, const txn_t *t, int pend_index, const obs_t *o,
                      hset_t *out) {
  int count = variants(h, t);
  for (int variant = 0; variant < count; variant++) {
    hyp_t work = *h;
    hyp_t *n = &work;
    if (pend_index >= 0) pend_del(n, pend_index);
    int before = n->npool;
    if (start(n, l, t, variant)) {
      /* the observation must be one of the messages this transaction just sent */
      int ok = 0;
      for (int i = before; i < n->npool && !ok; i++) {
        const exp_t *x = &n->pool[i];
        if (x->kind != o->kind) continue;
        if ((o->kind == X_DATA_RSP || o->kind == X_ERR_RSP || o->kind == X_DMA_RDATA ||
             o->kind == X_PUT_ACK) &&
            (x->dest != o->agent || (x->tid != o->tid && !(o->kind == X_PUT_ACK && g_ack_any_tid))))
          continue;
        if ((o->kind == X_FWD_GETS || o->kind == X_FWD_GETM || o->kind == X_INV) &&
            x->dest != o->agent)
          continue;
        ok = 1;
      }
      if (ok && take_output(n, o)) hset_add(out, n);
    }
  }
}

/* a closure state that meets its goal is kept and not expanded further */
typedef int (*goal_fn)(const hyp_t *h, uint32_t id);

/* Data, an error response, a Put-Ack or DMA read data can only come from the
 * start of its own request, so a state that no longer holds that request
 * pending cannot explain it, and neither can any state that follows. */
static int answerable(const hyp_t *h, const obs_t *o) {
  int src;
  int tid = o->tid;
  switch (o->kind) {
  case X_DATA_RSP:
  case X_ERR_RSP:
  case X_PUT_ACK:
    src = o->agent;
    break;
  case X_DMA_RDATA:
    src = EYD_NUM_AGENTS + o->agent;
    break;
  default:
    return 1;
  }
  if (o->kind == X_PUT_ACK && g_ack_any_tid) tid = -1;
  for (int i = 0; i < h->npend; i++)
    if (h->pend[i].src == src && (tid < 0 || h->pend[i].tid == tid)) return 1;
  return 0;
}

/* States reachable by serving, unseen, requests that needed nobody. A state
 * found again over a path with fewer plain predecessors is expanded again,
 * so the depth limit applies to the shortest path. A state that meets the
 * goal is not expanded, because what could follow it unseen is found again
 * by the closure of the next observation. With an observation given, a state
 * that can no longer answer it is dropped. */
static void closure(const hyp_t *h, line_t *l, int before_read, hset_t *all, goal_fn goal,
                    uint32_t id, const obs_t *answer) {
  int  queue_size = MAX_STATES * (MAX_DEPTH + 1) + 1;
  int *plain = (int *)malloc(MAX_STATES * sizeof(int));   /* predecessors other than DMA lines */
  int *queue = (int *)malloc((size_t)queue_size * sizeof(int));
  int  head = 0;
  int  tail = 0;
  hyp_t root = *h;

  hset_put(all, &root, MAX_STATES);
  plain[0] = 0;
  queue[tail++] = 0;
  while (head < tail) {
    int si = queue[head++];
    int depth = plain[si];
    if (goal && goal(&all->v[si], id)) continue;
    int count_pend = all->v[si].npend;
    for (int i = 0; i <= count_pend; i++) {
      txn_t t;
      int dma_line = 0;
      int count = 1;
      if (i < count_pend) {
        t = all->v[si].pend[i];
        /* A DMA read is not counted either, because its data may wait in the
         * port's reorder buffer behind earlier lines of its burst. */
        dma_line = t.kind == K_DMA_WR || t.kind == K_DMA_RD;
        if (!first_of_key(&all->v[si], i) || !input_free(&all->v[si], &t)) continue;
        if (!dma_line && depth >= MAX_DEPTH) continue;
        count = variants(&all->v[si], &t);
      } else {
        /* a clean line can leave the LLC without a message, seen only as a later miss */
        memset(&t, 0, sizeof t);
        t.kind = K_SILENT;
        dma_line = 1;
        if (!before_read || !input_free(&all->v[si], &t)) continue;
      }
      for (int variant = 0; variant < count; variant++) {
        hyp_t n = all->v[si];
        int at = -1;
        if (i < count_pend) pend_del(&n, i);
        if (!start(&n, l, &t, variant) || n.act.on) continue;
        if (answer && !answerable(&n, answer)) continue;
        int taken = hset_put_at(all, &n, MAX_STATES, &at);
        int next_depth = depth + !dma_line;
        if (taken < 0) {
          g_overflow++;
          g_overflow_states++;
        } else if (taken > 0 || next_depth < plain[at]) {
          plain[at] = next_depth;
          if (tail < queue_size) queue[tail++] = at;
        }
      }
    }
  }
  free(plain);
  free(queue);
}

/* A victim is taken only when every way that the miss's partition allows
 * holds a line, since invalid ways come first. The set must therefore have
 * seen as many lines as the smallest way mask allows, besides the missing
 * line. Every line the model has met counts, even one that has left since,
 * because the victim may have been chosen before it left. A set recall
 * evicts every readable way of its set whatever the set holds. While a
 * maintenance command runs, a line installed after its write may be reached
 * by it, which the model then explains as an eviction. */
static recall_t *find_recall(int slice, int set);

static int eviction_possible(const line_t *l) {
  int slice = slice_of(l->line << 6);
  int set = (int)(l->line & (uint64_t)(g_sets - 1));
  if (g_any_victim || find_recall(slice, set) || ((g_maint_slices >> slice) & 1)) return 1;
  int fewest = 16;
  for (int p = 0; p < 8; p++) {
    int ways = __builtin_popcount(g_part_ways[p]);
    if (ways < fewest) fewest = ways;
  }
  int seen = 0;
  for (const line_t *k = g_set_head[slice][set]; k && seen <= fewest; k = k->set_next) seen++;
  return seen >= fewest + 1;
}

static void search(const hyp_t *h, line_t *l, const obs_t *o, hset_t *out) {
  hset_t all = {0};
  if (h->act.on || !answerable(h, o)) return;
  int may_evict = eviction_possible(l);
  closure(h, l, o->kind == X_AR, &all, NULL, 0, o);
  for (int si = 0; si < all.n; si++) {
    const hyp_t *s = &all.v[si];
    for (int i = 0; i < s->npend; i++) {
      if (!first_of_key(s, i)) continue;
      try_final(s, l, &s->pend[i], i, o, out);
    }
    if (s->state != EYD_DIR_I && may_evict) {
      txn_t ev;
      memset(&ev, 0, sizeof ev);
      ev.kind = K_EVICT;
      try_final(s, l, &ev, -1, o, out);
    }
  }
  hset_free(&all);
}

static void describe(char *buf, size_t n, const line_t *l) {
  int pos = snprintf(buf, n, "model line 0x%010llx has %d hypotheses",
                     (unsigned long long)(l->line << 6), l->nhyp);
  for (int k = 0; k < l->nhyp && k < 3 && pos < (int)n - 200; k++) {
    const hyp_t *h = &l->hyp[k];
    char d[160];
    dump_bytes(d, sizeof d, h->data);
    pos += snprintf(buf + pos, n - (size_t)pos,
                    "; [%d] state %s owner %d sharers 0x%03x dirty %d poison %d active %d pending",
                    k, state_name[h->state], h->owner, h->sharers, h->dirty, h->poison,
                    h->act.on ? h->act.t.kind : 0);
    for (int i = 0; i < h->npend && pos < (int)n - 40; i++)
      pos += snprintf(buf + pos, n - (size_t)pos, " %d/%d/0x%02x", h->pend[i].kind, h->pend[i].src,
                      h->pend[i].tid);
    pos += snprintf(buf + pos, n - (size_t)pos, " expected");
    for (int i = 0; i < h->npool && pos < (int)n - 40; i++)
      pos += snprintf(buf + pos, n - (size_t)pos, " %d/%d/0x%02x", h->pool[i].kind, h->pool[i].dest,
                      h->pool[i].tid);
    if (pos < (int)n - 150) pos += snprintf(buf + pos, n - (size_t)pos, " data %s", d);
  }
}

static const char *obs_name(const obs_t *o) {
  static const char *out_names[] = {"?",       "Data",   "error response", "Fwd-GetS", "Fwd-GetM",
                                    "Inv",     "Put-Ack", "DMA read data", "DMA write ack", "AR",
                                    "AW"};
  if (!o->input) return o->kind <= X_AW ? out_names[o->kind] : "?";
  if (o->kind == EYD_OP_INV_ACK) return "Inv-Ack";
  if (o->kind == EYD_OP_DATA) return "owner Data";
  return "memory read data";
}

static int observe(line_t *l, const obs_t *o) {
  hset_t out = {0};
  long before = g_overflow;
  if (l->ignored) return 0;
  g_checks++;

  /* An answer or fill that meets a fence of its requester still on its way
   * may end the request either way, so the line leaves the check. */
  if (o->input)
    for (int i = 0; i < l->nhyp; i++)
      if (l->hyp[i].act.on && l->hyp[i].act.req_fence == 1) {
        l->ignored = 1;
        return 0;
      }

  for (int i = 0; i < l->nhyp; i++) {
    hyp_t work = l->hyp[i];
    hyp_t *h = &work;
    if (o->input) {
      if (take_input(h, l, o)) {
        hset_add(&out, h);
        /* An answer taken in the window before its agent's fence is in force
         * may also be dropped, and the fence then completes the tracker. */
        if (o->kind != EYD_MEM_R + 0x100 && ((g_fence_window >> o->agent) & 1)) {
          hyp_t kept = l->hyp[i];
          hset_add(&out, &kept);
        }
      }
    } else if (pool_find(h, o->kind, o->agent, o->tid) >= 0) {
      if (take_output(h, o)) hset_add(&out, h);
    } else {
      search(h, l, o, &out);
    }
  }
  if (overflow_check(before, l, obs_name(o))) {
    hset_free(&out);
    return 1;
  }

  /* a rogue agent's unexpected response is dropped by the home */
  if (!out.n && o->input && o->kind != EYD_MEM_R + 0x100 && ((g_rogue >> o->agent) & 1)) {
    g_rogue_dropped++;
    hset_free(&out);
    return 0;
  }
  if (!out.n) {
    char d[160];
    char m[3000];
    dump_bytes(d, sizeof d, o->data);
    describe(m, sizeof m, l);
    hset_free(&out);
    return fail("unexplained %s line 0x%010llx agent/port %d tid 0x%02x grant %d poison %d dirty %d "
                "data %s; %s",
                obs_name(o), (unsigned long long)(l->line << 6), o->agent, o->tid, o->grant,
                o->poison, o->dirty, d, m);
  }
  hset_take(&out, l);
  if (out.n > g_max_hyp) g_max_hyp = out.n;
  return 0;
}

/* ==========================================================================
 * Requests
 * ========================================================================== */

static int add_pending(line_t *l, const txn_t *t) {
  if (l->ignored) return 0;
  for (int i = 0; i < l->nhyp; i++) {
    hyp_t *h = &l->hyp[i];
    if (h->npend >= MAX_PEND) return fail("model limit: more than %d requests queued on one line",
                                          MAX_PEND);
    h->pend[h->npend++] = *t;
  }
  return 0;
}

/* A second live request of one agent to one line is answered with an
 * error and leaves the line alone; any other request joins the line. */
static int add_agent_request(line_t *l, const txn_t *t, int duplicate) {
  if (l->ignored) return 0;
  for (int i = 0; i < l->nhyp; i++) {
    hyp_t *h = &l->hyp[i];
    if (duplicate) {
      if (!pool_add(h, X_ERR_RSP, t->src, t->tid, 0, 0, 0, NULL, t->id))
        return fail("model limit: expected message pool full");
      continue;
    }
    if (h->npend >= MAX_PEND) return fail("model limit: more than %d requests queued on one line",
                                          MAX_PEND);
    h->pend[h->npend++] = *t;
  }
  return 0;
}

/* a Put-Ack ends its Put, found by tag or, in triage, by line */
static void put_ack_taken(int agent, int tid, uint64_t ln) {
  if (!g_ack_any_tid) {
    g_live[agent][tid] = 0;
    return;
  }
  for (int t = 0; t < 256; t++)
    if (g_live[agent][t] && g_live_line[agent][t] == ln) {
      g_live[agent][t] = 0;
      return;
    }
}

static int live_on_line(int agent, uint64_t ln) {
  for (int t = 0; t < 256; t++)
    if (g_live[agent][t] && g_live_line[agent][t] == ln) return 1;
  return 0;
}

static burst_t *find_burst(int port, int tid) {
  for (int i = 0; i < MAX_BURSTS; i++)
    if (g_burst[i].used && g_burst[i].port == port && g_burst[i].tid == tid) return &g_burst[i];
  return NULL;
}

/* A line of a write burst is handed to its slice as soon as every beat that
 * covers it has been taken, so it may be ordered before the burst ends. A read
 * burst hands over every line at its header. */
static int issue_burst_lines(burst_t *b) {
  uint64_t first = b->addr >> 6;
  uint64_t last = (b->addr + b->length - 1) >> 6;
  uint64_t end = b->addr + b->length;
  uint64_t have = b->write ? (b->addr & ~31ull) + 32ull * b->beats_got : end;
  b->nlines = (uint32_t)(last - first + 1);
  for (uint64_t ln = first + b->issued; ln <= last; ln++) {
    uint64_t line_end = (ln + 1) << 6;
    if ((line_end < end ? line_end : end) > have) break;
    uint32_t k = (uint32_t)(ln - first);
    txn_t t;
    memset(&t, 0, sizeof t);
    t.kind = b->write ? K_DMA_WR : K_DMA_RD;
    t.src = (uint8_t)(EYD_NUM_AGENTS + b->port);
    t.order = (uint8_t)(16 + b->port * 4 + b->stream);
    t.tid = b->tid;
    t.coherent = b->coherent;
    t.id = g_next_id++;
    for (int byte = 0; byte < EYD_LINE_BYTES; byte++) {
      uint64_t a = (ln << 6) + (uint64_t)byte;
      if (a >= b->addr && a < end) {
        t.mask |= 1ull << byte;
        if (b->write) t.data[byte] = b->bytes[a - (b->addr & ~31ull)];
      }
    }
    t.full = t.mask == ~0ull;
    b->lines[k] = ln;
    b->ids[k] = t.id;
    b->issued++;
    if (add_pending(find_line(ln, 1), &t)) return 1;
  }
  if (b->issued == b->nlines) {
    free(b->bytes);
    b->bytes = NULL;
  }
  return 0;
}

int eyd_ref_request(int port, const uint32_t *hdr, const uint32_t *line) {
  if (g_trace) {
    fprintf(g_trace, "request %d", port);
    trace_words(hdr, 8);
    trace_words(line, 16);
    fputc('\n', g_trace);
  }
  int opcode = (int)bits(hdr, 0, 8);
  int source = (int)bits(hdr, 8, 4);
  int tid = (int)bits(hdr, 16, 8);
  int part = (int)bits(hdr, 24, 3);
  int poison = (int)bits(hdr, 27, 1);
  uint64_t addr = bits(hdr, 32, 40);
  g_requests++;

  if (port >= EYD_NUM_AGENTS) {
    int dport = port - EYD_NUM_AGENTS;
    g_dma_refused[dport] = 0;

    /* a header that fails the opcode or source check is dropped unanswered */
    if (opcode != EYD_OP_DMA_READ && opcode != EYD_OP_DMA_WRITE) {
      g_dma_refused[dport] = 1;
      return 0;
    }
    if (source != port) {
      g_dma_refused[dport] = 1;
      return 0;
    }

    /* later checks refuse the burst with a DMA error */
    int len = (int)bits(hdr, 72, 13);
    if (reserved_set(hdr) || len < 1 || len > 4096 || addr + (uint64_t)len > (1ull << 40) ||
        !((g_parts[port] >> part) & 1)) {
      g_dma_refused[dport] = 1;
      if (g_dma_err[dport][tid] == 255) return fail("model limit: DMA errors owed on one tag");
      g_dma_err[dport][tid]++;
      return 0;
    }
    if (find_burst(dport, tid)) return fail("DMA port %d burst tag 0x%02x reused while live", dport, tid);
    int slot = -1;
    for (int i = 0; i < MAX_BURSTS; i++)
      if (!g_burst[i].used) {
        slot = i;
        break;
      }
    if (slot < 0) return fail("model limit: more than %d DMA bursts live", MAX_BURSTS);
    burst_t *b = &g_burst[slot];
    memset(b, 0, sizeof *b);
    b->used = 1;
    b->port = (uint8_t)dport;
    b->tid = (uint8_t)tid;
    b->write = opcode == EYD_OP_DMA_WRITE;
    b->stream = (uint8_t)bits(hdr, 85, 2);
    b->coherent = (uint8_t)bits(hdr, 87, 1);
    b->addr = addr;
    b->length = (uint32_t)len;
    if (!b->write) return issue_burst_lines(b);
    b->beats_needed = (uint32_t)(((addr & 31) + (uint64_t)len + 31) / 32);
    b->bytes = (uint8_t *)calloc(b->beats_needed, 32);
    g_dma_open[dport] = slot;
    return 0;
  }

  /* a request is a duplicate when its line had a live request at its header */
  int duplicate = g_head_seen[port] && g_head_line[port] == addr >> 6
                    ? g_head_dup[port]
                    : live_on_line(port, addr >> 6);
  g_head_seen[port] = 0;

  if (opcode != EYD_OP_GETS && opcode != EYD_OP_GETM && opcode != EYD_OP_PUTS &&
      opcode != EYD_OP_PUTM)
    return 0;
  if (reserved_set(hdr) || (addr & 63)) return 0;
  if (source != port) return 0;
  int fenced = (g_fence >> port) & 1;
  int uses_part = opcode == EYD_OP_GETS || opcode == EYD_OP_GETM;
  if (!fenced && uses_part && !((g_parts[port] >> part) & 1)) return 0;

  txn_t t;
  memset(&t, 0, sizeof t);
  t.kind = opcode == EYD_OP_GETS ? K_GETS
         : opcode == EYD_OP_GETM ? K_GETM
         : opcode == EYD_OP_PUTS ? K_PUTS
                                 : K_PUTM;
  t.src = (uint8_t)port;
  t.order = (uint8_t)port;
  t.tid = (uint8_t)tid;
  t.poison = (uint8_t)poison;
  t.id = g_next_id++;
  t.around = g_fence_open;
  if (t.kind == K_PUTM && line) line_bytes(line, t.data);

  line_t *l = find_line(addr >> 6, 1);
  if (g_live[port][tid])
    return fail("agent %d reused tag 0x%02x while its request to line 0x%010llx is live", port,
                tid, (unsigned long long)(g_live_line[port][tid] << 6));
  g_req_line[port][tid] = addr >> 6;
  g_req_valid[port][tid] = 1;
  g_req_open[port][tid] = 1;
  /* A Put-Ack goes out on the forward plane, which a fence empties, so only a
   * Put taken while fenced owes a response there. */
  g_rsp_owed[port][tid] = (uint8_t)(fenced || duplicate || t.kind == K_GETS || t.kind == K_GETM);
  /* a duplicate is never live itself */
  g_live[port][tid] = (uint8_t)!duplicate;
  g_live_line[port][tid] = addr >> 6;
  if (duplicate && !fenced) g_duplicates++;
  if (fenced) {
    if (!l->ignored)
      for (int i = 0; i < l->nhyp; i++) pool_add(&l->hyp[i], X_ERR_RSP, port, tid, 0, 0, 0, NULL, t.id);
    return 0;
  }
  return add_agent_request(l, &t, duplicate);
}

int eyd_ref_dma_beat(int port, const uint32_t *beat) {
  if (g_trace) {
    fprintf(g_trace, "beat %d", port);
    trace_words(beat, 8);
    fputc('\n', g_trace);
  }
  int slot = port >= EYD_NUM_AGENTS ? g_dma_open[port - EYD_NUM_AGENTS] : g_dma_open[port];
  if (port >= EYD_NUM_AGENTS) port -= EYD_NUM_AGENTS;
  if (slot < 0 && g_dma_refused[port]) return 0;
  if (slot < 0) return fail("DMA port %d data beat without an open write burst", port);
  burst_t *b = &g_burst[slot];
  for (int k = 0; k < 32; k++) b->bytes[b->beats_got * 32 + k] = (uint8_t)(beat[k >> 2] >> (8 * (k & 3)));
  b->beats_got++;
  if (b->beats_got == b->beats_needed) g_dma_open[port] = -1;
  return issue_burst_lines(b);
}

/* ==========================================================================
 * Set recall
 * ========================================================================== */

static recall_t *find_recall(int slice, int set) {
  for (int i = 0; i < MAX_RECALLS; i++)
    if (g_recall[i].used && g_recall[i].slice == slice && g_recall[i].set == set) return &g_recall[i];
  return NULL;
}

/* The lines of the unreadable ways leave the LLC when the Inv-Set goes out,
 * and the set loss flag poisons every later fill of the set. */
static int inv_set_out(int agent, int tid, int slice, int set) {
  if (((tid >> 6) & 3) != slice)
    return fail("Inv-Set to agent %d names slice %d, its tracker 0x%02x is of slice %d", agent,
                slice, tid, (tid >> 6) & 3);
  recall_t *r = find_recall(slice, set);
  if (!r) return fail("Inv-Set to agent %d for slice %d set %d, which has no unreadable entry",
                      agent, slice, set);
  if (!r->started) {
    r->started = 1;
    g_set_loss[slice][set] = 1;
    for (int k = 0; k < r->nlost; k++) {
      line_t *l = find_line(r->lost[k], 1);
      for (int i = 0; i < l->nhyp; i++) {
        hyp_t *h = &l->hyp[i];
        if (h->act.on)
          return fail("Inv-Set for line 0x%010llx while a transaction of it is live",
                      (unsigned long long)(r->lost[k] << 6));
        h->state = EYD_DIR_I;
        h->owner = 0;
        h->sharers = 0;
        h->dirty = 0;
        h->poison = 0;
      }
    }
  }
  if ((r->waiting >> agent) & 1) return fail("second Inv-Set to agent %d for slice %d set %d",
                                             agent, slice, set);
  r->waiting |= (uint16_t)(1u << agent);
  return 0;
}

/* Inv-Set data goes to memory with its poison flag; the ack ends the agent's part */
static int inv_set_answer(int agent, int opcode, int tid, uint64_t addr, int poison,
                          const uint32_t *line) {
  recall_t *r = NULL;
  for (int i = 0; i < MAX_RECALLS; i++)
    if (g_recall[i].used && g_recall[i].started && g_recall[i].slice == ((tid >> 6) & 3) &&
        ((g_recall[i].waiting >> agent) & 1))
      r = &g_recall[i];
  if (!r) {
    if ((g_rogue >> agent) & 1) {
      g_rogue_dropped++;
      return 0;
    }
    return fail("agent %d Inv-Set %s tid 0x%02x answers no Inv-Set sent to it", agent,
                opcode == EYD_OP_INV_SET_DATA ? "data" : "ack", tid);
  }
  if (opcode == EYD_OP_INV_SET_ACK) {
    r->waiting &= (uint16_t)~(1u << agent);
    if (!r->waiting) memset(r, 0, sizeof *r);
    return 0;
  }
  uint64_t ln = addr >> 6;
  if (slice_of(addr) != r->slice || (int)(ln & (uint64_t)(g_sets - 1)) != r->set)
    return fail("agent %d Inv-Set data for line 0x%010llx outside slice %d set %d", agent,
                (unsigned long long)addr, r->slice, r->set);
  uint8_t data[EYD_LINE_BYTES];
  line_bytes(line, data);
  line_t *l = find_line(ln, 1);
  for (int i = 0; i < l->nhyp; i++)
    if (!pool_add(&l->hyp[i], X_AW, 0, 0, 0, poison, 1, data, 0))
      return fail("model limit: expected message pool full");
  return 0;
}

/* ==========================================================================
 * Responses
 * ========================================================================== */

/* the line of a DMA write has been written and its ack is owed */
static int write_acked(const hyp_t *h, uint32_t id) {
  for (int j = 0; j < h->npool; j++)
    if (h->pool[j].kind == X_WACK_LINE && h->pool[j].id == id) return 1;
  return 0;
}

/* the write of a burst is acknowledged once every line of it is done */
static int dma_write_ack(int port, int tid, int poison) {
  burst_t *b = find_burst(port, tid);
  if (!b || !b->write) return fail("DMA write ack on port %d tag 0x%02x without a live write burst",
                                   port, tid);
  int any_poison = 0;
  for (uint32_t k = 0; k < b->nlines; k++) {
    line_t *l = find_line(b->lines[k], 1);
    hset_t out = {0};
    long before = g_overflow;
    int seen_poison = 0;
    /* a line left unchecked by a fence took no part, and its poison is free */
    if (l->ignored) {
      any_poison = 1;
      continue;
    }
    for (int i = 0; i < l->nhyp; i++) {
      /* the write may have been served unseen, behind others that were too */
      hset_t all = {0};
      if (l->hyp[i].act.on) {
        hyp_t only = l->hyp[i];
        hset_put(&all, &only, 1);
      } else {
        closure(&l->hyp[i], l, 0, &all, write_acked, b->ids[k], NULL);
      }
      for (int si = 0; si < all.n; si++) {
        hyp_t h = all.v[si];
        int x = -1;
        for (int j = 0; j < h.npool; j++)
          if (h.pool[j].kind == X_WACK_LINE && h.pool[j].id == b->ids[k]) x = j;
        if (x < 0) continue;
        if (!poison && h.pool[x].poison) continue;
        seen_poison |= h.pool[x].poison;
        pool_del(&h, x);
        hset_add(&out, &h);
      }
      hset_free(&all);
    }
    if (overflow_check(before, l, "DMA write ack")) {
      hset_free(&out);
      return 1;
    }
    if (!out.n) {
      char m[3000];
      describe(m, sizeof m, l);
      hset_free(&out);
      return fail("DMA write ack on port %d tag 0x%02x before line 0x%010llx could be complete "
                  "(or poison %d wrong); %s",
                  port, tid, (unsigned long long)(b->lines[k] << 6), poison, m);
    }
    hset_take(&out, l);
    any_poison |= seen_poison;
  }
  if (poison && !any_poison)
    return fail("DMA write ack on port %d tag 0x%02x poisoned, no line of it was", port, tid);
  b->used = 0;
  return 0;
}

int eyd_ref_response(int plane, int port, const uint32_t *hdr, const uint32_t *line) {
  if (g_trace) {
    fprintf(g_trace, "response %d %d", plane, port);
    trace_words(hdr, 8);
    trace_words(line, 16);
    fputc('\n', g_trace);
  }
  obs_t o;
  memset(&o, 0, sizeof o);
  int opcode = (int)bits(hdr, 0, 8);
  int source = (int)bits(hdr, 8, 4);
  uint64_t addr = bits(hdr, 32, 40);
  o.agent = port;
  o.tid = (int)bits(hdr, 16, 8);
  o.poison = (int)bits(hdr, 27, 1);
  o.dirty = (int)bits(hdr, 28, 1);
  o.grant = (int)bits(hdr, 29, 2);
  if (line) line_bytes(line, o.data);
  uint64_t ln = addr >> 6;

  switch (plane) {
  case EYD_PLANE_RSP_IN:
    /* an Inv-Set ack carries no address */
    if (reserved_set(hdr) || ((addr & 63) && opcode != EYD_OP_INV_SET_ACK)) return 0;
    if (opcode == EYD_OP_INV_SET_DATA || opcode == EYD_OP_INV_SET_ACK) {
      if (source != port || ((g_fence >> port) & 1)) return 0;
      return inv_set_answer(port, opcode, o.tid, addr, o.poison, line);
    }
    if (opcode != EYD_OP_INV_ACK && opcode != EYD_OP_DATA) {
      if ((g_rogue >> port) & 1) return 0;
      return fail("agent %d response opcode 0x%02x not modelled", port, opcode);
    }
    if (source != port) return 0;
    if ((g_fence >> port) & 1) return 0;
    o.input = 1;
    o.kind = opcode;
    if (!g_fwd_valid[o.tid][port] || g_fwd_line[o.tid][port] != ln) {
      if ((g_rogue >> port) & 1) {
        g_rogue_dropped++;
        return 0;
      }
      return fail("agent %d %s tid 0x%02x line 0x%010llx answers no forward sent to it", port,
                  opcode == EYD_OP_DATA ? "Data" : "Inv-Ack", o.tid, (unsigned long long)addr);
    }
    break;

  case EYD_PLANE_FWD_OUT:
    /* a fenced agent's forward queue may still drain what it held */
    if ((g_fence >> port) & 1) {
      if (opcode == EYD_OP_PUT_ACK) put_ack_taken(port, o.tid, ln);
      return 0;
    }
    if (opcode == EYD_OP_INV_SET)
      return inv_set_out(port, o.tid, (int)bits(hdr, 88, 2), (int)bits(hdr, 90, 11));
    switch (opcode) {
    case EYD_OP_FWD_GETS: o.kind = X_FWD_GETS; break;
    case EYD_OP_FWD_GETM: o.kind = X_FWD_GETM; break;
    case EYD_OP_INV:      o.kind = X_INV; break;
    case EYD_OP_PUT_ACK:  o.kind = X_PUT_ACK; break;
    default: return fail("forward to agent %d with opcode 0x%02x not modelled", port, opcode);
    }
    if (opcode != EYD_OP_PUT_ACK && ((o.tid >> 6) & 3) != slice_of(addr))
      return fail("forward 0x%02x to agent %d line 0x%010llx carries tracker 0x%02x of slice %d, "
                  "line maps to slice %d",
                  opcode, port, (unsigned long long)addr, o.tid, (o.tid >> 6) & 3, slice_of(addr));
    if (opcode != EYD_OP_PUT_ACK) {
      g_fwd_line[o.tid][port] = ln;
      g_fwd_valid[o.tid][port] = 1;
      o.tid = 0;
    }
    break;

  case EYD_PLANE_RSP_OUT:
    if (opcode != EYD_OP_DATA_RSP && opcode != EYD_OP_ERR_RSP)
      return fail("response to agent %d with opcode 0x%02x", port, opcode);
    o.kind = opcode == EYD_OP_DATA_RSP ? X_DATA_RSP : X_ERR_RSP;
    if (!g_req_valid[port][o.tid])
      return fail("response 0x%02x to agent %d tag 0x%02x that was never requested", opcode, port,
                  o.tid);
    ln = g_req_line[port][o.tid];
    if (o.kind == X_ERR_RSP) o.poison = 0;

    /* a line left unchecked by a fence still owes each request one response at most */
    if (!g_req_open[port][o.tid])
      return fail("second response 0x%02x to agent %d tag 0x%02x, line 0x%010llx", opcode, port,
                  o.tid, (unsigned long long)(ln << 6));
    if (!((g_fence >> port) & 1 && find_line(ln, 1)->ignored)) {
      int r = observe(find_line(ln, 1), &o);
      if (r) return r;
    }
    g_req_open[port][o.tid] = 0;
    g_rsp_owed[port][o.tid] = 0;
    g_live[port][o.tid] = 0;
    return 0;

  case EYD_PLANE_DMA_RSP:
    if (opcode == EYD_OP_DMA_WACK) return dma_write_ack(port, o.tid, o.poison);
    if (opcode == EYD_OP_DMA_ERR) {
      if (!g_dma_err[port][o.tid])
        return fail("DMA error on port %d tag 0x%02x for a burst that passed every check", port,
                    o.tid);
      g_dma_err[port][o.tid]--;
      return 0;
    }
    if (opcode != EYD_OP_DMA_RDATA)
      return fail("DMA port %d response opcode 0x%02x", port, opcode);
    {
      burst_t *b = find_burst(port, o.tid);
      if (!b || b->write)
        return fail("DMA read data on port %d tag 0x%02x without a live read burst", port, o.tid);
      o.kind = X_DMA_RDATA;
      int r = observe(find_line(ln, 1), &o);
      if (r) return r;
      b->rdata_got++;
      int done = b->rdata_got >= b->nlines;
      for (uint32_t k = 0; k < b->nlines; k++) {
        line_t *l = find_line(b->lines[k], 1);
        if (l->ignored) continue;
        for (int i = 0; i < l->nhyp; i++) {
          for (int j = 0; j < l->hyp[i].npend; j++)
            if (l->hyp[i].pend[j].id == b->ids[k]) done = 0;
          if (l->hyp[i].act.on && l->hyp[i].act.t.id == b->ids[k]) done = 0;
          for (int j = 0; j < l->hyp[i].npool; j++)
            if (l->hyp[i].pool[j].id == b->ids[k]) done = 0;
        }
      }
      if (done) b->used = 0;
      return 0;
    }

  default:
    return fail("unknown plane %d", plane);
  }
  int r = observe(find_line(ln, 1), &o);
  if (!r && o.kind == X_PUT_ACK) put_ack_taken(port, (int)bits(hdr, 16, 8), ln);
  return r;
}

/* ==========================================================================
 * Memory
 * ========================================================================== */

int eyd_ref_memory(int slice, int event, uint64_t addr, int flag, const uint32_t *line) {
  if (g_trace) {
    fprintf(g_trace, "memory %d %d %llx %d", slice, event, (unsigned long long)addr, flag);
    trace_words(line, 16);
    fputc('\n', g_trace);
  }
  obs_t o;
  memset(&o, 0, sizeof o);
  uint64_t ln = addr >> 6;
  if (addr & 63) return fail("slice %d memory address 0x%010llx not line aligned", slice,
                             (unsigned long long)addr);
  if (slice_of(addr) != slice)
    return fail("slice %d memory access to 0x%010llx, which maps to slice %d", slice,
                (unsigned long long)addr, slice_of(addr));
  line_t *l = find_line(ln, 1);

  switch (event) {
  case EYD_MEM_AR:
    o.kind = X_AR;
    return observe(l, &o);
  case EYD_MEM_R:
    o.input = 1;
    o.kind = EYD_MEM_R + 0x100;
    o.poison = flag;
    if (line) line_bytes(line, o.data);
    return observe(l, &o);
  case EYD_MEM_W:
    o.kind = X_AW;
    o.poison = flag;
    if (line) line_bytes(line, o.data);
    {
      int r = observe(l, &o);
      if (r) return r;
    }
    memcpy(l->mem, o.data, EYD_LINE_BYTES);
    l->mem_poison = (uint8_t)flag;
    return 0;
  case EYD_MEM_B:
    if (flag) {
      /* the home repeats an errored write once, poisoned */
      l->write_fails++;
      if (l->write_fails == 1) {
        for (int i = 0; i < l->nhyp; i++)
          if (!pool_add(&l->hyp[i], X_AW, 0, 0, 0, 1, 0, NULL, 0))
            return fail("model limit: expected message pool full");
      } else {
        l->lost = 1;
        l->write_fails = 0;
      }
    } else {
      l->write_fails = 0;
    }
    return 0;
  }
  return fail("unknown memory event %d", event);
}

/* ==========================================================================
 * Control and queries
 * ========================================================================== */

void eyd_ref_init(int sets) {
  const char *path = getenv("EYD_REF_TRACE");
  if (path && !g_trace) {
    g_trace = fopen(path, "w");
    if (g_trace) setvbuf(g_trace, NULL, _IOLBF, 0);
  }
  if (g_trace) fprintf(g_trace, "init %d\n", sets);
  free_all();
  for (int i = 0; i < MAX_BURSTS; i++) {
    free(g_burst[i].bytes);
    memset(&g_burst[i], 0, sizeof g_burst[i]);
  }
  for (int p = 0; p < EYD_NUM_DMA; p++) g_dma_open[p] = -1;
  memset(g_dma_refused, 0, sizeof g_dma_refused);
  memset(g_dma_err, 0, sizeof g_dma_err);
  memset(g_parts, 0xff, sizeof g_parts);
  memset(g_fwd_valid, 0, sizeof g_fwd_valid);
  memset(g_req_valid, 0, sizeof g_req_valid);
  memset(g_req_open, 0, sizeof g_req_open);
  memset(g_rsp_owed, 0, sizeof g_rsp_owed);
  g_rsp_lossy = 0;
  memset(g_live, 0, sizeof g_live);
  memset(g_head_seen, 0, sizeof g_head_seen);
  g_fence = 0;
  g_fence_open = 0;
  g_fence_window = 0;
  g_rogue = 0;
  g_rogue_dropped = 0;
  g_duplicates = 0;
  g_sets = sets;
  memset(g_recall, 0, sizeof g_recall);
  memset(g_set_loss, 0, sizeof g_set_loss);
  for (int p = 0; p < 8; p++) g_part_ways[p] = 0xffff;
  g_err[0] = 0;
  g_requests = g_checks = g_max_hyp = 0;
  g_any_victim = 0;
  g_maint_slices = 0;
  g_overflow = 0;
  g_overflow_hyps = 0;
  g_overflow_states = 0;
}

/* a reset keeps memory and drops every cached copy and request */
void eyd_ref_reset(void) {
  if (g_trace) fprintf(g_trace, "reset\n");
  for (int h = 0; h < HASH_SIZE; h++)
    for (line_t *l = g_hash[h]; l; l = l->next) {
      free(l->hyp);
      l->hyp = (hyp_t *)calloc(1, sizeof(hyp_t));
      l->nhyp = 1;
      l->write_fails = 0;
      l->lost = 0;
      l->ignored = 0;
    }
  for (int i = 0; i < MAX_BURSTS; i++) {
    free(g_burst[i].bytes);
    memset(&g_burst[i], 0, sizeof g_burst[i]);
  }
  for (int p = 0; p < EYD_NUM_DMA; p++) g_dma_open[p] = -1;
  memset(g_dma_refused, 0, sizeof g_dma_refused);
  memset(g_dma_err, 0, sizeof g_dma_err);
  memset(g_parts, 0xff, sizeof g_parts);
  memset(g_fwd_valid, 0, sizeof g_fwd_valid);
  memset(g_req_valid, 0, sizeof g_req_valid);
  memset(g_req_open, 0, sizeof g_req_open);
  memset(g_rsp_owed, 0, sizeof g_rsp_owed);
  g_rsp_lossy = 0;
  memset(g_live, 0, sizeof g_live);
  memset(g_head_seen, 0, sizeof g_head_seen);
  memset(g_recall, 0, sizeof g_recall);
  memset(g_set_loss, 0, sizeof g_set_loss);
  for (int p = 0; p < 8; p++) g_part_ways[p] = 0xffff;
  g_fence = 0;
  g_fence_open = 0;
  g_fence_window = 0;
}

/* does any hypothesis hold a live request or an answer of agent a */
static int agent_live(const line_t *l, int a) {
  for (int i = 0; i < l->nhyp; i++) {
    const hyp_t *h = &l->hyp[i];
    for (int j = 0; j < h->npend; j++)
      if (h->pend[j].src == a) return 1;
    if (h->act.on && h->act.t.src == a && h->act.t.kind != K_EVICT) return 1;
    for (int j = 0; j < h->npool; j++)
      if ((h->pool[j].kind == X_DATA_RSP || h->pool[j].kind == X_PUT_ACK ||
           h->pool[j].kind == X_ERR_RSP) && h->pool[j].dest == a)
        return 1;
  }
  return 0;
}

/* is the agent's one live request on the line a GetS or GetM still waiting for answers or a fill */
static int waiting_only(const line_t *l, int a) {
  for (int i = 0; i < l->nhyp; i++) {
    const hyp_t *h = &l->hyp[i];
    const act_t *x = &h->act;
    if (!x->on || x->t.src != a || (x->need_fill && x->got_data)) return 0;
    if (x->t.kind != K_GETS && x->t.kind != K_GETM) return 0;
    for (int j = 0; j < h->npend; j++)
      if (h->pend[j].src == a) return 0;
    for (int j = 0; j < h->npool; j++)
      if ((h->pool[j].kind == X_DATA_RSP || h->pool[j].kind == X_PUT_ACK ||
           h->pool[j].kind == X_ERR_RSP) && h->pool[j].dest == a)
        return 0;
  }
  return 1;
}

/* Fencing an agent acts on every tracker waiting for it as its timeout
 * would. A request of the agent still in flight may complete normally or
 * with an error response, so its line leaves the check, unless it still
 * waits for answers or a fill, which then decide once the fence is in force.
 * A request of another agent may have its turn on either side of the fence
 * until the fence is known to be in force. */
static int apply_fence(uint16_t added) {
  /* a set recall no longer waits for the Inv-Set ack of a fenced agent */
  for (int i = 0; i < MAX_RECALLS; i++)
    if (g_recall[i].used && g_recall[i].started && (g_recall[i].waiting & added)) {
      g_recall[i].waiting &= (uint16_t)~added;
      if (!g_recall[i].waiting) memset(&g_recall[i], 0, sizeof g_recall[i]);
    }
  for (int hh = 0; hh < HASH_SIZE; hh++)
    for (line_t *l = g_hash[hh]; l; l = l->next) {
      uint16_t missing = 0;
      if (l->ignored) continue;
      for (int a = 0; a < EYD_NUM_AGENTS; a++)
        if (((added >> a) & 1) && agent_live(l, a)) {
          if (waiting_only(l, a)) missing |= (uint16_t)(1u << a);
          else l->ignored = 1;
        }
      if (l->ignored) continue;
      for (int i = 0; i < l->nhyp; i++) {
        hyp_t *h = &l->hyp[i];
        act_t *a = &h->act;
        if (h->state == EYD_DIR_S) h->gone |= (uint16_t)(h->sharers & added);
        h->sharers &= (uint16_t)~added;
        if (a->on && ((missing >> a->t.src) & 1)) a->req_fence = 1;
        for (int j = 0; j < h->npend; j++) h->pend[j].around |= added;
        for (int j = h->npool - 1; j >= 0; j--)
          if ((h->pool[j].kind == X_FWD_GETS || h->pool[j].kind == X_FWD_GETM ||
               h->pool[j].kind == X_INV) && ((added >> h->pool[j].dest) & 1))
            pool_del(h, j);
        if (!a->on) continue;
        a->need_ack &= (uint16_t)~added;
        if (a->data_from && ((added >> (a->data_from - 1)) & 1)) {
          a->data_from = 0;
          a->lost = 1;
        }
        if (!a->need_ack && !a->data_from && !a->need_fill) {
          if (a->req_fence == 1) {
            l->ignored = 1;
            break;
          }
          if (!finish(h, l)) return fail("model: fence completion failed on line 0x%010llx",
                                         (unsigned long long)(l->line << 6));
        }
      }
    }
  return 0;
}

/* A request that still waits behind a live transaction of its line when the
 * fence is in force has its turn after the fence, and a fenced requester
 * still waiting for answers or a fill is left out when they arrive. */
static void settle_fence(uint16_t settled) {
  for (int hh = 0; hh < HASH_SIZE; hh++)
    for (line_t *l = g_hash[hh]; l; l = l->next) {
      if (l->ignored) continue;
      for (int i = 0; i < l->nhyp; i++) {
        hyp_t *h = &l->hyp[i];
        act_t *a = &h->act;
        if (!a->on) continue;
        for (int j = 0; j < h->npend; j++) h->pend[j].around &= (uint16_t)~settled;
        if (a->req_fence == 1 && ((settled >> a->t.src) & 1)) a->req_fence = 2;
      }
    }
}

/* The release sweep handles every line still owned by the agent as lost.
 * From its start the agent's egress discards every message not yet offered,
 * so a message still owed to it at the end of the release never comes. */
static void apply_release(uint16_t released) {
  for (int hh = 0; hh < HASH_SIZE; hh++)
    for (line_t *l = g_hash[hh]; l; l = l->next)
      for (int i = 0; i < l->nhyp; i++) {
        hyp_t *h = &l->hyp[i];
        for (int j = h->npool - 1; j >= 0; j--) {
          int k = h->pool[j].kind;
          if ((k == X_DATA_RSP || k == X_ERR_RSP || k == X_PUT_ACK || k == X_FWD_GETS ||
               k == X_FWD_GETM || k == X_INV) && ((released >> h->pool[j].dest) & 1))
            pool_del(h, j);
        }
        h->sharers &= (uint16_t)~released;
        h->gone &= (uint16_t)~released;
        if ((h->state == EYD_DIR_E || h->state == EYD_DIR_M) && ((released >> h->owner) & 1)) {
          h->state = EYD_DIR_V;
          h->dirty = 1;
          h->poison = 1;
        }
        if (h->state == EYD_DIR_S && !h->sharers && !h->gone) h->state = EYD_DIR_V;
      }
}

int eyd_ref_config(int item, int index, uint64_t value) {
  if (g_trace) fprintf(g_trace, "config %d %d %llx\n", item, index, (unsigned long long)value);
  switch (item) {
  case EYD_CFG_SRC_PARTS:
    if (index < 0 || index >= 16) return fail("source %d out of range", index);
    g_parts[index] = (uint8_t)value;
    return 0;
  case EYD_CFG_FENCE: {
    uint16_t next = (uint16_t)value;
    uint16_t added = (uint16_t)(next & ~g_fence);
    uint16_t released = (uint16_t)(g_fence & ~next);
    g_fence = next;
    g_fence_open = (uint16_t)((g_fence_open | added) & next);
    g_fence_window &= (uint16_t)~next;
    if (released) apply_release(released);
    /* a released agent was reset, and its egress may have dropped answers */
    for (int a = 0; a < EYD_NUM_AGENTS; a++)
      if ((released >> a) & 1) {
        memset(g_live[a], 0, sizeof g_live[a]);
        memset(g_req_open[a], 0, sizeof g_req_open[a]);
        memset(g_rsp_owed[a], 0, sizeof g_rsp_owed[a]);
      }
    g_rsp_lossy &= (uint16_t)~released;
    return added ? apply_fence(added) : 0;
  }
  case EYD_CFG_REQ_HEADER:
    if (index < 0 || index >= EYD_NUM_AGENTS) return fail("request port %d out of range", index);
    g_head_seen[index] = 1;
    g_head_line[index] = value >> 6;
    g_head_dup[index] = (uint8_t)live_on_line(index, value >> 6);
    return 0;
  case EYD_CFG_PART_WAYS:
    /* index -1 leaves set occupancy unchecked, for checks that fill no set */
    if (index == -1) {
      g_any_victim = 1;
      return 0;
    }
    if (index < 0 || index >= 8) return fail("partition %d out of range", index);
    /* an operation in flight may still use the old mask, so the smaller one is kept */
    if ((uint16_t)value && __builtin_popcount((uint16_t)value) < __builtin_popcount(g_part_ways[index]))
      g_part_ways[index] = (uint16_t)value;
    return 0;
  case EYD_CFG_FENCE_WINDOW:
    g_fence_window |= (uint16_t)(value & ~(uint64_t)g_fence);
    return 0;
  case EYD_CFG_FENCE_SETTLED:
    g_fence_open &= (uint16_t)~value;
    settle_fence((uint16_t)value);
    return 0;
  case EYD_CFG_RSP_LOSSY:
    g_rsp_lossy |= (uint16_t)value;
    return 0;
  case EYD_CFG_ROGUE:
    g_rogue = (uint16_t)value;
    return 0;
  case EYD_CFG_ACK_TID:
    g_ack_any_tid = value != 0;
    return 0;
  case EYD_CFG_POISON: {
    /* an uncorrectable data error poisons the line when it is next read */
    line_t *l = find_line(value >> 6, 1);
    int present = 0;
    for (int i = 0; i < l->nhyp; i++)
      if (l->hyp[i].state != EYD_DIR_I) {
        l->hyp[i].poison = 1;
        present = 1;
      }
    if (!present && !l->ignored)
      return fail("data error injected into line 0x%010llx, which is not in the LLC",
                  (unsigned long long)value);
    return 0;
  }
  case EYD_CFG_TAG_LOST: {
    int slice = slice_of(value);
    int set = (int)((value >> 6) & (uint64_t)(g_sets - 1));
    recall_t *r = find_recall(slice, set);
    for (int i = 0; !r && i < MAX_RECALLS; i++)
      if (!g_recall[i].used) {
        r = &g_recall[i];
        r->used = 1;
        r->slice = slice;
        r->set = set;
      }
    if (!r || r->nlost >= 16) return fail("model limit: too many unreadable directory entries");
    if (r->started) return fail("directory entry made unreadable during a recall of its set");
    r->lost[r->nlost++] = value >> 6;
    return 0;
  }
  case EYD_CFG_LOSS_CLEAR:
    for (int sl = 0; sl < EYD_NUM_SLICES; sl++)
      for (int st = 0; st < g_sets && st < MAX_SETS; st++)
        if ((index < 0 || index == sl) && ((int64_t)value < 0 || (uint64_t)st == value))
          g_set_loss[sl][st] = 0;
    return 0;
  }
  return fail("unknown configuration item %d", item);
}

/* at the end every request must have been answered exactly once */
int eyd_ref_final(void) {
  if (g_trace) fprintf(g_trace, "final\n");

  /* A fenced agent loses a response only to the egress discard, which needs
   * a stopped agent, or to its release, which clears what it was owed. */
  uint16_t lossy = (uint16_t)(g_fence & g_rsp_lossy);
  for (int a = 0; a < EYD_NUM_AGENTS; a++) {
    if (!((g_fence >> a) & 1) || ((lossy >> a) & 1)) continue;
    for (int t = 0; t < 256; t++)
      if (g_rsp_owed[a][t])
        return fail("fenced agent %d kept taking response beats and never got a response to "
                    "tag 0x%02x, line 0x%010llx", a, t,
                    (unsigned long long)(g_req_line[a][t] << 6));
  }
  for (int hh = 0; hh < HASH_SIZE; hh++)
    for (line_t *l = g_hash[hh]; l; l = l->next) {
      int clean = l->ignored;
      for (int i = 0; i < l->nhyp; i++) {
        const hyp_t *h = &l->hyp[i];
        if (h->act.on || h->npend) continue;
        int open = 0;
        for (int j = 0; j < h->npool; j++) {
          const exp_t *x = &h->pool[j];
          if (x->kind == X_WACK_LINE || (x->kind == X_PUT_ACK && ((g_fence >> x->dest) & 1)))
            continue;
          if ((x->kind == X_DATA_RSP || x->kind == X_ERR_RSP) && ((lossy >> x->dest) & 1))
            continue;
          open = 1;
        }
        if (!open) clean = 1;
      }
      if (!clean) {
        char m[3000];
        describe(m, sizeof m, l);
        return fail("requests or expected messages left at the end; %s", m);
      }
    }
  for (int i = 0; i < MAX_BURSTS; i++)
    if (g_burst[i].used)
      return fail("DMA burst on port %d tag 0x%02x never completed", g_burst[i].port,
                  g_burst[i].tid);
  for (int i = 0; i < MAX_RECALLS; i++)
    if (g_recall[i].used && g_recall[i].waiting)
      return fail("recall of slice %d set %d still waits for Inv-Set acks of agents 0x%03x",
                  g_recall[i].slice, g_recall[i].set, g_recall[i].waiting);
  for (int p = 0; p < EYD_NUM_DMA; p++)
    for (int t = 0; t < 256; t++)
      if (g_dma_err[p][t])
        return fail("refused DMA burst on port %d tag 0x%02x never got its DMA error", p, t);
  return 0;
}

int eyd_ref_dir(uint64_t addr, int *state, int *owner, int *sharers, int *dirty, int *poison) {
  line_t *l = find_line(addr >> 6, 0);
  if (!l) {
    *state = EYD_DIR_I;
    *owner = *sharers = *dirty = *poison = 0;
    return 0;
  }
  const hyp_t *h = &l->hyp[0];
  *state = h->state;
  *owner = h->owner;
  *sharers = h->sharers;
  *dirty = h->dirty;
  *poison = h->poison;
  for (int i = 1; i < l->nhyp; i++)
    if (l->hyp[i].state != h->state || l->hyp[i].sharers != h->sharers ||
        l->hyp[i].owner != h->owner)
      return 1;
  return 0;
}

int eyd_ref_line(uint64_t addr, uint32_t *line) {
  line_t *l = find_line(addr >> 6, 0);
  uint8_t zero[EYD_LINE_BYTES] = {0};
  if (!l) {
    line_words(zero, line);
    return 0;
  }
  const hyp_t *h = &l->hyp[0];
  line_words(h->state == EYD_DIR_I ? l->mem : h->data, line);
  return l->nhyp > 1;
}

/* ==========================================================================
 * Maintenance and directory read
 * ========================================================================== */

static int set_of_line(uint64_t line) {
  return (int)(line & (uint64_t)(g_sets - 1));
}

static int maint_open(const hyp_t *h) {
  for (int j = 0; j < h->npend; j++)
    if (h->pend[j].src == MAINT_SRC) return 1;
  return h->act.on && h->act.t.src == MAINT_SRC;
}

static int aw_open(const hyp_t *h) {
  for (int j = 0; j < h->npool; j++)
    if (h->pool[j].kind == X_AW) return 1;
  return 0;
}

/* maintenance of the line done and its memory write issued */
static int maint_closed(const hyp_t *h, uint32_t id) {
  (void)id;
  return !maint_open(h) && !aw_open(h);
}

/* A command covers the lines the model holds at the time of the write.
 * A line first used later is in I here, where the command has no effect. */
int eyd_ref_maint(int op, uint64_t first, uint64_t last, int all, int slices) {
  if (g_trace)
    fprintf(g_trace, "maint %d %llx %llx %d %d\n", op, (unsigned long long)first,
            (unsigned long long)last, all, slices);
  g_maint_slices |= slices;
  for (int hh = 0; hh < HASH_SIZE; hh++)
    for (line_t *l = g_hash[hh]; l; l = l->next) {
      if (l->ignored || !((slices >> slice_of(l->line << 6)) & 1)) continue;
      if (!all && (l->line < first || l->line > last)) continue;
      txn_t t;
      memset(&t, 0, sizeof t);
      t.kind = op ? K_INVAL : K_FLUSH;
      t.src = MAINT_SRC;
      t.order = MAINT_ORDER;
      t.id = g_next_id++;
      if (add_pending(l, &t)) return 1;
    }
  return 0;
}

/* At MAINT_STATUS.DONE every covered line has finished its operation, and
 * the write of a flushed dirty line has been issued. */
int eyd_ref_maint_done(void) {
  if (g_trace) fprintf(g_trace, "maint_done\n");
  g_maint_slices = 0;
  for (int hh = 0; hh < HASH_SIZE; hh++)
    for (line_t *l = g_hash[hh]; l; l = l->next) {
      int open = 0;
      for (int i = 0; i < l->nhyp && !open; i++) open = maint_open(&l->hyp[i]);
      if (l->ignored || !open) continue;
      hset_t out = {0};
      long before = g_overflow;
      for (int i = 0; i < l->nhyp; i++) {
        hset_t all = {0};
        if (l->hyp[i].act.on) {
          hyp_t only = l->hyp[i];
          hset_put(&all, &only, 1);
        } else {
          closure(&l->hyp[i], l, 0, &all, maint_closed, 0, NULL);
        }
        for (int si = 0; si < all.n; si++)
          if (maint_closed(&all.v[si], 0)) hset_add(&out, &all.v[si]);
        hset_free(&all);
      }
      if (overflow_check(before, l, "MAINT_STATUS.DONE")) {
        hset_free(&out);
        return 1;
      }
      if (!out.n) {
        char m[3000];
        describe(m, sizeof m, l);
        hset_free(&out);
        return fail("maintenance of line 0x%010llx not complete at MAINT_STATUS.DONE; %s",
                    (unsigned long long)(l->line << 6), m);
      }
      hset_take(&out, l);
    }
  return 0;
}

/* k-th line of one slice and set that some hypothesis holds, -1 past the end */
long long eyd_ref_set_line(int slice, int set, int k) {
  for (int hh = 0; hh < HASH_SIZE; hh++)
    for (line_t *l = g_hash[hh]; l; l = l->next) {
      if (l->ignored || slice_of(l->line << 6) != slice || set_of_line(l->line) != set) continue;
      int held = 0;
      for (int i = 0; i < l->nhyp; i++) held |= l->hyp[i].state != EYD_DIR_I;
      if (held && k-- == 0) return (long long)l->line;
    }
  return -1;
}

/* Is one way seen by a directory read, or the absence of the line from its
 * set, explained by some hypothesis? A clean V line may have left silently. */
int eyd_ref_dir_check(uint64_t addr, int present, int state, int owner, int sharers, int dirty,
                      int poison) {
  if (g_trace)
    fprintf(g_trace, "dir_check %llx %d %d %d %d %d %d\n", (unsigned long long)addr, present, state,
            owner, sharers, dirty, poison);
  line_t *l = find_line(addr >> 6, 0);
  if (!l) {
    if (!present) return 0;
    return fail("directory holds line 0x%010llx in state %d, the model never saw it",
                (unsigned long long)addr, state);
  }
  if (l->ignored) return 0;
  for (int i = 0; i < l->nhyp; i++) {
    const hyp_t *h = &l->hyp[i];
    if (h->act.on) continue;
    if (!present) {
      if (h->state == EYD_DIR_I || (h->state == EYD_DIR_V && !h->dirty)) return 0;
      continue;
    }
    if (h->state != state || h->dirty != dirty || h->poison != poison) continue;
    if (h->sharers != sharers && (h->sharers | h->gone) != sharers) continue;
    if ((state == EYD_DIR_E || state == EYD_DIR_M) && h->owner != owner) continue;
    return 0;
  }
  char m[3000];
  describe(m, sizeof m, l);
  if (!present)
    return fail("directory lacks line 0x%010llx; %s", (unsigned long long)addr, m);
  return fail("directory holds line 0x%010llx as state %d owner %d sharers 0x%03x dirty %d "
              "poison %d; %s",
              (unsigned long long)addr, state, owner, sharers, dirty, poison, m);
}

long eyd_ref_rogue_dropped(void) {
  return g_rogue_dropped;
}

long eyd_ref_duplicates(void) {
  return g_duplicates;
}

int eyd_ref_hypotheses(uint64_t addr) {
  line_t *l = find_line(addr >> 6, 0);
  return l ? l->nhyp : 1;
}

const char *eyd_ref_error(void) {
  return g_err;
}

/* dropped counts the orders lost at a limit, and every call that lost one has failed */
void eyd_ref_stats(long *requests, long *checks, long *max_hyps, long *dropped) {
  *requests = g_requests;
  *checks = g_checks;
  *max_hyps = g_max_hyp;
  *dropped = g_overflow;
}
