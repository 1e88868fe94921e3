/* Host home agent model */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "au_dpi.h"

#define CQID_SPACE 4096
#define UQID_SPACE 4096
#define FIFO_DEPTH 8192
#define RECENT_LINES 256
#define PEER_LOG_DEPTH 65536
#define PEER_MAX_INFLIGHT 8
#define PEER_AVOID_LINES 64

enum dev_state { DEV_I = 0, DEV_S = 1, DEV_OWNED = 2 };
enum txn_kind { TXN_DEVICE = 0, TXN_PEER = 1 };
enum peer_op { PEER_READ = 0, PEER_WRITE = 1 };
enum random_loss { LOSS_NONE = 0, LOSS_DIRTY = 1, LOSS_CLEAN = 2 };

struct txn;

struct line_state {
  uint64_t addr;
  int has_data;
  int poisoned;
  uint64_t words[AU_LINE_WORDS];
  int dev;
  int peer_shared;
  int peer_shared_random;
  int snooped_out;
  int snooped_fwd;
  int dev_dirty;
  int evict_owed;
  int evicts_sent;
  int last_evict_sent;
  struct txn *head;
  struct txn *tail;

  /* pending injections */
  int inject_go_err;
  int inject_poison;
  int inject_pull_drop;
  int inject_snoop;
  unsigned inject_delay;
  int inject_go_mismatch;
  int inject_data_lead;

  /* request held back from the line order until released */
  int hold_opcode;
  struct txn *parked;

  /* what the random second agent changed on the line */
  int random_took;
  int random_shared;
  int random_loss;
  long long random_takes;
  long long random_downgrades;
  long long dirty_lost;
  long long clean_lost;
  long long clean_substituted;
};

struct txn {
  int kind;
  int opcode;
  int cqid;
  uint64_t line;
  struct line_state *ls;
  uint64_t arrive;
  int active;

  /* injections taken by this request */
  int go_err;
  int pull_drop;
  unsigned extra_delay;
  int go_mismatch;
  int data_lead;

  /* answer to a device request */
  int go_op;
  int go_state;
  int go_uqid;
  int want_data;
  int want_pull;
  int pull_bogus_expected;
  int pull_clean_check;
  int pull_writes;
  uint64_t go_time;
  uint64_t data_time;
  uint64_t go_sent_at;
  uint64_t data_sent_at;
  int go_queued;
  int go_sent;
  int data_queued;
  int data_sent;
  int pull_got;
  int poison_fill;
  int released;
  int fill_captured;
  int fill_poison;
  uint64_t fill_words[AU_LINE_WORDS];

  /* snoop of a second-agent transaction */
  int peer_op;
  int random;
  int snp_op;
  int snp_uqid;
  int snp_needed;
  int snp_forced;
  int snp_dev_before;
  uint64_t snp_time;
  int snp_queued;
  int snp_sent;
  int rsp_got;
  int rsp_op;
  int snp_data_got;
  int snp_data_poison;
  int snp_data_bogus;
  uint64_t snp_sent_at;
  uint64_t snp_words[AU_LINE_WORDS];

  struct txn *line_next;
  struct txn *all_prev;
  struct txn *all_next;
};

struct fifo {
  struct txn *slot[FIFO_DEPTH];
  unsigned head;
  unsigned count;
};

struct peer_log_entry {
  uint64_t line;
  uint64_t cycle;
  uint64_t words[AU_LINE_WORDS];
};

struct observe_entry {
  uint64_t line;
  uint64_t start;
  uint64_t end;
  int has_data;
  int poison;
  uint64_t words[AU_LINE_WORDS];
};

struct knobs {
  long long rtt;
  long long jitter;
  long long go_order;
  long long grant_s_pct;
  long long go_m_pct;
  long long peer;
  long long peer_rate;
  long long peer_write_pct;
  long long peer_cur_pct;
  long long snoop_delay;
  long long verbose;
  long long snoop_any_pct;
  long long go_release_pct;
};

struct counters {
  unsigned long long d2h_req;
  unsigned long long by_opcode[16];
  unsigned long long go;
  unsigned long long go_err;
  unsigned long long go_pull;
  unsigned long long go_pull_drop;
  unsigned long long h2d_data;
  unsigned long long snoop;
  unsigned long long snoop_rsp;
  unsigned long long snoop_data;
  unsigned long long pull_data;
  unsigned long long bogus_data;
  unsigned long long poison_data;
  unsigned long long peer_read;
  unsigned long long peer_write;
  unsigned long long latency_sum;
  unsigned long long latency_count;
  unsigned long long by_response[8];
  unsigned long long snoop_unneeded;
  unsigned long long go_released;
  unsigned long long peer_took;
  unsigned long long peer_downgraded;
  unsigned long long peer_d2h_req;
  unsigned long long peer_by_opcode[16];
};

static struct knobs knob = {180, 24, 0, 0, 50, 0, 20, 50, 25, 8, 0, 0, 0};

/* Device-memory side of the host (au_dm.c), absent from the host self-test */
extern void au_dm_d2h_req(int opcode, int cqid, unsigned long long line) __attribute__((weak));
extern void au_dm_pull_data(int uqid, int bogus, int poison, const uint64_t *words)
    __attribute__((weak));
extern int au_dm_h2d_rsp_pop(int *opcode, int *state, int *cqid, int *uqid)
    __attribute__((weak));
extern int au_dm_h2d_data_pop(int *cqid, int *poison, svBitVecVal *data) __attribute__((weak));
extern int au_dm_outstanding(void) __attribute__((weak));

static struct {
  uint64_t now;
  uint64_t rng;
  int errors;

  /* line table */
  struct line_state **table;
  size_t table_size;
  size_t table_used;

  /* transactions */
  struct txn *all;
  struct txn *cqid_owner[CQID_SPACE];
  struct txn *data_owner[CQID_SPACE];
  struct txn *uqid_owner[UQID_SPACE];
  unsigned uqid_next;
  int device_txns;
  int peer_txns;
  int peer_snooping;

  struct fifo rsp_fifo;
  struct fifo data_fifo;
  struct fifo req_fifo;

  /* second agent */
  uint64_t peer_base;
  uint64_t peer_lines;
  uint64_t recent[RECENT_LINES];
  unsigned recent_count;
  unsigned recent_next;
  uint64_t dm_base;
  uint64_t dm_lines;
  uint64_t avoid[PEER_AVOID_LINES];
  unsigned avoid_count;
  struct peer_log_entry *peer_log;
  unsigned peer_log_head;
  unsigned peer_log_count;
  struct observe_entry *observe_log;
  unsigned observe_head;
  unsigned observe_count;
  int sent_hooks;

  struct counters count;
} host;

/* ------------------------------------------------------------------------ */

static void host_error(const char *format, ...) {
  va_list args;
  host.errors++;
  printf("au_host: ERROR at cycle %llu: ", (unsigned long long)host.now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static void host_trace(const char *format, ...) {
  va_list args;
  if (!knob.verbose) {
    return;
  }
  printf("au_host: %llu: ", (unsigned long long)host.now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static uint64_t rng_next(void) {
  host.rng += 0x9E3779B97F4A7C15ull;
  return au_splitmix64(host.rng);
}

/* Uniform draw in [0, bound) */
static uint64_t rng_below(uint64_t bound) {
  if (bound == 0) {
    return 0;
  }
  return rng_next() % bound;
}

static int rng_pct(long long pct) { return (long long)rng_below(100) < pct; }

static const char *d2h_name(int opcode) {
  static const char *names[] = {"?",           "RdCurr",     "RdShared",
                                "RdOwn",       "RdOwnNoData", "ItoMWr",
                                "CleanEvict",  "CleanEvictNoData",
                                "DirtyEvict"};
  if (opcode >= 1 && opcode <= 8) {
    return names[opcode];
  }
  return "malformed";
}

static const char *rsp_name(int opcode) {
  static const char *names[] = {"RspIHitI",  "RspVHitV", "RspIHitSE",
                                "RspSHitSE", "RspSFwdM", "RspIFwdM",
                                "RspVFwdV"};
  if (opcode >= 0 && opcode <= 6) {
    return names[opcode];
  }
  return "malformed";
}

static const char *snp_name(int opcode) {
  static const char *names[] = {"SnpData", "SnpInv", "SnpCur"};
  if (opcode >= 0 && opcode <= 2) {
    return names[opcode];
  }
  return "malformed";
}

/* ------------------------------------------------------------------------
 * Line table
 * ------------------------------------------------------------------------ */

static size_t line_hash(uint64_t addr, size_t size) {
  return (size_t)(au_splitmix64(addr) & (size - 1));
}

static void table_grow(void) {
  size_t old_size = host.table_size;
  struct line_state **old = host.table;
  size_t new_size = old_size ? old_size * 2 : 4096;
  host.table = (struct line_state **)calloc(new_size, sizeof(*host.table));
  host.table_size = new_size;
  for (size_t i = 0; i < old_size; i++) {
    if (old[i]) {
      size_t j = line_hash(old[i]->addr, new_size);
      while (host.table[j]) {
        j = (j + 1) & (new_size - 1);
      }
      host.table[j] = old[i];
    }
  }
  free(old);
}

static struct line_state *line_find(uint64_t addr, int create) {
  if (host.table_size == 0) {
    if (!create) {
      return NULL;
    }
    table_grow();
  }
  size_t j = line_hash(addr, host.table_size);
  while (host.table[j]) {
    if (host.table[j]->addr == addr) {
      return host.table[j];
    }
    j = (j + 1) & (host.table_size - 1);
  }
  if (!create) {
    return NULL;
  }
  if (2 * (host.table_used + 1) > host.table_size) {
    table_grow();
    return line_find(addr, create);
  }
  struct line_state *ls = (struct line_state *)calloc(1, sizeof(*ls));
  ls->addr = addr;
  host.table[j] = ls;
  host.table_used++;
  return ls;
}

static void line_read(uint64_t addr, uint64_t *words) {
  struct line_state *ls = line_find(addr, 0);
  for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
    words[i] = (ls && ls->has_data) ? ls->words[i] : au_mem_init_word(addr, i);
  }
}

static void line_write(struct line_state *ls, const uint64_t *words, int poison) {
  memcpy(ls->words, words, sizeof(ls->words));
  ls->has_data = 1;
  ls->poisoned = poison;
}

static int in_dm_window(uint64_t line) {
  return host.dm_lines && line >= host.dm_base && line - host.dm_base < host.dm_lines;
}

/* ------------------------------------------------------------------------
 * Queues and tags
 * ------------------------------------------------------------------------ */

static void fifo_push(struct fifo *f, struct txn *t) {
  if (f->count == FIFO_DEPTH) {
    host_error("internal: host queue overflow");
    return;
  }
  f->slot[(f->head + f->count) % FIFO_DEPTH] = t;
  f->count++;
}

static struct txn *fifo_pop(struct fifo *f) {
  if (f->count == 0) {
    return NULL;
  }
  struct txn *t = f->slot[f->head];
  f->head = (f->head + 1) % FIFO_DEPTH;
  f->count--;
  return t;
}

/* Owner of the UQIDs that the device-memory side holds */
static struct txn dm_uqid_owner;

static int uqid_alloc(struct txn *t);

int au_host_uqid_take(void) { return uqid_alloc(&dm_uqid_owner); }

void au_host_uqid_give(int uqid) {
  if (uqid >= 0 && uqid < UQID_SPACE && host.uqid_owner[uqid] == &dm_uqid_owner) {
    host.uqid_owner[uqid] = NULL;
  }
}

static int uqid_alloc(struct txn *t) {
  for (unsigned n = 0; n < UQID_SPACE; n++) {
    unsigned u = (host.uqid_next + n) % UQID_SPACE;
    if (!host.uqid_owner[u]) {
      host.uqid_owner[u] = t;
      host.uqid_next = (u + 1) % UQID_SPACE;
      return (int)u;
    }
  }
  host_error("internal: no free UQID");
  return 0;
}

/*
 * Draw one latency. The round trip is counted to the later of GO and data,
 * so the mean maximum of two draws (a third of the spread) is taken off the
 * centre.
 */
static uint64_t draw_latency(void) {
  long long base = knob.rtt - knob.jitter / 3;
  long long spread = knob.jitter;
  long long value = base;
  if (spread > 0) {
    value += (long long)rng_below((uint64_t)(2 * spread + 1)) - spread;
  }
  return value < 1 ? 1 : (uint64_t)value;
}

/* ------------------------------------------------------------------------
 * Transaction life cycle
 * ------------------------------------------------------------------------ */

static struct txn *txn_new(int kind, uint64_t line) {
  struct txn *t = (struct txn *)calloc(1, sizeof(*t));
  t->kind = kind;
  t->line = line;
  t->ls = line_find(line, 1);
  t->arrive = host.now;
  t->cqid = -1;
  t->go_uqid = -1;
  t->snp_uqid = -1;
  t->all_next = host.all;
  if (host.all) {
    host.all->all_prev = t;
  }
  host.all = t;
  if (kind == TXN_DEVICE) {
    host.device_txns++;
  } else {
    host.peer_txns++;
  }
  return t;
}

static void activate(struct txn *t);

static void line_append(struct txn *t) {
  struct line_state *ls = t->ls;
  if (ls->tail) {
    ls->tail->line_next = t;
    ls->tail = t;
  } else {
    ls->head = t;
    ls->tail = t;
    activate(t);
  }
}

/* Let the next transaction of the line start */
static void line_release(struct txn *t) {
  struct line_state *ls = t->ls;
  if (t->released) {
    return;
  }
  t->released = 1;
  if (ls->head != t) {
    host_error("internal: releasing a transaction that is not first on its line");
    return;
  }
  ls->head = t->line_next;
  if (!ls->head) {
    ls->tail = NULL;
  } else {
    activate(ls->head);
  }
}

static void txn_finish(struct txn *t) {
  line_release(t);
  if (t->all_prev) {
    t->all_prev->all_next = t->all_next;
  } else {
    host.all = t->all_next;
  }
  if (t->all_next) {
    t->all_next->all_prev = t->all_prev;
  }
  if (t->kind == TXN_DEVICE) {
    host.device_txns--;
    if (t->want_data && t->cqid >= 0 && host.data_owner[t->cqid] == t) {
      host.data_owner[t->cqid] = NULL;
    }
  } else {
    host.peer_txns--;
    if (t->snp_sent) {
      host.peer_snooping--;
    }
  }
  free(t);
}


static void device_try_finish(struct txn *t) {
  if (!t->go_sent || (t->want_data && !t->data_sent) || (t->want_pull && !t->pull_got)) {
    return;
  }
  if (t->want_data) {
    uint64_t last = t->go_sent_at > t->data_sent_at ? t->go_sent_at : t->data_sent_at;
    host.count.latency_sum += last - t->arrive;
    host.count.latency_count++;
  }
  txn_finish(t);
}

static int is_evict(int opcode) {
  return opcode == AU_D2H_CLEAN_EVICT || opcode == AU_D2H_CLEAN_EVICT_NO_DATA ||
         opcode == AU_D2H_DIRTY_EVICT;
}

/* Check an eviction against the directory; returns 1 when the device held the line */
static int evict_check(struct txn *t) {
  struct line_state *ls = t->ls;
  if (ls->dev == DEV_I) {
    if (!ls->snooped_out) {
      host_error("%s of line 0x%llx, which the device does not hold", d2h_name(t->opcode),
                 (unsigned long long)t->line);
    }
    return 0;
  }
  if (ls->dev == DEV_S && t->opcode != AU_D2H_CLEAN_EVICT_NO_DATA) {
    host_error("%s of line 0x%llx, which the device holds in S", d2h_name(t->opcode),
               (unsigned long long)t->line);
  }
  return 1;
}

/*
 * Account for what a random transaction of the second agent did to the
 * device's copy, so that directed tests can tell the messages it caused from
 * their own. The first request for a line after a random snoop took it is a
 * refetch, and an upgrade of a line that is in S only because of the random
 * agent is counted the same way. An eviction after the take was queued
 * before the snoop, so the eviction that the take seemed to forfeit is sent
 * after all.
 */
static void random_attribute(struct txn *t) {
  struct line_state *ls = t->ls;
  int caused = 0;
  if (is_evict(t->opcode)) {
    /* an E line left in S by the random agent leaves without data */
    if (t->opcode == AU_D2H_CLEAN_EVICT_NO_DATA && ls->random_shared) {
      host.count.peer_by_opcode[t->opcode]++;
      ls->clean_substituted++;
      ls->random_shared = 0;
    }
    if (ls->dev == DEV_I && ls->random_took) {
      if (ls->random_loss == LOSS_DIRTY && t->opcode == AU_D2H_DIRTY_EVICT) {
        ls->dirty_lost--;
        ls->random_loss = LOSS_NONE;
      } else if (ls->random_loss == LOSS_CLEAN && t->opcode != AU_D2H_DIRTY_EVICT) {
        ls->clean_lost--;
        ls->random_loss = LOSS_NONE;
      }
    }
    return;
  }
  if (ls->random_took) {
    caused = 1;
  } else if (ls->random_shared && ls->dev == DEV_S &&
             (t->opcode == AU_D2H_RD_OWN || t->opcode == AU_D2H_RD_OWN_NO_DATA)) {
    caused = 1;
  }
  if (caused) {
    host.count.peer_d2h_req++;
    host.count.peer_by_opcode[t->opcode]++;
  }
  ls->random_took = 0;
  ls->random_shared = 0;
  ls->random_loss = LOSS_NONE;
}

/* Record the directory change of a snoop response of the random second agent */
static void random_response(struct line_state *ls, int opcode) {
  int taken = opcode == AU_RSP_I_HIT_I || opcode == AU_RSP_I_HIT_SE || opcode == AU_RSP_I_FWD_M;
  /* A snoop answered by an eviction already sent takes nothing that the line would keep */
  if (ls->dev == DEV_I || ls->evicts_sent > 0) {
    return;
  }
  if (taken) {
    ls->random_took = 1;
    ls->random_shared = 0;
    ls->random_takes++;
    host.count.peer_took++;
    ls->random_loss = LOSS_NONE;
    if (opcode == AU_RSP_I_FWD_M) {
      ls->dirty_lost++;
      ls->random_loss = LOSS_DIRTY;
    } else if (opcode == AU_RSP_I_HIT_SE) {
      ls->clean_lost++;
      ls->random_loss = LOSS_CLEAN;
    }
  } else if ((opcode == AU_RSP_S_HIT_SE || opcode == AU_RSP_S_FWD_M) && ls->dev == DEV_OWNED) {
    ls->random_shared = 1;
    ls->random_downgrades++;
    host.count.peer_downgraded++;
    /* a dirty line left in S is evicted clean later */
    if (opcode == AU_RSP_S_FWD_M) {
      ls->dirty_lost++;
      ls->clean_lost--;
    }
  }
}

static void device_activate(struct txn *t) {
  struct line_state *ls = t->ls;
  uint64_t go_latency = draw_latency();
  uint64_t data_latency = draw_latency();
  int held;

  /* order GO and data as the knob asks */
  if ((knob.go_order == 1 && go_latency > data_latency) ||
      (knob.go_order == 2 && go_latency < data_latency)) {
    uint64_t swap = go_latency;
    go_latency = data_latency;
    data_latency = swap;
  }
  t->go_time = host.now + go_latency + t->extra_delay;
  t->data_time = host.now + data_latency + t->extra_delay;
  t->go_op = AU_H2D_GO;
  t->go_state = AU_STATE_I;
  if (is_evict(t->opcode) && ls->evicts_sent > 0) {
    ls->evicts_sent--;
  }
  random_attribute(t);

  if (t->go_err) {
    t->go_op = AU_H2D_GO_ERR;
    return;
  }

  switch (t->opcode) {
    case AU_D2H_RD_CURR:
      t->want_data = 1;
      break;

    case AU_D2H_RD_SHARED:
      t->want_data = 1;
      if (ls->peer_shared || rng_pct(knob.grant_s_pct)) {
        t->go_state = AU_STATE_S;
        ls->dev = DEV_S;
        /* S only because a random read of the second agent shares the line. No grant is
         * drawn for the case, so the agent's choices stay those of earlier runs. */
        if (ls->peer_shared_random && knob.grant_s_pct == 0) {
          ls->random_shared = 1;
        }
      } else {
        t->go_state = AU_STATE_E;
        ls->dev = DEV_OWNED;
      }
      ls->dev_dirty = 0;
      ls->snooped_out = 0;
      ls->snooped_fwd = 0;
      break;

    case AU_D2H_RD_OWN:
      t->want_data = 1;
      t->go_state = rng_pct(knob.go_m_pct) ? AU_STATE_M : AU_STATE_E;
      ls->dev = DEV_OWNED;
      ls->dev_dirty = 1;
      ls->peer_shared = 0;
      ls->peer_shared_random = 0;
      ls->snooped_out = 0;
      ls->snooped_fwd = 0;
      break;

    case AU_D2H_RD_OWN_NO_DATA:
      t->go_state = AU_STATE_E;
      ls->dev = DEV_OWNED;
      ls->dev_dirty = 1;
      ls->peer_shared = 0;
      ls->peer_shared_random = 0;
      ls->snooped_out = 0;
      ls->snooped_fwd = 0;
      break;

    case AU_D2H_ITOM_WR:
      t->go_op = AU_H2D_GO_WRITE_PULL;
      t->want_pull = 1;
      t->pull_writes = 1;
      ls->peer_shared = 0;
      ls->peer_shared_random = 0;
      ls->dev = DEV_I;
      ls->snooped_out = 0;
      ls->snooped_fwd = 0;
      break;

    case AU_D2H_CLEAN_EVICT_NO_DATA:
      evict_check(t);
      ls->dev = DEV_I;
      ls->snooped_out = 0;
      ls->snooped_fwd = 0;
      break;

    case AU_D2H_CLEAN_EVICT:
    case AU_D2H_DIRTY_EVICT:
      held = evict_check(t);
      if (t->pull_drop) {
        t->go_op = AU_H2D_GO_WRITE_PULL_DROP;
      } else {
        t->go_op = AU_H2D_GO_WRITE_PULL;
        t->want_pull = 1;
        t->pull_bogus_expected = !held && ls->snooped_fwd;
        t->pull_writes = held && t->opcode == AU_D2H_DIRTY_EVICT;
        t->pull_clean_check = held && t->opcode == AU_D2H_CLEAN_EVICT;
      }
      ls->dev = DEV_I;
      ls->snooped_out = 0;
      ls->snooped_fwd = 0;
      break;

    default:
      break;
  }

  /* A GO whose state does not fit the read, with the data sent data_lead
   * cycles before it (after it when negative). The device keeps nothing. */
  if (t->go_mismatch && t->want_data) {
    uint64_t earliest = host.now + 1;
    switch (t->opcode) {
      case AU_D2H_RD_SHARED:
        t->go_state = AU_STATE_M;
        break;
      case AU_D2H_RD_CURR:
        t->go_state = AU_STATE_E;
        break;
      default:
        t->go_state = AU_STATE_S;
        break;
    }
    ls->dev = DEV_I;
    ls->dev_dirty = 0;
    if (t->go_time < earliest + 4) t->go_time = earliest + 4;
    t->data_time = (uint64_t)((int64_t)t->go_time - t->data_lead);
  }

  if (t->go_op == AU_H2D_GO_WRITE_PULL) {
    t->go_uqid = uqid_alloc(t);
  }
  if (t->want_data) {
    host.data_owner[t->cqid] = t;
    if (ls->inject_poison) {
      ls->inject_poison = 0;
      t->poison_fill = 1;
    }
  }
}

static void peer_activate(struct txn *t) {
  struct line_state *ls = t->ls;
  t->snp_dev_before = ls->dev;
  if (t->snp_forced) {
    t->snp_needed = 1;
  } else if (t->peer_op == PEER_WRITE || t->snp_op == AU_SNP_DATA) {
    t->snp_needed = ls->dev != DEV_I;
  } else {
    t->snp_needed = ls->dev == DEV_OWNED;
  }
  if (!t->snp_needed && rng_pct(knob.snoop_any_pct)) {
    /* an imprecise snoop filter snoops a line the device may not hold */
    t->snp_needed = 1;
    host.count.snoop_unneeded++;
  }
  t->snp_time = host.now + 1 + rng_below((uint64_t)(knob.snoop_delay > 0 ? knob.snoop_delay + 1 : 1));
  if (t->snp_needed) {
    t->snp_uqid = uqid_alloc(t);
  }
}

static void activate(struct txn *t) {
  t->active = 1;
  if (t->kind == TXN_DEVICE) {
    device_activate(t);
  } else {
    peer_activate(t);
  }
}

static void peer_log_push(uint64_t line, const uint64_t *words) {
  struct peer_log_entry *entry;
  if (!host.peer_log) {
    host.peer_log = (struct peer_log_entry *)calloc(PEER_LOG_DEPTH, sizeof(*host.peer_log));
  }
  if (host.peer_log_count == PEER_LOG_DEPTH) {
    host_error("internal: peer write log overflow, pop it with au_host_peer_log_pop");
    return;
  }
  entry = &host.peer_log[(host.peer_log_head + host.peer_log_count) % PEER_LOG_DEPTH];
  entry->line = line;
  entry->cycle = host.now;
  memcpy(entry->words, words, sizeof(entry->words));
  host.peer_log_count++;
}

static int rsp_forwards(int rsp_op);

static void observe_push(struct txn *t, int has_data, int poison, const uint64_t *words) {
  struct observe_entry *entry;
  if (!host.observe_log) {
    host.observe_log = (struct observe_entry *)calloc(PEER_LOG_DEPTH, sizeof(*host.observe_log));
  }
  if (host.observe_count == PEER_LOG_DEPTH) {
    host_error("internal: observation log overflow, pop it with au_host_observe_pop");
    return;
  }
  entry = &host.observe_log[(host.observe_head + host.observe_count) % PEER_LOG_DEPTH];
  entry->line = t->line;
  entry->start = t->snp_sent ? t->snp_sent_at : host.now;
  entry->end = host.now;
  entry->has_data = has_data;
  entry->poison = poison;
  memcpy(entry->words, words, sizeof(entry->words));
  host.observe_count++;
}

static void peer_complete(struct txn *t) {
  struct line_state *ls = t->ls;
  int forwarded = t->snp_needed && t->snp_data_got && rsp_forwards(t->rsp_op);

  /* store forwarded dirty data */
  if (t->snp_needed && t->snp_data_got &&
      (t->rsp_op == AU_RSP_S_FWD_M || t->rsp_op == AU_RSP_I_FWD_M)) {
    line_write(ls, t->snp_words, t->snp_data_poison);
  }

  /* log what the second agent saw, for the reference model */
  if (t->peer_op == PEER_READ && !forwarded) {
    uint64_t image[AU_LINE_WORDS];
    line_read(t->line, image);
    observe_push(t, 1, ls->has_data && ls->poisoned, image);
  } else if (forwarded) {
    observe_push(t, 1, t->snp_data_poison, t->snp_words);
  } else if (t->snp_sent) {
    observe_push(t, 0, 0, t->snp_words);
  }
  if (t->snp_uqid >= 0) {
    host.uqid_owner[t->snp_uqid] = NULL;
  }

  /* perform the second agent's access */
  if (t->peer_op == PEER_WRITE) {
    uint64_t words[AU_LINE_WORDS];
    for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
      words[i] = rng_next();
    }
    line_write(ls, words, 0);
    ls->peer_shared = 0;
    ls->peer_shared_random = 0;
    peer_log_push(t->line, words);
    host.count.peer_write++;
    host_trace("peer write line 0x%llx", (unsigned long long)t->line);
  } else {
    if (t->snp_op == AU_SNP_DATA) {
      if (!ls->peer_shared) {
        ls->peer_shared_random = t->random;
      } else if (!t->random) {
        ls->peer_shared_random = 0;
      }
      ls->peer_shared = 1;
    }
    host.count.peer_read++;
    host_trace("peer read line 0x%llx", (unsigned long long)t->line);
  }
  txn_finish(t);
}

static struct txn *peer_start(uint64_t line, int peer_op, int snp_op, int forced) {
  struct txn *t = txn_new(TXN_PEER, line);
  t->peer_op = peer_op;
  t->snp_op = snp_op;
  t->snp_forced = forced;
  line_append(t);
  return t;
}

/* ------------------------------------------------------------------------
 * Setup
 * ------------------------------------------------------------------------ */

static void drop_transactions(void) {
  struct txn *t = host.all;
  while (t) {
    struct txn *next = t->all_next;
    t->ls->head = NULL;
    t->ls->tail = NULL;
    t->ls->parked = NULL;
    free(t);
    t = next;
  }
  host.all = NULL;
  memset(host.cqid_owner, 0, sizeof(host.cqid_owner));
  memset(host.data_owner, 0, sizeof(host.data_owner));
  memset(host.uqid_owner, 0, sizeof(host.uqid_owner));
  host.device_txns = 0;
  host.peer_txns = 0;
  host.peer_snooping = 0;
  host.rsp_fifo.count = 0;
  host.data_fifo.count = 0;
  host.req_fifo.count = 0;
}

void au_host_init(unsigned int seed, unsigned int rtt_mean) {
  drop_transactions();
  for (size_t i = 0; i < host.table_size; i++) {
    free(host.table[i]);
  }
  free(host.table);
  host.table = NULL;
  host.table_size = 0;
  host.table_used = 0;
  free(host.peer_log);
  host.peer_log = NULL;
  host.peer_log_head = 0;
  host.peer_log_count = 0;
  free(host.observe_log);
  host.observe_log = NULL;
  host.observe_head = 0;
  host.observe_count = 0;
  host.sent_hooks = 0;
  memset(&host.count, 0, sizeof(host.count));
  host.recent_count = 0;
  host.recent_next = 0;
  host.avoid_count = 0;
  host.now = 0;
  host.errors = 0;
  host.uqid_next = 0;
  host.rng = au_splitmix64(0xA0C5u ^ ((uint64_t)seed << 20));
  if (rtt_mean) {
    knob.rtt = rtt_mean;
  }
}

int au_host_knob(const char *name, long long value) {
  static const struct {
    const char *name;
    long long *field;
  } table[] = {{"rtt", &knob.rtt},
               {"jitter", &knob.jitter},
               {"go_order", &knob.go_order},
               {"grant_s_pct", &knob.grant_s_pct},
               {"go_m_pct", &knob.go_m_pct},
               {"peer", &knob.peer},
               {"peer_rate", &knob.peer_rate},
               {"peer_write_pct", &knob.peer_write_pct},
               {"peer_cur_pct", &knob.peer_cur_pct},
               {"snoop_delay", &knob.snoop_delay},
               {"snoop_any_pct", &knob.snoop_any_pct},
               {"go_release_pct", &knob.go_release_pct},
               {"verbose", &knob.verbose}};
  for (size_t i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    if (strcmp(name, table[i].name) == 0) {
      *table[i].field = value;
      return 0;
    }
  }
  host_error("unknown knob %s", name);
  return -1;
}

void au_host_reset(void) {
  drop_transactions();
  for (size_t i = 0; i < host.table_size; i++) {
    struct line_state *ls = host.table[i];
    if (ls) {
      ls->dev = DEV_I;
      ls->snooped_out = 0;
      ls->snooped_fwd = 0;
      ls->dev_dirty = 0;
      ls->evict_owed = 0;
      ls->evicts_sent = 0;
      ls->inject_go_err = 0;
      ls->inject_poison = 0;
      ls->inject_pull_drop = 0;
      ls->inject_snoop = 0;
      ls->inject_delay = 0;
      ls->inject_go_mismatch = 0;
      ls->hold_opcode = 0;
      ls->random_took = 0;
      ls->random_shared = 0;
      ls->random_loss = LOSS_NONE;
    }
  }
}

void au_host_peer_range(unsigned long long base_line, unsigned long long lines) {
  host.peer_base = base_line;
  host.peer_lines = lines;
}

void au_host_dm_window(unsigned long long base_line, unsigned long long lines) {
  host.dm_base = base_line;
  host.dm_lines = lines;
}

/* ------------------------------------------------------------------------
 * Status and memory image
 * ------------------------------------------------------------------------ */

void au_host_line_words(uint64_t line_addr, uint64_t *words) { line_read(line_addr, words); }

void au_host_read_line(unsigned long long line_addr, svBitVecVal *data) {
  uint64_t words[AU_LINE_WORDS];
  line_read(line_addr, words);
  au_words_to_vec(words, data);
}

void au_host_write_line(unsigned long long line_addr, const svBitVecVal *data) {
  uint64_t words[AU_LINE_WORDS];
  au_vec_to_words(data, words);
  line_write(line_find(line_addr, 1), words, 0);
}

int au_host_line_poisoned(unsigned long long line_addr) {
  struct line_state *ls = line_find(line_addr, 0);
  return ls && ls->has_data && ls->poisoned;
}

int au_host_device_holds(unsigned long long line_addr) {
  struct line_state *ls = line_find(line_addr, 0);
  return ls && ls->dev != DEV_I && ls->evicts_sent == 0;
}

int au_host_line_writeback_pending(unsigned long long line_addr) {
  struct line_state *ls = line_find(line_addr, 0);
  if (!ls) {
    return 0;
  }
  if (ls->evicts_sent > 0 && ls->last_evict_sent != AU_D2H_CLEAN_EVICT_NO_DATA) {
    return 1;
  }
  for (struct txn *t = host.all; t; t = t->all_next) {
    if (t->kind == TXN_DEVICE && t->line == line_addr &&
        (t->opcode == AU_D2H_DIRTY_EVICT || t->opcode == AU_D2H_CLEAN_EVICT ||
         t->opcode == AU_D2H_ITOM_WR)) {
      return 1;
    }
  }
  return 0;
}

int au_host_peer_log_pending(unsigned long long line_addr) {
  for (unsigned i = 0; i < host.peer_log_count; i++) {
    if (host.peer_log[(host.peer_log_head + i) % PEER_LOG_DEPTH].line == line_addr) {
      return 1;
    }
  }
  return 0;
}

int au_host_device_lines(void) {
  int held = 0;
  for (size_t i = 0; i < host.table_size; i++) {
    struct line_state *ls = host.table[i];
    if (ls && !in_dm_window(ls->addr) && ls->dev != DEV_I) {
      held++;
    }
  }
  return held;
}

int au_host_outstanding(void) {
  int pending = host.device_txns + (au_dm_outstanding ? au_dm_outstanding() : 0);
  for (struct txn *t = host.all; t; t = t->all_next) {
    if (t->kind == TXN_PEER && t->active && t->snp_needed) {
      pending++;
    }
  }
  return pending;
}

int au_host_errors(void) { return host.errors; }

void au_host_error(const char *message) { host_error("%s", message); }

static const char *response_counter_names[] = {"rsp_i_hit_i",  "rsp_v_hit_v", "rsp_i_hit_se",
                                               "rsp_s_hit_se", "rsp_s_fwd_m", "rsp_i_fwd_m",
                                               "rsp_v_fwd_v"};

unsigned long long au_host_count(const char *name) {
  static const char *opcode_names[] = {"",           "rd_curr",     "rd_shared",
                                       "rd_own",     "rd_own_no_data", "itom_wr",
                                       "clean_evict", "clean_evict_no_data",
                                       "dirty_evict"};
  const struct counters *c = &host.count;
  for (int i = 1; i <= 8; i++) {
    if (strcmp(name, opcode_names[i]) == 0) {
      return c->by_opcode[i];
    }
  }
  if (strcmp(name, "d2h_req") == 0) return c->d2h_req;
  if (strcmp(name, "go") == 0) return c->go;
  if (strcmp(name, "go_err") == 0) return c->go_err;
  if (strcmp(name, "go_pull") == 0) return c->go_pull;
  if (strcmp(name, "go_pull_drop") == 0) return c->go_pull_drop;
  if (strcmp(name, "h2d_data") == 0) return c->h2d_data;
  if (strcmp(name, "snoop") == 0) return c->snoop;
  if (strcmp(name, "snoop_rsp") == 0) return c->snoop_rsp;
  if (strcmp(name, "snoop_data") == 0) return c->snoop_data;
  if (strcmp(name, "pull_data") == 0) return c->pull_data;
  if (strcmp(name, "bogus_data") == 0) return c->bogus_data;
  if (strcmp(name, "poison_data") == 0) return c->poison_data;
  if (strcmp(name, "peer_read") == 0) return c->peer_read;
  if (strcmp(name, "peer_write") == 0) return c->peer_write;
  if (strcmp(name, "cycles") == 0) return host.now;
  if (strcmp(name, "latency_sum") == 0) return c->latency_sum;
  if (strcmp(name, "latency_count") == 0) return c->latency_count;
  if (strcmp(name, "snoop_unneeded") == 0) return c->snoop_unneeded;
  if (strcmp(name, "go_released") == 0) return c->go_released;
  if (strcmp(name, "peer_took") == 0) return c->peer_took;
  if (strcmp(name, "peer_downgraded") == 0) return c->peer_downgraded;
  if (strcmp(name, "peer_d2h_req") == 0) return c->peer_d2h_req;
  if (strncmp(name, "peer_", 5) == 0) {
    for (int i = 1; i <= 8; i++) {
      if (strcmp(name + 5, opcode_names[i]) == 0) {
        return c->peer_by_opcode[i];
      }
    }
  }
  for (int i = 0; i <= AU_RSP_V_FWD_V; i++) {
    if (strcmp(name, response_counter_names[i]) == 0) {
      return c->by_response[i];
    }
  }
  return 0;
}

long long au_host_line_count(unsigned long long line_addr, const char *name) {
  struct line_state *ls = line_find(line_addr, 0);
  if (!ls) {
    return 0;
  }
  if (strcmp(name, "peer_took") == 0) return ls->random_takes;
  if (strcmp(name, "peer_downgraded") == 0) return ls->random_downgrades;
  if (strcmp(name, "dirty_lost") == 0) return ls->dirty_lost;
  if (strcmp(name, "clean_lost") == 0) return ls->clean_lost;
  if (strcmp(name, "clean_substituted") == 0) return ls->clean_substituted;
  if (strcmp(name, "peer_shared_held") == 0) {
    return ls->random_shared && ls->dev == DEV_S && ls->evicts_sent == 0;
  }
  return 0;
}

int au_host_final_check(void) {
  int reported = 0;
  for (struct txn *t = host.all; t; t = t->all_next) {
    if (t->kind == TXN_PEER && !(t->active && t->snp_needed)) {
      continue;
    }
    if (reported++ < 16) {
      if (t->kind == TXN_DEVICE) {
        host_error("unfinished %s cqid 0x%x line 0x%llx (go %s, data %s, pull %s)",
                   d2h_name(t->opcode), t->cqid, (unsigned long long)t->line,
                   t->go_sent ? "sent" : "not sent",
                   t->want_data ? (t->data_sent ? "sent" : "not sent") : "none",
                   t->want_pull ? (t->pull_got ? "taken" : "missing") : "none");
      } else {
        host_error("unfinished %s uqid 0x%x line 0x%llx (sent %d, response %d, data %d)",
                   snp_name(t->snp_op), t->snp_uqid, (unsigned long long)t->line, t->snp_sent,
                   t->rsp_got, t->snp_data_got);
      }
    } else {
      host.errors++;
    }
  }
  for (size_t i = 0; i < host.table_size; i++) {
    struct line_state *ls = host.table[i];
    if (ls && ls->evict_owed) {
      host_error("line 0x%llx answered a snoop as an eviction entry, but no eviction followed",
                 (unsigned long long)ls->addr);
    }
  }
  printf("au_host: final check: %d requests, %llu snoops, %d errors\n",
         (int)host.count.d2h_req, host.count.snoop, host.errors);
  return host.errors;
}

/* ------------------------------------------------------------------------
 * Injection and second agent
 * ------------------------------------------------------------------------ */

void au_host_inject_go_err(unsigned long long line_addr) {
  line_find(line_addr, 1)->inject_go_err = 1;
}

void au_host_inject_go_mismatch(unsigned long long line_addr, int data_lead) {
  struct line_state *ls = line_find(line_addr, 1);
  ls->inject_go_mismatch = 1;
  ls->inject_data_lead = data_lead;
}

void au_host_inject_poison(unsigned long long line_addr) {
  line_find(line_addr, 1)->inject_poison = 1;
}

void au_host_inject_pull_drop(unsigned long long line_addr) {
  line_find(line_addr, 1)->inject_pull_drop = 1;
}

void au_host_inject_snoop(unsigned long long line_addr, int snoop_opcode) {
  if (snoop_opcode < AU_SNP_DATA || snoop_opcode > AU_SNP_CUR) {
    host_error("au_host_inject_snoop: bad snoop opcode %d", snoop_opcode);
    return;
  }
  if (in_dm_window(line_addr)) {
    host_error("au_host_inject_snoop: line 0x%llx is device memory", line_addr);
    return;
  }
  line_find(line_addr, 1)->inject_snoop = snoop_opcode + 1;
}

void au_host_inject_delay(unsigned long long line_addr, unsigned int cycles) {
  line_find(line_addr, 1)->inject_delay = cycles;
}

/*
 * Hold the next request of an opcode to a line until au_host_release. The
 * held request takes no part in the line order, so its GO (or GO-WritePull)
 * waits while snoops of the line are started and answered ahead of it.
 */
void au_host_hold(unsigned long long line_addr, int opcode) {
  if (in_dm_window(line_addr)) {
    host_error("au_host_hold: line 0x%llx is device memory", line_addr);
    return;
  }
  line_find(line_addr, 1)->hold_opcode = opcode;
}

int au_host_parked(unsigned long long line_addr) {
  struct line_state *ls = line_find(line_addr, 0);
  return ls && ls->parked;
}

/* Put a held request back in line behind the snoops started so far, or drop the hold */
void au_host_release(unsigned long long line_addr) {
  struct line_state *ls = line_find(line_addr, 0);
  struct txn *t;
  if (!ls) {
    return;
  }
  ls->hold_opcode = 0;
  t = ls->parked;
  if (t) {
    ls->parked = NULL;
    line_append(t);
  }
}

void au_host_peer_read(unsigned long long line_addr, int snoop_opcode) {
  if (snoop_opcode != AU_SNP_DATA && snoop_opcode != AU_SNP_CUR) {
    host_error("au_host_peer_read: snoop opcode %d is not SnpData or SnpCur", snoop_opcode);
    return;
  }
  if (in_dm_window(line_addr)) {
    host_error("au_host_peer_read: line 0x%llx is device memory", line_addr);
    return;
  }
  peer_start(line_addr, PEER_READ, snoop_opcode, 0);
}

void au_host_peer_write(unsigned long long line_addr) {
  if (in_dm_window(line_addr)) {
    host_error("au_host_peer_write: line 0x%llx is device memory", line_addr);
    return;
  }
  peer_start(line_addr, PEER_WRITE, AU_SNP_INV, 0);
}

int au_host_peer_log_pop(unsigned long long *line_addr, svBitVecVal *data,
                         unsigned long long *cycle) {
  struct peer_log_entry *entry;
  if (host.peer_log_count == 0) {
    return 0;
  }
  entry = &host.peer_log[host.peer_log_head];
  *line_addr = entry->line;
  *cycle = entry->cycle;
  au_words_to_vec(entry->words, data);
  host.peer_log_head = (host.peer_log_head + 1) % PEER_LOG_DEPTH;
  host.peer_log_count--;
  return 1;
}

int au_host_observe_pop(unsigned long long *line_addr, svBitVecVal *data, int *has_data,
                        int *poison, unsigned long long *start, unsigned long long *end) {
  struct observe_entry *entry;
  if (host.observe_count == 0) {
    return 0;
  }
  entry = &host.observe_log[host.observe_head];
  *line_addr = entry->line;
  *has_data = entry->has_data;
  *poison = entry->poison;
  *start = entry->start;
  *end = entry->end;
  au_words_to_vec(entry->words, data);
  host.observe_head = (host.observe_head + 1) % PEER_LOG_DEPTH;
  host.observe_count--;
  return 1;
}

void au_host_peer_snoop(unsigned long long line_addr, int snoop_opcode) {
  if (snoop_opcode < AU_SNP_DATA || snoop_opcode > AU_SNP_CUR) {
    host_error("au_host_peer_snoop: bad snoop opcode %d", snoop_opcode);
    return;
  }
  if (in_dm_window(line_addr)) {
    host_error("au_host_peer_snoop: line 0x%llx is device memory", line_addr);
    return;
  }
  peer_start(line_addr, snoop_opcode == AU_SNP_INV ? PEER_WRITE : PEER_READ, snoop_opcode, 1);
}

int au_host_snoop_random(int uqid) {
  struct txn *t = (uqid >= 0 && uqid < UQID_SPACE) ? host.uqid_owner[uqid] : NULL;
  return t && t != &dm_uqid_owner && t->kind == TXN_PEER && t->random;
}

int au_host_line_busy(unsigned long long line_addr) {
  struct line_state *ls = line_find(line_addr, 0);
  if (!ls) {
    return 0;
  }
  if (ls->evicts_sent > 0 || ls->parked) {
    return 1;
  }
  for (struct txn *t = ls->head; t; t = t->line_next) {
    if (t->kind == TXN_DEVICE) {
      return 1;
    }
  }
  for (struct txn *t = host.all; t; t = t->all_next) {
    if (t->kind == TXN_DEVICE && t->released && t->line == line_addr) {
      return 1;
    }
  }
  return 0;
}

/* ------------------------------------------------------------------------
 * Messages from the block
 * ------------------------------------------------------------------------ */

void au_host_d2h_req_sent(int opcode, unsigned long long line_addr) {
  struct line_state *ls;
  host.sent_hooks = 1;
  if (!is_evict(opcode)) {
    ls = line_find(line_addr, 0);
    if (ls && ls->evict_owed) {
      host_error("%s of line 0x%llx sent before the eviction its snoop answer promised",
                 d2h_name(opcode), line_addr);
      ls->evict_owed = 0;
    }
    return;
  }
  ls = line_find(line_addr, 1);
  ls->evicts_sent++;
  ls->last_evict_sent = opcode;
  ls->evict_owed = 0;
}

void au_host_d2h_req(int lane, int opcode, int cqid, unsigned long long line_addr) {
  struct line_state *ls;
  struct txn *t;

  host.count.d2h_req++;
  host_trace("D2H req lane %d %s cqid 0x%x line 0x%llx", lane, d2h_name(opcode), cqid,
             line_addr);
  if (opcode < AU_D2H_RD_CURR || opcode > AU_D2H_DIRTY_EVICT) {
    host_error("malformed D2H request opcode %d (cqid 0x%x)", opcode, cqid);
    return;
  }
  host.count.by_opcode[opcode]++;
  if (cqid < 0 || cqid >= CQID_SPACE) {
    host_error("D2H request CQID 0x%x out of range", cqid);
    return;
  }
  /* device-memory lines are served through M2S by the device-memory side */
  if (in_dm_window(line_addr) && au_dm_d2h_req) {
    au_dm_d2h_req(opcode, cqid, line_addr);
    return;
  }
  if (host.cqid_owner[cqid]) {
    host_error("%s reuses CQID 0x%x, whose %s has not had its GO", d2h_name(opcode), cqid,
               d2h_name(host.cqid_owner[cqid]->opcode));
  } else if (host.data_owner[cqid]) {
    host_error("%s reuses CQID 0x%x, whose %s still waits for H2D data", d2h_name(opcode),
               cqid, d2h_name(host.data_owner[cqid]->opcode));
  }

  /* remember the device's lines for the second agent */
  host.recent[host.recent_next] = line_addr;
  host.recent_next = (host.recent_next + 1) % RECENT_LINES;
  if (host.recent_count < RECENT_LINES) {
    host.recent_count++;
  }

  /* order an injected snoop ahead of the request */
  ls = line_find(line_addr, 1);
  if (ls->inject_snoop) {
    int snp_op = ls->inject_snoop - 1;
    ls->inject_snoop = 0;
    peer_start(line_addr, snp_op == AU_SNP_INV ? PEER_WRITE : PEER_READ, snp_op, 1);
  }

  if (!host.sent_hooks && is_evict(opcode)) {
    ls->evicts_sent++;
    ls->last_evict_sent = opcode;
    ls->evict_owed = 0;
  }

  t = txn_new(TXN_DEVICE, line_addr);
  t->opcode = opcode;
  t->cqid = cqid;
  if (ls->inject_go_err && !is_evict(opcode)) {
    ls->inject_go_err = 0;
    t->go_err = 1;
  }
  if (ls->inject_go_mismatch && !is_evict(opcode)) {
    ls->inject_go_mismatch = 0;
    t->go_mismatch = 1;
    t->data_lead = ls->inject_data_lead;
  }
  if (ls->inject_pull_drop &&
      (opcode == AU_D2H_DIRTY_EVICT || opcode == AU_D2H_CLEAN_EVICT)) {
    ls->inject_pull_drop = 0;
    t->pull_drop = 1;
  }
  if (ls->inject_delay) {
    t->extra_delay = ls->inject_delay;
    ls->inject_delay = 0;
  }
  host.cqid_owner[cqid] = t;

  /* park a held request, so that snoops started meanwhile are ordered ahead of it */
  if (ls->hold_opcode == opcode && !ls->parked) {
    ls->hold_opcode = 0;
    ls->parked = t;
    host_trace("%s cqid 0x%x line 0x%llx held", d2h_name(opcode), cqid, line_addr);
    return;
  }
  line_append(t);
}

/*
 * Responses the interface specification allows from a line the directory
 * counts as held. While an eviction sent by the block has not reached the
 * home, the answer is that of the eviction sent last. Otherwise the line
 * answers from its stable state (E or M when not known to be modified), or
 * from an eviction entry whose request is not sent yet. An answer that only
 * such an entry gives sets owed[i]: the eviction must then follow.
 */
static int expected_responses(const struct line_state *ls, int snp_op, int *expected,
                              int *owed) {
  int cur = snp_op == AU_SNP_CUR;
  int data = snp_op == AU_SNP_DATA;
  int count = 0;
  if (ls->evicts_sent > 0) {
    owed[0] = 0;
    switch (ls->last_evict_sent) {
      case AU_D2H_DIRTY_EVICT:
        expected[0] = cur ? AU_RSP_V_FWD_V : AU_RSP_I_FWD_M;
        return 1;
      case AU_D2H_CLEAN_EVICT:
        expected[0] = cur ? AU_RSP_V_HIT_V : AU_RSP_I_HIT_SE;
        return 1;
      default:
        expected[0] = AU_RSP_I_HIT_I;
        return 1;
    }
  }

  /* stable state */
  if (ls->dev == DEV_S) {
    expected[count] = cur ? AU_RSP_V_HIT_V : data ? AU_RSP_S_HIT_SE : AU_RSP_I_HIT_SE;
    owed[count++] = 0;
  } else {
    expected[count] = cur ? AU_RSP_V_FWD_V : data ? AU_RSP_S_FWD_M : AU_RSP_I_FWD_M;
    owed[count++] = 0;
    if (!ls->dev_dirty) {
      expected[count] = cur ? AU_RSP_V_HIT_V : data ? AU_RSP_S_HIT_SE : AU_RSP_I_HIT_SE;
      owed[count++] = 0;
    }
  }

  /* eviction entry whose request is not sent yet */
  if (data) {
    if (ls->dev == DEV_OWNED) {
      expected[count] = AU_RSP_I_FWD_M;
      owed[count++] = 1;
    }
    if (!ls->dev_dirty || ls->dev == DEV_S) {
      expected[count] = AU_RSP_I_HIT_SE;
      owed[count++] = 1;
    }
  }
  return count;
}

static int rsp_allowed(int snp_op, int rsp_op) {
  switch (rsp_op) {
    case AU_RSP_I_HIT_I:
    case AU_RSP_I_HIT_SE:
    case AU_RSP_I_FWD_M:
      return 1;
    case AU_RSP_S_HIT_SE:
    case AU_RSP_S_FWD_M:
      return snp_op == AU_SNP_DATA;
    case AU_RSP_V_HIT_V:
    case AU_RSP_V_FWD_V:
      return snp_op == AU_SNP_CUR;
    default:
      return 0;
  }
}

static int rsp_forwards(int rsp_op) {
  return rsp_op == AU_RSP_S_FWD_M || rsp_op == AU_RSP_I_FWD_M || rsp_op == AU_RSP_V_FWD_V;
}

void au_host_d2h_rsp(int opcode, int uqid) {
  struct txn *t;
  struct line_state *ls;

  host.count.snoop_rsp++;
  host_trace("D2H rsp %s uqid 0x%x", rsp_name(opcode), uqid);
  t = (uqid >= 0 && uqid < UQID_SPACE) ? host.uqid_owner[uqid] : NULL;
  if (!t || t->kind != TXN_PEER || t->snp_uqid != uqid || !t->snp_sent) {
    host_error("%s for UQID 0x%x, which has no snoop outstanding", rsp_name(opcode), uqid);
    return;
  }
  if (t->rsp_got) {
    host_error("second snoop response %s for UQID 0x%x", rsp_name(opcode), uqid);
    return;
  }
  ls = t->ls;
  t->rsp_got = 1;
  t->rsp_op = opcode;

  /* check against the snoop and the directory */
  if (!rsp_allowed(t->snp_op, opcode)) {
    host_error("%s is not an answer to %s (line 0x%llx)", rsp_name(opcode),
               snp_name(t->snp_op), (unsigned long long)t->line);
  } else if (ls->dev == DEV_I && opcode != AU_RSP_I_HIT_I) {
    host_error("%s to %s of line 0x%llx, which the device does not hold", rsp_name(opcode),
               snp_name(t->snp_op), (unsigned long long)t->line);
  } else if (ls->dev == DEV_S && rsp_forwards(opcode)) {
    host_error("%s forwards data of line 0x%llx, which the device holds in S",
               rsp_name(opcode), (unsigned long long)t->line);
  } else if (ls->dev != DEV_I) {
    int expected[4];
    int owed[4];
    int choices = expected_responses(ls, t->snp_op, expected, owed);
    int match = -1;
    for (int i = 0; i < choices; i++) {
      if (opcode == expected[i]) {
        match = i;
      }
    }
    if (match < 0) {
      char text[128] = "";
      for (int i = 0; i < choices; i++) {
        strcat(text, i ? " or " : "");
        strcat(text, rsp_name(expected[i]));
      }
      host_error("%s to %s of line 0x%llx, which the device holds %s%s; expected %s",
                 rsp_name(opcode), snp_name(t->snp_op), (unsigned long long)t->line,
                 ls->dev == DEV_S ? "in S" : (ls->dev_dirty ? "modified" : "in E or M"),
                 ls->evicts_sent ? " with an eviction sent" : "", text);
    } else if (owed[match]) {
      ls->evict_owed = 1;
    }
  }
  host.count.by_response[opcode & 7]++;

  if (t->random) {
    random_response(ls, opcode);
  }

  /* update the directory */
  if (opcode == AU_RSP_I_HIT_I || opcode == AU_RSP_I_HIT_SE || opcode == AU_RSP_I_FWD_M) {
    if (ls->dev != DEV_I) {
      ls->snooped_out = 1;
      ls->snooped_fwd = opcode == AU_RSP_I_FWD_M;
    }
    ls->dev = DEV_I;
  } else if (opcode == AU_RSP_S_HIT_SE || opcode == AU_RSP_S_FWD_M) {
    ls->dev = DEV_S;
    ls->dev_dirty = 0;
  }

  if (rsp_forwards(opcode)) {
    if (t->snp_data_got) {
      peer_complete(t);
    }
  } else {
    if (t->snp_data_got) {
      host_error("snoop data for UQID 0x%x with response %s, which carries none", uqid,
                 rsp_name(opcode));
    }
    peer_complete(t);
  }
}

void au_host_d2h_data(int uqid, int bogus, int poison, const svBitVecVal *data) {
  struct txn *t;
  uint64_t words[AU_LINE_WORDS];

  au_vec_to_words(data, words);
  host_trace("D2H data uqid 0x%x bogus %d poison %d word0 0x%016llx", uqid, bogus, poison,
             (unsigned long long)words[0]);
  if (bogus) {
    host.count.bogus_data++;
  }
  if (poison) {
    host.count.poison_data++;
  }
  t = (uqid >= 0 && uqid < UQID_SPACE) ? host.uqid_owner[uqid] : NULL;
  if (!t) {
    host_error("D2H data for UQID 0x%x, which nothing waits for", uqid);
    return;
  }
  if (t == &dm_uqid_owner) {
    host.count.pull_data++;
    au_dm_pull_data(uqid, bogus, poison, words);
    return;
  }

  /* snoop data */
  if (t->kind == TXN_PEER) {
    host.count.snoop_data++;
    if (t->snp_data_got) {
      host_error("second snoop data for UQID 0x%x", uqid);
      return;
    }
    if (bogus) {
      host_error("snoop data for UQID 0x%x is marked bogus", uqid);
    }
    t->snp_data_got = 1;
    t->snp_data_poison = poison;
    t->snp_data_bogus = bogus;
    memcpy(t->snp_words, words, sizeof(words));
    if (t->rsp_got) {
      peer_complete(t);
    }
    return;
  }

  /* write-pull data */
  host.count.pull_data++;
  if (!t->go_sent) {
    host_error("D2H data for UQID 0x%x before its GO-WritePull was sent", uqid);
    return;
  }
  if (t->pull_got) {
    host_error("second D2H data for UQID 0x%x", uqid);
    return;
  }
  t->pull_got = 1;
  host.uqid_owner[uqid] = NULL;
  if (t->pull_bogus_expected && !bogus) {
    host_error("%s of line 0x%llx pulled real data after a snoop took the line",
               d2h_name(t->opcode), (unsigned long long)t->line);
  } else if (!t->pull_bogus_expected && bogus && (t->pull_writes || t->pull_clean_check)) {
    host_error("%s of line 0x%llx pulled bogus data", d2h_name(t->opcode),
               (unsigned long long)t->line);
  }
  if (!bogus && t->pull_writes) {
    line_write(t->ls, words, poison);
  }
  if (!bogus && t->pull_clean_check && !poison) {
    uint64_t image[AU_LINE_WORDS];
    line_read(t->line, image);
    if (memcmp(image, words, sizeof(words)) != 0) {
      host_error("CleanEvict of line 0x%llx carries data that differs from host memory",
                 (unsigned long long)t->line);
    }
  }
  device_try_finish(t);
}

/* ------------------------------------------------------------------------
 * Time and messages to the block
 * ------------------------------------------------------------------------ */

static int peer_avoided(uint64_t line) {
  for (unsigned i = 0; i < host.avoid_count; i++) {
    if (host.avoid[i] == line) {
      return 1;
    }
  }
  return 0;
}

void au_host_peer_avoid(unsigned long long line_addr, int avoid) {
  unsigned i = 0;
  while (i < host.avoid_count && host.avoid[i] != line_addr) {
    i++;
  }
  if (avoid && i == host.avoid_count) {
    if (host.avoid_count == PEER_AVOID_LINES) {
      host_error("au_host_peer_avoid: more than %d lines", PEER_AVOID_LINES);
      return;
    }
    host.avoid[host.avoid_count++] = line_addr;
  } else if (!avoid && i < host.avoid_count) {
    host.avoid[i] = host.avoid[--host.avoid_count];
  }
}

static void peer_generate(void) {
  uint64_t line;
  int peer_op;
  int snp_op;

  if (!knob.peer || host.peer_txns >= PEER_MAX_INFLIGHT ||
      (long long)rng_below(1000) >= knob.peer_rate) {
    return;
  }
  if (host.peer_lines) {
    line = host.peer_base + rng_below(host.peer_lines);
  } else if (host.recent_count) {
    line = host.recent[rng_below(host.recent_count)];
  } else {
    return;
  }
  if (in_dm_window(line) || peer_avoided(line)) {
    return;
  }
  peer_op = rng_pct(knob.peer_write_pct) ? PEER_WRITE : PEER_READ;
  snp_op = peer_op == PEER_WRITE ? AU_SNP_INV
                                 : (rng_pct(knob.peer_cur_pct) ? AU_SNP_CUR : AU_SNP_DATA);
  peer_start(line, peer_op, snp_op, 0)->random = 1;
}

void au_host_tick(void) {
  struct txn *t;
  struct txn *next;

  host.now++;
  peer_generate();
  for (t = host.all; t; t = next) {
    next = t->all_next;
    if (!t->active) {
      continue;
    }
    if (t->kind == TXN_DEVICE) {
      if (!t->go_queued && host.now >= t->go_time) {
        t->go_queued = 1;
        fifo_push(&host.rsp_fifo, t);
      }
      if (t->want_data && !t->data_queued && host.now >= t->data_time) {
        t->data_queued = 1;
        fifo_push(&host.data_fifo, t);
      }
    } else if (host.now >= t->snp_time) {
      if (!t->snp_needed) {
        peer_complete(t);
      } else if (!t->snp_queued) {
        t->snp_queued = 1;
        fifo_push(&host.req_fifo, t);
      }
    }
  }
}

int au_host_h2d_rsp_pop(int *opcode, int *state, int *cqid, int *uqid) {
  struct txn *t = fifo_pop(&host.rsp_fifo);
  if (!t) {
    return au_dm_h2d_rsp_pop ? au_dm_h2d_rsp_pop(opcode, state, cqid, uqid) : 0;
  }
  *opcode = t->go_op;
  *state = t->go_state;
  *cqid = t->cqid;
  *uqid = t->go_uqid < 0 ? 0 : t->go_uqid;
  t->go_sent = 1;
  t->go_sent_at = host.now;
  if (host.cqid_owner[t->cqid] == t) {
    host.cqid_owner[t->cqid] = NULL;
  }
  if (t->want_data && !t->data_sent && t->go_op == AU_H2D_GO && rng_pct(knob.go_release_pct)) {
    /* take the fill data now and let later transactions of the line start before it is sent */
    line_read(t->line, t->fill_words);
    t->fill_poison = t->poison_fill || (t->ls->has_data && t->ls->poisoned);
    t->fill_captured = 1;
    host.count.go_released++;
    line_release(t);
  }
  switch (t->go_op) {
    case AU_H2D_GO:
      host.count.go++;
      break;
    case AU_H2D_GO_WRITE_PULL:
      host.count.go_pull++;
      break;
    case AU_H2D_GO_WRITE_PULL_DROP:
      host.count.go_pull_drop++;
      break;
    default:
      host.count.go_err++;
      break;
  }
  host_trace("H2D rsp op %d state %d cqid 0x%x uqid 0x%x line 0x%llx", *opcode, *state, *cqid,
             *uqid, (unsigned long long)t->line);
  device_try_finish(t);
  return 1;
}

int au_host_h2d_data_pop(int *cqid, int *poison, svBitVecVal *data) {
  uint64_t words[AU_LINE_WORDS];
  struct txn *t = fifo_pop(&host.data_fifo);
  if (!t) {
    return au_dm_h2d_data_pop ? au_dm_h2d_data_pop(cqid, poison, data) : 0;
  }
  if (t->fill_captured) {
    memcpy(words, t->fill_words, sizeof(words));
    *poison = t->fill_poison;
  } else {
    line_read(t->line, words);
    *poison = t->poison_fill || t->ls->poisoned;
  }
  *cqid = t->cqid;
  au_words_to_vec(words, data);
  t->data_sent = 1;
  t->data_sent_at = host.now;
  host.count.h2d_data++;
  host_trace("H2D data cqid 0x%x poison %d line 0x%llx", *cqid, *poison,
             (unsigned long long)t->line);
  device_try_finish(t);
  return 1;
}

int au_host_h2d_req_pop(int *opcode, int *uqid, unsigned long long *line_addr) {
  struct txn *t = fifo_pop(&host.req_fifo);
  if (!t) {
    return 0;
  }
  *opcode = t->snp_op;
  *uqid = t->snp_uqid;
  *line_addr = t->line;
  t->snp_sent = 1;
  t->snp_sent_at = host.now;
  host.peer_snooping++;
  host.count.snoop++;
  host_trace("H2D req %s uqid 0x%x line 0x%llx", snp_name(t->snp_op), t->snp_uqid,
             (unsigned long long)t->line);
  return 1;
}
