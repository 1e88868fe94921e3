/* Device-memory side of the host and the device-memory image */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "au_dcoh_regs.h"
#include "au_dpi.h"

#define DM_TAGS 65536
#define DM_FIFO 8192
#define DM_TICKETS 4096
#define DM_MAX_GRANULES 65536
#define DM_BI_TAGS 4096

/* Cycles an M2S message waits for a home tracker before the intake stalls */
#define DM_STALL_CYCLES 256

/* Host hooks, absent in the behavioral builds */
extern int au_host_uqid_take(void) __attribute__((weak));
extern void au_host_uqid_give(int uqid) __attribute__((weak));
extern void au_host_dm_window(unsigned long long base_line, unsigned long long lines)
    __attribute__((weak));

enum cpu_state { CPU_I = 0, CPU_S = 1, CPU_E = 2, CPU_M = 3 };

enum dm_kind {
  DM_CPU_READ = 0,
  DM_CPU_INV = 1,
  DM_CPU_WRITE = 2,
  DM_CPU_STORE = 3,
  DM_CPU_EVICT = 4,
  DM_DEVICE = 5,
  DM_BI_CONFLICT = 6,
  DM_BI_WRITEBACK = 7,
  DM_UNUSED = 8
};

enum dm_phase { PH_WAIT = 0, PH_M2S = 1, PH_GO = 2, PH_PULL = 3, PH_DONE = 4 };

enum bias_state { BIAS_HOST = 0, BIAS_DEVICE = 1, BIAS_TO_HOST = 2, BIAS_TO_DEVICE = 3 };

enum bi_phase { BI_CONFLICT = 0, BI_WRITEBACK = 1, BI_ANSWER = 2, BI_QUEUED = 3 };

struct dm_line;
struct dm_txn;
static struct dm_line *dm_line_find(uint64_t addr, int create);

struct dm_txn {
  int kind;
  int phase;
  uint64_t line;
  struct dm_line *dl;
  uint64_t seq;
  uint64_t created;

  /* CPU request */
  int snp;
  uint64_t mask;
  uint64_t words[AU_LINE_WORDS];
  int poison;

  /* device request */
  int opcode;
  int cqid;
  int uqid;
  int go_op;
  int go_state;
  int want_data;
  uint64_t go_time;
  uint64_t data_time;
  int go_queued;
  int data_queued;
  int go_sent;
  int data_sent;
  int pull_got;

  /* M2S request in flight */
  int m2s_rwd;
  int m2s_opcode;
  int m2s_snp;
  int tag;
  int m2s_queued;
  int m2s_sent;
  uint64_t m2s_sent_at;
  int ref_ticket;
  int recall_write;
  int flip_wait;

  /* CPU read sent ahead of a recall's GO, which waits for its answer */
  struct dm_txn *read_ahead;
  struct dm_txn *ahead_of;

  /* CPU access sent at once beside the other accesses of its line, in no line queue */
  int detached;

  /* caching MemRd with back-invalidate on: DRS and Cmp-S or Cmp-E */
  int bi_cmp;
  int drs_got;
  int ndr_got;
  int cmp_state;
  int fill_poison;
  uint64_t fill_words[AU_LINE_WORDS];

  /* back-invalidate messages of the host, and the BISnp a request crossed */
  struct dm_bi *bi;
  struct dm_bi *crossed_by;
  struct dm_txn *guard;
  struct dm_txn *message_next;

  struct dm_txn *next;
};

/* One BISnp from its arrival to its BIRsp */
struct dm_bi {
  int opcode;
  int tag;
  uint64_t line;
  struct dm_line *dl;
  int phase;
  uint64_t arrived;
  uint64_t answer_at;
  struct dm_txn *conflict;
  struct dm_txn *crossing;
  int crossing_write;
  int crossing_caching;
  int ack_got;
  int ack_early;
  struct dm_txn *writeback;
  int writeback_held;
  int rsp_opcode;
};

struct birsp_entry {
  int opcode;
  int tag;
  struct dm_bi *bi;
};

struct dm_line {
  uint64_t addr;
  int cpu;
  int cpu_poison;
  uint64_t cpu_words[AU_LINE_WORDS];
  int block_owns;
  struct dm_txn *active;
  struct dm_txn *cpu_head;
  struct dm_txn *cpu_tail;
  struct dm_txn *dev_head;
  struct dm_txn *dev_tail;
  int poison_allowed;

  /* back-invalidate */
  struct dm_bi *bi;
  int bi_answered;
  int bi_inject_rsp;
  int bi_inject_stale;
  int bi_hold_writeback;

  struct dm_line *hash_next;
};

struct mem_line {
  uint64_t key;
  int poison;
  int write_pending;
  uint64_t words[AU_LINE_WORDS];
  struct mem_line *hash_next;
};

struct mem_inject {
  uint64_t host_line;
  int master;
  int write;
  int resp;
  struct mem_inject *next;
};

struct mem_ticket {
  int busy;
  int master;
  int write;
  int line_count;
  uint64_t keys[64];
};

struct fifo {
  struct dm_txn *slot[DM_FIFO];
  unsigned head;
  unsigned count;
};

static struct {
  long long cpu_rate;
  long long cpu_base;
  long long cpu_lines;
  long long cpu_max;
  long long rd_data;
  long long rd_inv;
  long long rd_cur;
  long long mem_inv;
  long long write_full;
  long long write_partial;
  long long store;
  long long evict;
  long long home_delay;
  long long mem_err_pct;
  long long verbose;
  long long go_hold_base;
  long long go_hold_lines;
  long long bi_enable;
  long long bi_rtt;
  long long bi_jitter;
} knob = {0, 0, 0, 8, 20, 15, 15, 5, 10, 10, 15, 10, 16, 0, 0, 0, 0, 0, 180, 24};

static struct {
  uint64_t now;
  uint64_t rng;
  uint64_t seq;
  int errors;
  uint64_t last_progress;

  /* window */
  int configured;
  uint64_t base;
  uint64_t lines;
  int interleave_shift;
  int granule_shift;

  /* tables */
  struct dm_line *lines_hash[4096];
  struct mem_line *mem_hash[4096];
  struct dm_txn *tag_owner[DM_TAGS];
  unsigned tag_next;
  struct dm_txn *cqid_owner[4096];
  struct dm_txn *uqid_owner[4096];
  struct mem_inject *injects;
  struct mem_ticket tickets[DM_TICKETS];
  int cpu_txns;
  int dev_txns;
  int m2s_out;

  struct fifo req_fifo;
  struct fifo rwd_fifo;
  struct fifo rsp_fifo;
  struct fifo data_fifo;

  /* bias per granule, as known to the testbench */
  unsigned char bias[DM_MAX_GRANULES];
  unsigned char cancel_seen[DM_MAX_GRANULES];
  unsigned char cancel_other[DM_MAX_GRANULES];

  /* M2S messages the block holds in its buffers, at most, and the last cycle
     in which each channel held none */
  int m2s_req_held;
  int m2s_rwd_held;
  uint64_t m2s_req_empty_at;
  uint64_t m2s_rwd_empty_at;

  /* recalls sent and waiting for their GO, by granule */
  int recalls_open[DM_MAX_GRANULES];
  uint64_t recall_last[DM_MAX_GRANULES];
  int recalls_total;

  /* counters */
  unsigned long long count_m2s_req;
  unsigned long long count_m2s_rwd;
  unsigned long long count_ndr;
  unsigned long long count_drs;
  unsigned long long count_drs_poison;
  unsigned long long count_cache_rd;
  unsigned long long count_cache_wr;
  unsigned long long count_host_rd;
  unsigned long long count_host_wr;
  unsigned long long count_mem_err;
  unsigned long long count_cpu_hit;
  unsigned long long count_dev_req;
  unsigned long long count_recall;
  unsigned long long count_poison_wr;

  /* back-invalidate, and a change of the block's enable bit under way */
  struct dm_bi *bi_owner[DM_BI_TAGS];
  int bi_open;
  int bi_changing;
  struct dm_txn *messages;
  struct birsp_entry birsp[DM_FIFO];
  unsigned birsp_head;
  unsigned birsp_count;
  unsigned long long count_bisnp;
  unsigned long long count_bisnp_by[3];
  unsigned long long count_birsp;
  unsigned long long count_birsp_by[3];
  unsigned long long count_bi_conflict;
  unsigned long long count_bi_ack;
  unsigned long long count_bi_writeback;
  unsigned long long count_bi_stale;
  unsigned long long count_bi_wrong;
  unsigned long long count_cmp_s;
  unsigned long long count_cmp_e;
} dm;

/* Reference model entry points (au_ref.c) */
int au_ref_host_read_begin(long long line_addr, long long cycle);
int au_ref_host_read_end(int ticket, const uint64_t *words, int poison, long long cycle);
int au_ref_host_write_begin(long long line_addr, const uint64_t *words, uint64_t mask,
                            long long cycle);
void au_ref_host_write_end(int ticket, int performed, long long cycle);
void au_ref_forget_line(long long line_addr);
void au_ref_bi_order(long long line_addr, long long cycle);

static void bi_request_gone(struct dm_txn *t);
static void bi_release_guards(struct dm_txn *t);
static const char *m2s_name(const struct dm_txn *t);
static void bi_tick(void);
static void bi_flip_check(uint64_t granule);

/* ------------------------------------------------------------------------ */

static void dm_error(const char *format, ...) __attribute__((format(printf, 1, 2)));

static void dm_error(const char *format, ...) {
  va_list args;
  dm.errors++;
  printf("au_dm: ERROR at cycle %llu: ", (unsigned long long)dm.now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static void dm_trace(const char *format, ...) __attribute__((format(printf, 1, 2)));

static void dm_trace(const char *format, ...) {
  va_list args;
  if (!knob.verbose) {
    return;
  }
  printf("au_dm: %llu: ", (unsigned long long)dm.now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static uint64_t rng_next(void) {
  dm.rng += 0x9E3779B97F4A7C15ull;
  return au_splitmix64(dm.rng);
}

static uint64_t rng_below(uint64_t bound) { return bound ? rng_next() % bound : 0; }

static void fifo_push(struct fifo *f, struct dm_txn *t) {
  if (f->count == DM_FIFO) {
    dm_error("internal: queue overflow");
    return;
  }
  f->slot[(f->head + f->count) % DM_FIFO] = t;
  f->count++;
}

static void fifo_push_front(struct fifo *f, struct dm_txn *t) {
  if (f->count == DM_FIFO) {
    dm_error("internal: queue overflow");
    return;
  }
  f->head = (f->head + DM_FIFO - 1) % DM_FIFO;
  f->slot[f->head] = t;
  f->count++;
}

static struct dm_txn *fifo_pop(struct fifo *f) {
  struct dm_txn *t;
  if (f->count == 0) {
    return NULL;
  }
  t = f->slot[f->head];
  f->head = (f->head + 1) % DM_FIFO;
  f->count--;
  return t;
}

/* ------------------------------------------------------------------------
 * Window, address map and bias
 * ------------------------------------------------------------------------ */

int au_dm_in_window(long long host_line) {
  uint64_t line = (uint64_t)host_line;
  return dm.configured && line >= dm.base && line - dm.base < dm.lines;
}

static uint64_t granule_of(uint64_t host_line) {
  return (host_line - dm.base) >> (dm.granule_shift - 6);
}

/*
 * Host line to memory-master line. The offset in the window has its
 * interleave bit taken out and put in the top physical address bit (51) as
 * the channel.
 */
#define DM_CHANNEL_BIT 51

long long au_dm_map(long long host_line) {
  uint64_t offset = ((uint64_t)host_line - dm.base) << 6;
  unsigned shift = (unsigned)dm.interleave_shift;
  uint64_t channel = (offset >> shift) & 1u;
  uint64_t low = offset & ((1ull << shift) - 1);
  uint64_t high = (offset >> (shift + 1)) << shift;
  return (long long)(((channel << DM_CHANNEL_BIT) | high | low) >> 6);
}

/* Memory-master line back to a host line; returns -1 outside the window */
static long long dm_unmap(uint64_t mem_line) {
  uint64_t addr = mem_line << 6;
  unsigned shift = (unsigned)dm.interleave_shift;
  uint64_t channel = (addr >> DM_CHANNEL_BIT) & 1u;
  uint64_t rest = addr & ((1ull << DM_CHANNEL_BIT) - 1);
  uint64_t low = rest & ((1ull << shift) - 1);
  uint64_t high = rest >> shift;
  uint64_t offset = (high << (shift + 1)) | (channel << shift) | low;
  if (!dm.configured || (mem_line >> (DM_CHANNEL_BIT + 1 - 6)) != 0 || (offset >> 6) >= dm.lines) {
    return -1;
  }
  return (long long)(dm.base + (offset >> 6));
}

void au_dm_config(unsigned long long base_line, unsigned long long lines, int interleave_shift,
                  int granule_shift) {
  dm.configured = lines != 0;
  dm.base = base_line;
  dm.lines = lines;
  dm.interleave_shift = interleave_shift;
  dm.granule_shift = granule_shift;
  memset(dm.bias, BIAS_HOST, sizeof(dm.bias));
  if (lines >> (granule_shift - 6) > DM_MAX_GRANULES) {
    dm_error("window of %llu lines has more than %d granules", lines, DM_MAX_GRANULES);
  }
  if (au_host_dm_window) {
    au_host_dm_window(base_line, lines);
  }
  printf("au_dm: window at line 0x%llx, %llu lines, interleave %d bytes, granule %d bytes\n",
         base_line, lines, 1 << interleave_shift, 1 << granule_shift);
}

/* Whether a caching CPU read of the granule has been sent and not answered */
static int caching_read_open(uint64_t granule) {
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      if (!au_dm_in_window((long long)dl->addr) || granule_of(dl->addr) != granule) {
        continue;
      }
      for (struct dm_txn *t = dl->cpu_head; t; t = t->next) {
        if (t->m2s_sent && !t->m2s_rwd && (t->m2s_snp == 1 || t->m2s_snp == 3) &&
            t->phase != PH_DONE) {
          return 1;
        }
      }
    }
  }
  return 0;
}

/*
 * Whether a caching CPU read of another granule waits for a flip to host bias:
 * it was sent while its granule had device bias or was flipping to host bias,
 * and it has not been answered
 */
static int flip_wait_open(uint64_t granule) {
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      if (!au_dm_in_window((long long)dl->addr) || granule_of(dl->addr) == granule) {
        continue;
      }
      for (struct dm_txn *t = dl->cpu_head; t; t = t->next) {
        if (t->m2s_sent && t->flip_wait && t->phase != PH_DONE) {
          return 1;
        }
      }
    }
  }
  return 0;
}

/* Bias events the test observes through the registers. A caching read still
   open when a flip to device bias is asked for may reach the block after the
   flip has started, and then cancels it. A caching read of another granule
   that waits for a flip to host bias may cancel it only while the home's
   intake is stalled (see stall_cancels). The window runs from the request to
   the report, which holds the flip's own window from its setup to its end. */
void au_dm_bias_set(long long granule, int state) {
  if (granule >= 0 && granule < DM_MAX_GRANULES) {
    if (knob.bi_enable && state == BIAS_DEVICE && dm.bias[granule] == BIAS_TO_DEVICE &&
        !dm.cancel_seen[granule]) {
      bi_flip_check((uint64_t)granule);
    }
    dm.bias[granule] = (unsigned char)state;
    if (state == BIAS_TO_DEVICE) {
      dm.cancel_seen[granule] = (unsigned char)caching_read_open((uint64_t)granule);
      dm.cancel_other[granule] = 0;
    }
  }
}

/* Messages the block holds in its M2S buffers, at most: the credits of each
   channel that the host does not hold. Called once a cycle before the tick. */
void au_dm_m2s_held(int requests, int writes) {
  dm.m2s_req_held = requests;
  dm.m2s_rwd_held = writes;
}

/* The home's intake stalls once a message has waited DM_STALL_CYCLES for a
   tracker, and only then may a read of another granule that waits for a flip
   to host bias cancel a flip to device bias. A message held that long has
   kept its channel's count above zero for that long. */
static void stall_cancels(void) {
  uint64_t granules;
  if (dm.m2s_req_held <= 0) {
    dm.m2s_req_empty_at = dm.now;
  }
  if (dm.m2s_rwd_held <= 0) {
    dm.m2s_rwd_empty_at = dm.now;
  }
  if (!dm.configured || (dm.now - dm.m2s_req_empty_at < DM_STALL_CYCLES &&
                         dm.now - dm.m2s_rwd_empty_at < DM_STALL_CYCLES)) {
    return;
  }
  granules = dm.lines >> (dm.granule_shift - 6);
  for (uint64_t granule = 0; granule < granules && granule < DM_MAX_GRANULES; granule++) {
    if (dm.bias[granule] == BIAS_TO_DEVICE && !dm.cancel_other[granule] &&
        flip_wait_open(granule)) {
      dm.cancel_other[granule] = 1;
    }
  }
}

int au_dm_bias_get(long long granule) {
  return (granule >= 0 && granule < DM_MAX_GRANULES) ? dm.bias[granule] : BIAS_HOST;
}

long long au_dm_granule(long long host_line) { return (long long)granule_of((uint64_t)host_line); }

int au_dm_cancel_seen(long long granule) {
  return (granule >= 0 && granule < DM_MAX_GRANULES) ? dm.cancel_seen[granule] : 0;
}

/* A caching read of another granule waited for the flip engine during the flip */
int au_dm_cancel_other(long long granule) {
  return (granule >= 0 && granule < DM_MAX_GRANULES) ? dm.cancel_other[granule] : 0;
}

/* Recalls of the granule sent and still waiting for their GO */
int au_dm_recalls_open(long long granule) {
  return (granule >= 0 && granule < DM_MAX_GRANULES) ? dm.recalls_open[granule] : 0;
}

/* Count a recall until its GO, and check that no other request meets it */
static void recall_track(int opcode, uint64_t line) {
  uint64_t granule;
  if (!au_dm_in_window((long long)line)) {
    return;
  }
  granule = granule_of(line);
  if (granule >= DM_MAX_GRANULES) {
    return;
  }
  if (opcode != AU_D2H_RD_OWN_NO_DATA) {
    if (dm.recalls_open[granule] != 0) {
      dm_error("D2H request opcode %d to line 0x%llx while %d recalls of its granule wait for "
               "their GO", opcode, (unsigned long long)line, dm.recalls_open[granule]);
    }
    return;
  }
  if (dm.recalls_total != dm.recalls_open[granule]) {
    dm_error("recall of line 0x%llx while %d recalls of another granule wait for their GO",
             (unsigned long long)line, dm.recalls_total - dm.recalls_open[granule]);
  }
  if (dm.recalls_open[granule] != 0 && line <= dm.recall_last[granule]) {
    dm_error("recall of line 0x%llx after line 0x%llx, whose recalls still wait for their GO",
             (unsigned long long)line, (unsigned long long)dm.recall_last[granule]);
  }
  dm.recalls_open[granule]++;
  dm.recalls_total++;
  dm.recall_last[granule] = line;
}

static void recall_go(uint64_t line) {
  uint64_t granule;
  if (!au_dm_in_window((long long)line)) {
    return;
  }
  granule = granule_of(line);
  if (granule < DM_MAX_GRANULES && dm.recalls_open[granule] > 0) {
    dm.recalls_open[granule]--;
    dm.recalls_total--;
  }
}

static int bias_of_line(uint64_t host_line) {
  uint64_t granule = granule_of(host_line);
  return granule < DM_MAX_GRANULES ? dm.bias[granule] : BIAS_HOST;
}

/* ------------------------------------------------------------------------
 * Flat device-memory image behind both memory masters
 * ------------------------------------------------------------------------ */

static struct mem_line *mem_find(uint64_t key, int create) {
  unsigned slot = (unsigned)(au_splitmix64(key) & 4095u);
  struct mem_line *m = dm.mem_hash[slot];
  long long host_line;
  while (m) {
    if (m->key == key) {
      return m;
    }
    m = m->hash_next;
  }
  if (!create) {
    return NULL;
  }
  m = (struct mem_line *)calloc(1, sizeof(*m));
  m->key = key;
  host_line = dm_unmap(key);
  for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
    m->words[i] = host_line >= 0 ? au_mem_init_word((uint64_t)host_line, i) : 0;
  }
  m->hash_next = dm.mem_hash[slot];
  dm.mem_hash[slot] = m;
  return m;
}

/* Image of a host line of the window, for the end-of-test check */
void au_dm_image_line(long long host_line, svBitVecVal *data) {
  struct mem_line *m = mem_find((uint64_t)au_dm_map(host_line), 1);
  au_words_to_vec(m->words, data);
}

/* Whole-line write of the behavioral accelerator memory of the self-test builds */
void au_dm_image_write(long long host_line, const svBitVecVal *data) {
  struct mem_line *m = mem_find((uint64_t)au_dm_map(host_line), 1);
  au_vec_to_words(data, m->words);
  m->poison = 0;
}

/* Mark a line of the image poisoned, so that RUSER carries poison when it is read */
void au_dm_image_set_poison(long long host_line) {
  struct mem_line *m = mem_find((uint64_t)au_dm_map(host_line), 1);
  m->poison = 1;
  dm_line_find((uint64_t)host_line, 1)->poison_allowed = 1;
}

int au_dm_image_poisoned(long long host_line) {
  struct mem_line *m = mem_find((uint64_t)au_dm_map(host_line), 0);
  return m ? m->poison : 0;
}

/* Memory-master read of one line (SystemVerilog: output bit [511:0]) */
void au_dm_mem_read(long long mem_line, svBitVecVal *data, int *poison) {
  struct mem_line *m = mem_find((uint64_t)mem_line, 1);
  au_words_to_vec(m->words, data);
  *poison = m->poison;
}

/* Memory-master write of the bytes of one line under mask */
void au_dm_mem_write(int master, long long mem_line, const svBitVecVal *data, long long mask,
                     int poison) {
  struct mem_line *m = mem_find((uint64_t)mem_line, 1);
  uint64_t words[AU_LINE_WORDS];
  long long host_line = dm_unmap((uint64_t)mem_line);
  au_vec_to_words(data, words);
  for (unsigned byte = 0; byte < 64; byte++) {
    if (((uint64_t)mask >> byte) & 1u) {
      unsigned word = byte / 8;
      unsigned shift = 8 * (byte % 8);
      m->words[word] = (m->words[word] & ~(0xFFull << shift)) | (words[word] & (0xFFull << shift));
    }
  }
  if (poison) {
    struct dm_line *dl = NULL;
    dm.count_poison_wr++;
    if (host_line >= 0) {
      dl = dm_line_find((uint64_t)host_line, 0);
    }
    if (!dl || !dl->poison_allowed) {
      dm_error("%s master writes line 0x%llx with poison, but no error was injected on it",
               master ? "host-path" : "cache-path", (unsigned long long)host_line);
    }
  }
  m->poison = poison;
  dm_trace("%s write mem line 0x%llx mask %016llx poison %d", master ? "host" : "cache",
           (unsigned long long)mem_line, (unsigned long long)mask, poison);
}

/* Pick the injected response of one memory-master request */
static int mem_inject_take(uint64_t host_line, int master, int write) {
  struct mem_inject **link = &dm.injects;
  while (*link) {
    struct mem_inject *inj = *link;
    if (inj->host_line == host_line && (inj->master < 0 || inj->master == master) &&
        inj->write == write) {
      int resp = inj->resp;
      *link = inj->next;
      free(inj);
      return resp;
    }
    link = &inj->next;
  }
  return 0;
}

void au_dm_inject_mem_error(long long host_line, int master, int write, int resp) {
  struct mem_inject *inj = (struct mem_inject *)calloc(1, sizeof(*inj));
  inj->host_line = (uint64_t)host_line;
  inj->master = master;
  inj->write = write;
  inj->resp = resp;
  inj->next = dm.injects;
  dm.injects = inj;
}

/* Start address of one beat, as AXI4 defines it */
static uint64_t beat_addr(uint64_t addr, int len, int size, int burst, int beat) {
  uint64_t bytes = 1ull << size;
  uint64_t aligned = addr & ~(bytes - 1);
  if (burst == 0 || beat == 0) {
    return addr;
  }
  if (burst == 2) {
    uint64_t wrap = bytes * (uint64_t)(len + 1);
    uint64_t lower = addr & ~(wrap - 1);
    return lower + ((aligned - lower + (uint64_t)beat * bytes) % wrap);
  }
  return aligned + (uint64_t)beat * bytes;
}

/*
 * An AR or AW taken by a memory slave. Checks the AXI burst rules, the
 * window, the bias and the ordering rule of the memory masters, and picks
 * the burst's response. Returns a ticket for au_dm_mem_release.
 */
int au_dm_mem_request(int master, int write, long long addr, int len, int size, int burst,
                      int user, int bus_bytes, long long cycle, int *resp) {
  const char *name = master ? "host-path" : "cache-path";
  const char *dir = write ? "write" : "read";
  int ticket = -1;
  struct mem_ticket *tk;
  uint64_t first = (uint64_t)addr;
  uint64_t last;
  int chosen = 0;

  dm.now = (uint64_t)cycle;
  dm.last_progress = dm.now;
  *resp = 0;
  for (int i = 0; i < DM_TICKETS; i++) {
    if (!dm.tickets[i].busy) {
      ticket = i;
      break;
    }
  }
  if (ticket < 0) {
    dm_error("more than %d memory bursts in flight", DM_TICKETS);
    return -1;
  }
  tk = &dm.tickets[ticket];
  memset(tk, 0, sizeof(*tk));
  tk->busy = 1;
  tk->master = master;
  tk->write = write;

  /* burst rules */
  if (burst == 3) {
    dm_error("%s %s at 0x%llx uses the reserved burst type", name, dir, (unsigned long long)addr);
  }
  if ((1 << size) > bus_bytes) {
    dm_error("%s %s at 0x%llx: size %d wider than the bus", name, dir, (unsigned long long)addr,
             size);
  }
  if (burst == 1) {
    last = beat_addr(first, len, size, burst, len);
    if ((first >> 12) != (last >> 12)) {
      dm_error("%s %s at 0x%llx, %d beats, crosses a 4 KiB boundary", name, dir,
               (unsigned long long)addr, len + 1);
    }
  }
  /* lines of the burst */
  for (int beat = 0; beat <= len; beat++) {
    uint64_t key = beat_addr(first, len, size, burst, beat) >> 6;
    int seen = 0;
    for (int l = 0; l < tk->line_count; l++) {
      seen |= tk->keys[l] == key;
    }
    if (!seen && tk->line_count < 64) {
      tk->keys[tk->line_count++] = key;
    }
  }

  for (int l = 0; l < tk->line_count; l++) {
    uint64_t key = tk->keys[l];
    long long host_line = dm_unmap(key);
    struct mem_line *m = mem_find(key, 1);
    int bias;
    if (host_line < 0) {
      dm_error("%s %s at memory line 0x%llx maps outside the device-memory window", name, dir,
               (unsigned long long)key);
      continue;
    }

    /* a write stays outstanding until its B, and later requests to the line wait for it */
    if (m->write_pending) {
      dm_error("%s %s of line 0x%llx (memory line 0x%llx) while a write to it waits for its B",
               name, dir, (unsigned long long)host_line, (unsigned long long)key);
    }
    if (write) {
      m->write_pending = 1;
    }

    /* the cache path fills device-bias lines only; a posted write-back may trail a flip.
       With back-invalidate on, it also reads or writes a host-bias line once its BISnp is
       answered. */
    bias = bias_of_line((uint64_t)host_line);
    if (!master && bias == BIAS_HOST) {
      struct dm_line *dl = dm_line_find((uint64_t)host_line, 0);
      if (dl && dl->bi) {
        dm_error("cache-path %s of line 0x%llx in a host-bias granule before the BIRsp of its "
                 "BISnp (tag 0x%x)", dir, (unsigned long long)host_line, dl->bi->tag);
      } else if (!write && ((!knob.bi_enable && !dm.bi_changing) || !dl || !dl->bi_answered)) {
        dm_error("cache-path %s of line 0x%llx in a host-bias granule", dir,
                 (unsigned long long)host_line);
      }
    }

    if (!chosen) {
      int inj = mem_inject_take((uint64_t)host_line, master, write);
      if (!inj && knob.mem_err_pct && (long long)rng_below(1000) < knob.mem_err_pct) {
        inj = 2;
      }
      if (inj) {
        struct dm_line *dl;
        chosen = 1;
        *resp = inj;
        dm.count_mem_err++;
        dl = dm_line_find((uint64_t)host_line, 1);
        dl->poison_allowed = 1;
        printf("au_dm: %s %s of line 0x%llx answered %s\n", name, dir,
               (unsigned long long)host_line, inj == 3 ? "DECERR" : "SLVERR");
      }
    }
    if (write) {
      if (master) {
        dm.count_host_wr++;
      } else {
        dm.count_cache_wr++;
      }
    } else {
      if (master) {
        dm.count_host_rd++;
      } else {
        dm.count_cache_rd++;
      }
    }
  }
  dm_trace("%s %s addr 0x%llx len %d size %d user %d resp %d", name, dir,
           (unsigned long long)addr, len + 1, size, user, *resp);
  return ticket;
}

/* Last R beat or B handshake of a memory burst */
void au_dm_mem_release(int ticket, long long cycle) {
  struct mem_ticket *tk;
  dm.now = (uint64_t)cycle;
  if (ticket < 0 || ticket >= DM_TICKETS || !dm.tickets[ticket].busy) {
    dm_error("internal: release of memory ticket %d", ticket);
    return;
  }
  tk = &dm.tickets[ticket];
  dm.last_progress = dm.now;
  if (tk->write) {
    for (int l = 0; l < tk->line_count; l++) {
      struct mem_line *m = mem_find(tk->keys[l], 1);
      m->write_pending = 0;
    }
  }
  tk->busy = 0;
}

/* A write answered with an error did not reach memory */
void au_dm_mem_write_failed(long long mem_line) {
  long long host_line = dm_unmap((uint64_t)mem_line);
  if (host_line >= 0) {
    au_ref_forget_line(host_line);
  }
}

/* ------------------------------------------------------------------------
 * Lines of the host side
 * ------------------------------------------------------------------------ */

static struct dm_line *dm_line_find(uint64_t addr, int create) {
  unsigned slot = (unsigned)(au_splitmix64(addr ^ 0x5A5Au) & 4095u);
  struct dm_line *dl = dm.lines_hash[slot];
  while (dl) {
    if (dl->addr == addr) {
      return dl;
    }
    dl = dl->hash_next;
  }
  if (!create) {
    return NULL;
  }
  dl = (struct dm_line *)calloc(1, sizeof(*dl));
  dl->addr = addr;
  dl->hash_next = dm.lines_hash[slot];
  dm.lines_hash[slot] = dl;
  return dl;
}

static void words_to_vec32(const uint64_t *words, svBitVecVal *vec) { au_words_to_vec(words, vec); }

static void random_words(uint64_t *words) {
  for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
    words[i] = rng_next();
  }
}

static void merge_words(uint64_t *dst, const uint64_t *src, uint64_t mask) {
  for (unsigned byte = 0; byte < 64; byte++) {
    if ((mask >> byte) & 1u) {
      unsigned word = byte / 8;
      unsigned shift = 8 * (byte % 8);
      dst[word] = (dst[word] & ~(0xFFull << shift)) | (src[word] & (0xFFull << shift));
    }
  }
}

/* Start the stall count at the first access opened in an idle model, so that
   a long idle time before it does not count as a stall */
static void note_first_open(void) {
  if (dm.cpu_txns + dm.dev_txns + dm.bi_open == 0) {
    dm.last_progress = dm.now;
  }
}

static struct dm_txn *txn_new(int kind, uint64_t line) {
  struct dm_txn *t = (struct dm_txn *)calloc(1, sizeof(*t));
  t->kind = kind;
  t->line = line;
  t->dl = dm_line_find(line, 1);
  t->seq = dm.seq++;
  t->created = dm.now;
  t->cqid = -1;
  t->uqid = -1;
  t->tag = -1;
  t->ref_ticket = -1;
  note_first_open();
  if (kind == DM_DEVICE) {
    dm.dev_txns++;
    if (!t->dl->dev_tail) {
      t->dl->dev_head = t;
    } else {
      t->dl->dev_tail->next = t;
    }
    t->dl->dev_tail = t;
  } else {
    dm.cpu_txns++;
    if (!t->dl->cpu_tail) {
      t->dl->cpu_head = t;
    } else {
      t->dl->cpu_tail->next = t;
    }
    t->dl->cpu_tail = t;
  }
  return t;
}

static void txn_free(struct dm_txn *t) {
  struct dm_line *dl = t->dl;
  bi_release_guards(t);
  if (dl->active == t) {
    dl->active = NULL;
  }
  if (t->kind == DM_DEVICE) {
    dm.dev_txns--;
    if (dl->dev_head == t) {
      dl->dev_head = t->next;
      if (!dl->dev_head) {
        dl->dev_tail = NULL;
      }
    }
    if (t->cqid >= 0 && dm.cqid_owner[t->cqid] == t) {
      dm.cqid_owner[t->cqid] = NULL;
    }
  } else if (t->detached) {
    dm.cpu_txns--;
  } else {
    dm.cpu_txns--;
    if (t->ahead_of) {
      /* the recall's GO follows, so the CPU keeps no copy */
      t->ahead_of->read_ahead = NULL;
      dl->cpu = CPU_I;
    }
    if (dl->cpu_head == t) {
      dl->cpu_head = t->next;
      if (!dl->cpu_head) {
        dl->cpu_tail = NULL;
      }
    }
  }
  if (t->crossed_by) {
    bi_request_gone(t);
  }
  free(t);
}

/* Queue one M2S request for a transaction, at the head of its channel's queue when front is
   set, and wait for its S2M */
static void m2s_queue(struct dm_txn *t, int rwd, int opcode, int snp, int front) {
  unsigned n;
  for (n = 0; n < DM_TAGS; n++) {
    unsigned tag = (dm.tag_next + n) % DM_TAGS;
    if (!dm.tag_owner[tag]) {
      t->tag = (int)tag;
      dm.tag_owner[tag] = t;
      dm.tag_next = (tag + 1) % DM_TAGS;
      break;
    }
  }
  if (n == DM_TAGS) {
    dm_error("internal: no free M2S tag");
    return;
  }
  t->m2s_rwd = rwd;
  t->m2s_opcode = opcode;
  t->m2s_snp = snp;
  t->bi_cmp = knob.bi_enable && !rwd && opcode == AU_MEM_RD &&
              (snp == AU_MEM_SNP_DATA || snp == AU_MEM_SNP_INV);
  t->drs_got = 0;
  t->ndr_got = 0;
  t->m2s_queued = 1;
  t->m2s_sent = 0;
  t->phase = PH_M2S;
  dm.m2s_out++;
  if (front) {
    fifo_push_front(rwd ? &dm.rwd_fifo : &dm.req_fifo, t);
  } else {
    fifo_push(rwd ? &dm.rwd_fifo : &dm.req_fifo, t);
  }
}

static void m2s_send(struct dm_txn *t, int rwd, int opcode, int snp) { m2s_queue(t, rwd, opcode, snp, 0); }

static uint64_t home_delay(void) { return 1 + rng_below((uint64_t)(knob.home_delay > 0 ? knob.home_delay : 1)); }

/* Queue the GO and data of a device request whose data is known */
static void device_answer(struct dm_txn *t) {
  t->phase = PH_GO;
  t->go_time = dm.now + home_delay();
  t->data_time = dm.now + home_delay();
}

/* The reference model keeps the lines of the window; data outside it is not specified */
static int ref_read_begin(uint64_t line) {
  return au_dm_in_window((long long)line) ? au_ref_host_read_begin((long long)line, (long long)dm.now)
                                          : -1;
}

static int ref_write_begin(uint64_t line, const uint64_t *words, uint64_t mask) {
  return au_dm_in_window((long long)line)
             ? au_ref_host_write_begin((long long)line, words, mask, (long long)dm.now)
             : -1;
}

/* Start the transaction at the head of a line */
static void cpu_start(struct dm_txn *t) {
  struct dm_line *dl = t->dl;
  switch (t->kind) {
    case DM_CPU_READ:
      /* hit in the CPU's own cache: any copy, or an owned one for SnpInv */
      if ((dl->cpu != CPU_I && t->snp != 3) || dl->cpu == CPU_M || dl->cpu == CPU_E) {
        int ticket = au_ref_host_read_begin((long long)t->line, (long long)dm.now);
        au_ref_host_read_end(ticket, dl->cpu_words, dl->cpu_poison, (long long)dm.now);
        dm.count_cpu_hit++;
        t->phase = PH_DONE;
      } else {
        if (t->snp == 3) {
          dl->cpu = CPU_I;
        }
        t->ref_ticket = ref_read_begin(t->line);
        m2s_send(t, 0, 0, t->snp);
      }
      break;

    case DM_CPU_INV:
      if (dl->cpu != CPU_I) {
        t->phase = PH_DONE;
      } else {
        m2s_send(t, 0, 1, t->snp);
      }
      break;

    case DM_CPU_WRITE:
      /* a non-caching write drops the CPU's own copy first */
      if (dl->cpu == CPU_M) {
        uint64_t merged[AU_LINE_WORDS];
        memcpy(merged, dl->cpu_words, sizeof(merged));
        merge_words(merged, t->words, t->mask);
        memcpy(t->words, merged, sizeof(merged));
        t->poison = dl->cpu_poison && t->mask != ~0ull;
        t->mask = ~0ull;
      }
      dl->cpu = CPU_I;
      t->ref_ticket = ref_write_begin(t->line, t->words, t->mask);
      m2s_send(t, 1, t->mask == ~0ull ? 0 : 1, 0);
      break;

    case DM_CPU_STORE:
      if (dl->cpu == CPU_E || dl->cpu == CPU_M) {
        int ticket;
        merge_words(dl->cpu_words, t->words, t->mask);
        dl->cpu = CPU_M;
        if (t->mask == ~0ull) {
          dl->cpu_poison = 0;
        }
        ticket = au_ref_host_write_begin((long long)t->line, t->words, t->mask, (long long)dm.now);
        au_ref_host_write_end(ticket, 1, (long long)dm.now);
        t->phase = PH_DONE;
      } else {
        /* take ownership first */
        dl->cpu = CPU_I;
        t->ref_ticket = ref_read_begin(t->line);
        m2s_send(t, 0, 0, 3);
      }
      break;

    case DM_CPU_EVICT:
      if (dl->cpu == CPU_M) {
        memcpy(t->words, dl->cpu_words, sizeof(t->words));
        t->poison = dl->cpu_poison;
        t->mask = ~0ull;
        if (t->poison) {
          dl->poison_allowed = 1;
        }
        dl->cpu = CPU_I;
        m2s_send(t, 1, 0, 0);
      } else {
        dl->cpu = CPU_I;
        t->phase = PH_DONE;
      }
      break;

    default:
      break;
  }
}

static void device_start(struct dm_txn *t) {
  struct dm_line *dl = t->dl;
  int bias = bias_of_line(t->line);

  switch (t->opcode) {
    case AU_D2H_RD_CURR:
    case AU_D2H_RD_OWN:
      if (bias == BIAS_DEVICE) {
        dm_error("%s of line 0x%llx in a device-bias granule", t->opcode == AU_D2H_RD_CURR ? "RdCurr" : "RdOwn",
                 (unsigned long long)t->line);
      }
      t->want_data = 1;
      t->go_op = AU_H2D_GO;
      t->go_state = t->opcode == AU_D2H_RD_CURR ? AU_STATE_I
                                                : (rng_below(2) ? AU_STATE_M : AU_STATE_E);
      if (dl->cpu == CPU_M) {
        memcpy(t->words, dl->cpu_words, sizeof(t->words));
        t->poison = dl->cpu_poison;
        if (t->opcode == AU_D2H_RD_OWN) {
          dl->cpu = CPU_I;
          dl->block_owns = 1;
        }
        device_answer(t);
      } else {
        if (t->opcode == AU_D2H_RD_OWN) {
          dl->cpu = CPU_I;
          dl->block_owns = 1;
        }
        m2s_send(t, 0, 0, 0);
      }
      break;

    case AU_D2H_RD_OWN_NO_DATA:
      dm.count_recall++;
      if (bias != BIAS_TO_DEVICE) {
        dm_error("RdOwnNoData of line 0x%llx while no flip to device bias runs on its granule",
                 (unsigned long long)t->line);
      }
      t->go_op = AU_H2D_GO;
      t->go_state = AU_STATE_E;
      if (dl->cpu == CPU_M) {
        memcpy(t->words, dl->cpu_words, sizeof(t->words));
        t->poison = dl->cpu_poison;
        t->mask = ~0ull;
        t->recall_write = 1;
        dl->cpu = CPU_I;
        m2s_send(t, 1, 0, 0);
      } else {
        dl->cpu = CPU_I;
        device_answer(t);
      }
      break;

    case AU_D2H_ITOM_WR:
    case AU_D2H_DIRTY_EVICT:
      if (bias == BIAS_DEVICE) {
        dm_error("%s of line 0x%llx in a device-bias granule",
                 t->opcode == AU_D2H_ITOM_WR ? "ItoMWr" : "DirtyEvict", (unsigned long long)t->line);
      }
      if (t->opcode == AU_D2H_DIRTY_EVICT && !dl->block_owns) {
        dm_error("DirtyEvict of device-memory line 0x%llx, which the block does not own",
                 (unsigned long long)t->line);
      }
      if (t->opcode == AU_D2H_ITOM_WR) {
        dl->cpu = CPU_I;
      }
      t->go_op = AU_H2D_GO_WRITE_PULL;
      t->go_state = AU_STATE_I;
      t->uqid = au_host_uqid_take ? au_host_uqid_take() : 0;
      if (t->uqid >= 0 && t->uqid < 4096) {
        dm.uqid_owner[t->uqid] = t;
      }
      t->phase = PH_GO;
      t->go_time = dm.now + home_delay();
      break;

    default:
      dm_error("opcode %d for device-memory line 0x%llx, which the block must not send",
               t->opcode, (unsigned long long)t->line);
      t->phase = PH_DONE;
      break;
  }
}

/* Whether a CPU access would now send a caching MemRd (SnpData or SnpInv) */
static int sends_caching_read(const struct dm_txn *t) {
  const struct dm_line *dl = t->dl;
  if (t->kind == DM_CPU_READ) {
    return (t->snp == AU_MEM_SNP_DATA && dl->cpu == CPU_I) ||
           (t->snp == AU_MEM_SNP_INV && dl->cpu != CPU_E && dl->cpu != CPU_M);
  }
  return t->kind == DM_CPU_STORE && dl->cpu != CPU_E && dl->cpu != CPU_M;
}

/* Pick the next transaction of a line: device requests first while the block owns it */
static void line_schedule(struct dm_line *dl) {
  struct dm_txn *next = NULL;
  if (dl->active || dl->bi) {
    return;
  }
  if (dl->block_owns) {
    next = dl->dev_head;
  } else if (dl->dev_head && dl->cpu_head) {
    next = dl->dev_head->seq < dl->cpu_head->seq ? dl->dev_head : dl->cpu_head;
  } else {
    next = dl->dev_head ? dl->dev_head : dl->cpu_head;
  }
  if (!next) {
    return;
  }

  /* While a change of the enable bit waits, the host sends no caching read */
  if (dm.bi_changing && next->kind != DM_DEVICE && sends_caching_read(next)) {
    return;
  }
  dl->active = next;
  if (next->kind == DM_DEVICE) {
    device_start(next);
  } else {
    cpu_start(next);
  }
}

static void txn_done(struct dm_txn *t) {
  struct dm_line *dl = t->dl;
  dm.last_progress = dm.now;
  txn_free(t);
  line_schedule(dl);
}

/* ------------------------------------------------------------------------
 * Setup
 * ------------------------------------------------------------------------ */

static void drop_all(void) {
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      struct dm_txn *t = dl->dev_head;
      while (t) {
        struct dm_txn *next = t->next;
        free(t);
        t = next;
      }
      t = dl->cpu_head;
      while (t) {
        struct dm_txn *next = t->next;
        if (t->kind == DM_CPU_WRITE || t->kind == DM_CPU_EVICT) {
          au_ref_forget_line((long long)t->line);
        }
        free(t);
        t = next;
      }
      dl->dev_head = dl->dev_tail = dl->cpu_head = dl->cpu_tail = dl->active = NULL;
      dl->block_owns = 0;
      dl->bi = NULL;
      dl->bi_answered = 0;
    }
  }
  while (dm.messages) {
    struct dm_txn *next = dm.messages->message_next;
    free(dm.messages);
    dm.messages = next;
  }
  for (int tag = 0; tag < DM_BI_TAGS; tag++) {
    free(dm.bi_owner[tag]);
    dm.bi_owner[tag] = NULL;
  }
  dm.bi_open = 0;
  dm.birsp_count = 0;
  memset(dm.tag_owner, 0, sizeof(dm.tag_owner));
  memset(dm.cqid_owner, 0, sizeof(dm.cqid_owner));
  memset(dm.uqid_owner, 0, sizeof(dm.uqid_owner));
  memset(dm.tickets, 0, sizeof(dm.tickets));
  dm.req_fifo.count = dm.rwd_fifo.count = dm.rsp_fifo.count = dm.data_fifo.count = 0;
  dm.cpu_txns = dm.dev_txns = dm.m2s_out = 0;
  memset(dm.recalls_open, 0, sizeof(dm.recalls_open));
  dm.recalls_total = 0;
  dm.last_progress = dm.now;
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct mem_line *m = dm.mem_hash[slot]; m; m = m->hash_next) {
      m->write_pending = 0;
    }
  }
}

void au_dm_init(unsigned int seed) {
  drop_all();
  dm.rng = au_splitmix64(0xD3A0ull ^ ((uint64_t)seed << 24));
  dm.errors = 0;
  dm.count_bisnp = dm.count_birsp = dm.count_bi_conflict = dm.count_bi_ack = 0;
  dm.count_bi_writeback = dm.count_bi_stale = dm.count_bi_wrong = 0;
  dm.count_cmp_s = dm.count_cmp_e = 0;
  memset(dm.count_bisnp_by, 0, sizeof(dm.count_bisnp_by));
  memset(dm.count_birsp_by, 0, sizeof(dm.count_birsp_by));
  memset(dm.bias, BIAS_HOST, sizeof(dm.bias));
}

/*
 * Core reset: M2S and device requests in flight are lost, and the registers
 * return to their reset values, so the window is empty until it is set again.
 */
void au_dm_reset(void) {
  drop_all();
  dm.bi_changing = 0;
  memset(dm.bias, BIAS_HOST, sizeof(dm.bias));
  dm.m2s_req_held = 0;
  dm.m2s_rwd_held = 0;
  if (dm.configured) {
    dm.configured = 0;
    if (au_host_dm_window) {
      au_host_dm_window(0, 0);
    }
  }
}

int au_dm_knob(const char *name, long long value) {
  static const struct {
    const char *name;
    long long *field;
  } table[] = {{"cpu_rate", &knob.cpu_rate},     {"cpu_base", &knob.cpu_base},
               {"cpu_lines", &knob.cpu_lines},   {"cpu_max", &knob.cpu_max},
               {"cpu_rd_data", &knob.rd_data},   {"cpu_rd_inv", &knob.rd_inv},
               {"cpu_rd_cur", &knob.rd_cur},     {"cpu_mem_inv", &knob.mem_inv},
               {"cpu_wr_full", &knob.write_full}, {"cpu_wr_partial", &knob.write_partial},
               {"cpu_store", &knob.store},       {"cpu_evict", &knob.evict},
               {"home_delay", &knob.home_delay}, {"mem_err_pm", &knob.mem_err_pct},
               {"dm_verbose", &knob.verbose},     {"go_hold_base", &knob.go_hold_base},
               {"go_hold_lines", &knob.go_hold_lines}, {"bi_rtt", &knob.bi_rtt},
               {"bi_jitter", &knob.bi_jitter}};
  if (strcmp(name, "bi_enable") == 0) {
    au_dm_bi_enable(value != 0);
    return 0;
  }
  for (size_t i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    if (strcmp(name, table[i].name) == 0) {
      *table[i].field = value;
      return 0;
    }
  }
  dm_error("unknown knob %s", name);
  return -1;
}

/* ------------------------------------------------------------------------
 * CPU accesses
 * ------------------------------------------------------------------------ */

static void cpu_enqueue(struct dm_txn *t) { line_schedule(t->dl); }

/* Read of a window line with snoop type snp (MemSnp encoding: 1 data, 2 cur, 3 inv) */
void au_dm_cpu_read(long long line, int snp) {
  struct dm_txn *t = txn_new(DM_CPU_READ, (uint64_t)line);
  t->snp = snp;
  cpu_enqueue(t);
}

/* MemInv of a window line with snoop type snp (0 none, 1 data, 2 cur, 3 inv) */
void au_dm_cpu_inv_snp(long long line, int snp) {
  struct dm_txn *t = txn_new(DM_CPU_INV, (uint64_t)line);
  t->snp = snp;
  cpu_enqueue(t);
}

void au_dm_cpu_inv(long long line) { au_dm_cpu_inv_snp(line, 3); }

/* Non-caching write of random bytes under mask (MemWr for a full mask, else MemWrPtl) */
void au_dm_cpu_write(long long line, long long mask) {
  struct dm_txn *t = txn_new(DM_CPU_WRITE, (uint64_t)line);
  random_words(t->words);
  t->mask = (uint64_t)mask;
  cpu_enqueue(t);
}

/* Store into the CPU's own copy, taking ownership with a SnpInv read first */
void au_dm_cpu_store(long long line, long long mask) {
  struct dm_txn *t = txn_new(DM_CPU_STORE, (uint64_t)line);
  random_words(t->words);
  t->mask = (uint64_t)mask;
  cpu_enqueue(t);
}

void au_dm_cpu_evict(long long line) { cpu_enqueue(txn_new(DM_CPU_EVICT, (uint64_t)line)); }

/*
 * Read of a line whose recall waits for its GO, sent ahead of that GO. The GO
 * then waits for the read's S2M answer, as host guarantee 7 allows. Returns 0
 * and sends nothing unless the line's recall is held before its GO.
 */
int au_dm_cpu_read_before_go(long long line, int snp) {
  struct dm_line *dl = dm_line_find((uint64_t)line, 0);
  struct dm_txn *recall = dl ? dl->active : NULL;
  struct dm_txn *t;
  if (dm.bi_changing || !recall || recall->kind != DM_DEVICE ||
      recall->opcode != AU_D2H_RD_OWN_NO_DATA ||
      recall->phase != PH_GO || recall->go_queued || recall->read_ahead || dl->cpu_head) {
    return 0;
  }
  t = txn_new(DM_CPU_READ, (uint64_t)line);
  t->snp = snp;
  t->ahead_of = recall;
  recall->read_ahead = t;
  t->ref_ticket = ref_read_begin(t->line);
  m2s_send(t, 0, 0, snp);
  return 1;
}

/* A CPU access of a line the CPU does not cache, kept out of the line's queue */
static struct dm_txn *detached_new(int kind, uint64_t line) {
  struct dm_txn *t = (struct dm_txn *)calloc(1, sizeof(*t));
  t->kind = kind;
  t->line = line;
  t->dl = dm_line_find(line, 1);
  t->seq = dm.seq++;
  t->created = dm.now;
  t->cqid = -1;
  t->uqid = -1;
  t->tag = -1;
  t->ref_ticket = -1;
  t->detached = 1;
  note_first_open();
  dm.cpu_txns++;
  if (t->dl->cpu != CPU_I) {
    dm_error("access of line 0x%llx sent beside others while the CPU caches the line",
             (unsigned long long)line);
  }
  return t;
}

/*
 * Non-caching MemRd (snp 0 or 2) or MemWr/MemWrPtl sent at once, ahead of the
 * queued M2S messages of its channel and beside the line's other accesses,
 * so that a read and a write of one line can cross the port a few cycles
 * apart. Both may be outstanding together, and the reference model takes
 * either order.
 */
void au_dm_cpu_read_now(long long line, int snp) {
  struct dm_txn *t;
  if (snp == AU_MEM_SNP_DATA || snp == AU_MEM_SNP_INV) {
    dm_error("caching read of line 0x%llx asked to be sent beside other accesses",
             (unsigned long long)line);
    return;
  }
  t = detached_new(DM_CPU_READ, (uint64_t)line);
  t->snp = snp;
  t->phase = PH_M2S;
  t->ref_ticket = ref_read_begin(t->line);
  m2s_queue(t, 0, AU_MEM_RD, snp, 1);
}

void au_dm_cpu_write_now(long long line, long long mask) {
  struct dm_txn *t = detached_new(DM_CPU_WRITE, (uint64_t)line);
  random_words(t->words);
  t->mask = (uint64_t)mask;
  t->ref_ticket = ref_write_begin(t->line, t->words, t->mask);
  m2s_queue(t, 1, t->mask == ~0ull ? 0 : 1, AU_MEM_SNP_NONE, 1);
}

/*
 * M2S message with an opcode the interface leaves unused. The block must drop
 * it and send no S2M answer, so its tag stays taken and any answer that names
 * it is an error. The data of a request with data is random. Returns the tag.
 */
int au_dm_m2s_unused(int rwd, int opcode, int snp, long long line, long long mask) {
  struct dm_txn *t = (struct dm_txn *)calloc(1, sizeof(*t));
  t->kind = DM_UNUSED;
  t->line = (uint64_t)line;
  t->dl = dm_line_find((uint64_t)line, 1);
  t->seq = dm.seq++;
  t->created = dm.now;
  t->cqid = -1;
  t->uqid = -1;
  t->tag = -1;
  t->ref_ticket = -1;
  t->mask = (uint64_t)mask;
  random_words(t->words);
  t->message_next = dm.messages;
  dm.messages = t;
  m2s_send(t, rwd, opcode, snp);
  return t->tag;
}

/* Write back and drop every line the CPU caches */
void au_dm_cpu_flush(void) {
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      if (dl->cpu != CPU_I || dl->cpu_head) {
        au_dm_cpu_evict((long long)dl->addr);
      }
    }
  }
}

/* Lines of a granule that the CPU caches */
int au_dm_cpu_copies(long long granule) {
  int copies = 0;
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      if (dl->cpu != CPU_I && au_dm_in_window((long long)dl->addr) &&
          granule_of(dl->addr) == (uint64_t)granule) {
        copies++;
      }
    }
  }
  return copies;
}

int au_dm_cpu_state(long long line) {
  struct dm_line *dl = dm_line_find((uint64_t)line, 0);
  return dl ? dl->cpu : CPU_I;
}

/* A read of the line may return poison from now on */
void au_dm_allow_poison(long long line) { dm_line_find((uint64_t)line, 1)->poison_allowed = 1; }

static void cpu_generate(void) {
  long long total = knob.rd_data + knob.rd_inv + knob.rd_cur + knob.mem_inv + knob.write_full +
                    knob.write_partial + knob.store + knob.evict;
  long long roll;
  uint64_t line;
  struct dm_line *dl;
  if (!knob.cpu_rate || !knob.cpu_lines || dm.cpu_txns >= knob.cpu_max || total <= 0 ||
      (long long)rng_below(1000) >= knob.cpu_rate) {
    return;
  }
  line = (uint64_t)knob.cpu_base + rng_below((uint64_t)knob.cpu_lines);
  if (!au_dm_in_window((long long)line)) {
    return;
  }
  dl = dm_line_find(line, 1);
  if (dl->cpu_head || dl->block_owns) {
    return;
  }
  roll = (long long)rng_below((uint64_t)total);
  if ((roll -= knob.rd_data) < 0) {
    au_dm_cpu_read((long long)line, 1);
  } else if ((roll -= knob.rd_inv) < 0) {
    au_dm_cpu_read((long long)line, 3);
  } else if ((roll -= knob.rd_cur) < 0) {
    au_dm_cpu_read((long long)line, 2);
  } else if ((roll -= knob.mem_inv) < 0) {
    if (dl->cpu == CPU_I) {
      au_dm_cpu_inv((long long)line);
    }
  } else if ((roll -= knob.write_full) < 0) {
    au_dm_cpu_write((long long)line, -1);
  } else if ((roll -= knob.write_partial) < 0) {
    au_dm_cpu_write((long long)line, (long long)(rng_next() | 1u) & 0x7FFFFFFFFFFFFFFFll);
  } else if ((roll -= knob.store) < 0) {
    au_dm_cpu_store((long long)line, (long long)(rng_next() | 1u));
  } else {
    au_dm_cpu_evict((long long)line);
  }
}

/* ------------------------------------------------------------------------
 * Requests of the block to device-memory lines (called by the host model)
 * ------------------------------------------------------------------------ */

void au_dm_d2h_req(int opcode, int cqid, unsigned long long line) {
  struct dm_txn *t;
  dm.count_dev_req++;
  dm.last_progress = dm.now;
  dm_trace("D2H req opcode %d cqid 0x%x line 0x%llx", opcode, cqid, line);
  if (cqid >= 0 && cqid < 4096 && dm.cqid_owner[cqid]) {
    dm_error("D2H request reuses CQID 0x%x of an unfinished device-memory request", cqid);
  }
  if (knob.bi_enable && !dm.bi_changing) {
    dm_error("D2H request opcode %d to device-memory line 0x%llx while back-invalidate is on",
             opcode, line);
  }
  recall_track(opcode, line);
  t = txn_new(DM_DEVICE, line);
  t->opcode = opcode;
  t->cqid = cqid;
  if (cqid >= 0 && cqid < 4096) {
    dm.cqid_owner[cqid] = t;
  }
  line_schedule(t->dl);
}

/* Pull data for a GO-WritePull of a device-memory line */
void au_dm_pull_data(int uqid, int bogus, int poison, const uint64_t *words) {
  struct dm_txn *t = (uqid >= 0 && uqid < 4096) ? dm.uqid_owner[uqid] : NULL;
  if (!t || t->phase != PH_PULL) {
    dm_error("pull data for UQID 0x%x, which no device-memory write-pull waits for", uqid);
    return;
  }
  dm.uqid_owner[uqid] = NULL;
  if (au_host_uqid_give) {
    au_host_uqid_give(uqid);
  }
  if (bogus) {
    dm_error("bogus pull data for device-memory line 0x%llx", (unsigned long long)t->line);
  }
  if (poison) {
    t->dl->poison_allowed = 1;
  }
  memcpy(t->words, words, sizeof(t->words));
  t->poison = poison;
  t->mask = ~0ull;
  t->pull_got = 1;
  m2s_send(t, 1, 0, 0);
}

int au_dm_h2d_rsp_pop(int *opcode, int *state, int *cqid, int *uqid) {
  struct dm_txn *t = fifo_pop(&dm.rsp_fifo);
  if (!t) {
    return 0;
  }
  *opcode = t->go_op;
  *state = t->go_state;
  *cqid = t->cqid;
  *uqid = t->uqid < 0 ? 0 : t->uqid;
  t->go_sent = 1;
  if (t->kind == DM_DEVICE && t->opcode == AU_D2H_RD_OWN_NO_DATA) {
    recall_go(t->line);
  }
  dm.last_progress = dm.now;
  if (t->cqid >= 0 && dm.cqid_owner[t->cqid] == t && !t->want_data) {
    dm.cqid_owner[t->cqid] = NULL;
  }
  dm_trace("H2D rsp op %d state %d cqid 0x%x line 0x%llx", *opcode, *state, *cqid,
           (unsigned long long)t->line);
  if (t->go_op == AU_H2D_GO_WRITE_PULL) {
    t->phase = PH_PULL;
  } else if (!t->want_data || t->data_sent) {
    txn_done(t);
  }
  return 1;
}

int au_dm_h2d_data_pop(int *cqid, int *poison, svBitVecVal *data) {
  struct dm_txn *t = fifo_pop(&dm.data_fifo);
  if (!t) {
    return 0;
  }
  *cqid = t->cqid;
  *poison = t->poison;
  words_to_vec32(t->words, data);
  t->data_sent = 1;
  dm.last_progress = dm.now;
  if (t->go_sent) {
    txn_done(t);
  }
  return 1;
}

/* ------------------------------------------------------------------------
 * M2S and S2M (called by the channel model)
 * ------------------------------------------------------------------------ */

int au_dm_m2s_req_pop(int *opcode, int *snp, int *tag, long long *line) {
  struct dm_txn *t = fifo_pop(&dm.req_fifo);
  if (!t) {
    return 0;
  }
  *opcode = t->m2s_opcode;
  *snp = t->m2s_snp;
  *tag = t->tag;
  *line = (long long)t->line;
  t->m2s_sent = 1;
  t->m2s_sent_at = dm.now;
  dm.count_m2s_req++;
  dm_trace("M2S req %s tag 0x%x line 0x%llx", m2s_name(t), t->tag, (unsigned long long)t->line);

  if (t->kind == DM_UNUSED) {
    return 1;
  }

  /* the ack of a BIConflict must follow the Cmp of a caching read sent ahead of it */
  if (t->kind == DM_BI_CONFLICT) {
    for (struct dm_txn *r = t->dl->cpu_head; r; r = r->next) {
      if (r->bi_cmp && r->m2s_sent && !r->ndr_got && r->phase == PH_M2S) {
        t->guard = r;
      }
    }
    return 1;
  }

  /* a caching read or MemInv turns the granule to host bias or cancels a flip to device bias */
  if ((t->m2s_snp == 1 || t->m2s_snp == 3) &&
      au_dm_in_window((long long)t->line)) {
    uint64_t granule = granule_of(t->line);
    if (granule < DM_MAX_GRANULES) {
      /* a read that waits for a flip to host bias may cancel a flip to device bias of another
         granule while the home's intake is stalled */
      if (dm.bias[granule] == BIAS_DEVICE || dm.bias[granule] == BIAS_TO_HOST) {
        t->flip_wait = 1;
      }
      if (dm.bias[granule] == BIAS_DEVICE) {
        dm.bias[granule] = BIAS_TO_HOST;
      } else if (dm.bias[granule] == BIAS_TO_DEVICE) {
        dm.cancel_seen[granule] = 1;
      }
    }
  }
  return 1;
}

int au_dm_m2s_rwd_pop(int *opcode, int *snp, int *tag, long long *line, int *poison,
                      long long *mask, svBitVecVal *data) {
  struct dm_txn *t = fifo_pop(&dm.rwd_fifo);
  if (!t) {
    return 0;
  }
  *opcode = t->m2s_opcode;
  *snp = t->m2s_snp;
  *tag = t->tag;
  *line = (long long)t->line;
  *poison = t->poison;
  *mask = (long long)t->mask;
  words_to_vec32(t->words, data);
  t->m2s_sent = 1;
  t->m2s_sent_at = dm.now;
  dm.count_m2s_rwd++;
  dm_trace("M2S rwd %s tag 0x%x line 0x%llx mask %016llx", t->m2s_opcode ? "MemWrPtl" : "MemWr",
           t->tag, (unsigned long long)t->line, (unsigned long long)t->mask);
  return 1;
}

static struct dm_txn *s2m_find(int tag, const char *what) {
  struct dm_txn *t = (tag >= 0 && tag < DM_TAGS) ? dm.tag_owner[tag] : NULL;
  if (!t || !t->m2s_sent) {
    dm_error("S2M %s with tag 0x%x, which no M2S request waits for", what, tag);
    return NULL;
  }
  return t;
}

static void s2m_free(struct dm_txn *t) {
  dm.tag_owner[t->tag] = NULL;
  dm.m2s_out--;
}

static const char *m2s_name(const struct dm_txn *t) {
  static const char *const snoop[4] = {"", " SnpData", " SnpCur", " SnpInv"};
  static char text[48];
  if (t->kind == DM_UNUSED) {
    snprintf(text, sizeof(text), "unused %s opcode %d, snoop type %d",
             t->m2s_rwd ? "request-with-data" : "request", t->m2s_opcode, t->m2s_snp);
    return text;
  }
  if (t->m2s_rwd) {
    return t->m2s_opcode ? "MemWrPtl" : "MemWr";
  }
  if (t->m2s_opcode == AU_MEM_BI_CONFLICT) {
    return "BIConflict";
  }
  snprintf(text, sizeof(text), "%s%s", t->m2s_opcode == AU_MEM_INV ? "MemInv" : "MemRd",
           snoop[t->m2s_snp & 3]);
  return text;
}

static void bi_conflict_acked(struct dm_txn *c);
static void bi_writeback_done(struct dm_txn *w);

/* A caching MemRd with back-invalidate on has its DRS and its Cmp: install the copy */
static void bi_read_complete(struct dm_txn *t) {
  struct dm_line *dl = t->dl;
  s2m_free(t);
  if (t->kind == DM_CPU_READ) {
    memcpy(dl->cpu_words, t->fill_words, sizeof(dl->cpu_words));
    dl->cpu_poison = t->fill_poison;
    dl->cpu = t->cmp_state == AU_CMP_E ? CPU_E : CPU_S;
  } else if (t->kind == DM_CPU_STORE) {
    int ticket;
    memcpy(dl->cpu_words, t->fill_words, sizeof(dl->cpu_words));
    dl->cpu_poison = t->fill_poison;
    merge_words(dl->cpu_words, t->words, t->mask);
    if (t->mask == ~0ull) {
      dl->cpu_poison = 0;
    }
    dl->cpu = CPU_M;
    ticket = au_ref_host_write_begin((long long)t->line, t->words, t->mask, (long long)dm.now);
    au_ref_host_write_end(ticket, 1, (long long)dm.now);
  }
  txn_done(t);
}

/* Cmp-S, Cmp-E (or a wrong plain Cmp) of a caching MemRd with back-invalidate on */
static const char *ndr_name(int opcode) {
  switch (opcode) {
    case AU_CMP:
      return "Cmp";
    case AU_CMP_S:
      return "Cmp-S";
    case AU_CMP_E:
      return "Cmp-E";
    default:
      return "BIConflictAck";
  }
}

static void bi_read_cmp(struct dm_txn *t, int opcode) {
  int expected;
  if (t->ndr_got) {
    dm_error("second S2M NDR for %s of line 0x%llx (tag 0x%x)", m2s_name(t),
             (unsigned long long)t->line, t->tag);
    return;
  }
  t->ndr_got = 1;

  /* the grant follows the snoop type alone: Cmp-S for SnpData, Cmp-E for SnpInv */
  expected = t->m2s_snp == AU_MEM_SNP_INV ? AU_CMP_E : AU_CMP_S;
  if (opcode != expected) {
    dm_error("S2M NDR %s answers %s of line 0x%llx (tag 0x%x) with back-invalidate on, "
             "expected %s", ndr_name(opcode), m2s_name(t), (unsigned long long)t->line, t->tag,
             ndr_name(expected));
    opcode = expected;
  }
  if (opcode == AU_CMP_S) {
    dm.count_cmp_s++;
  } else {
    dm.count_cmp_e++;
  }
  t->cmp_state = opcode;
  bi_release_guards(t);
  if (t->drs_got) {
    bi_read_complete(t);
  }
}

void au_dm_s2m_ndr(int opcode, int tag) {
  struct dm_txn *t;
  dm.count_ndr++;
  dm.last_progress = dm.now;
  dm_trace("S2M NDR %d tag 0x%x", opcode, tag);
  t = s2m_find(tag, "NDR");
  if (!t) {
    return;
  }
  if (t->kind == DM_UNUSED) {
    dm_error("S2M NDR opcode %d answers the M2S %s of line 0x%llx (tag 0x%x), which must be "
             "dropped", opcode, m2s_name(t), (unsigned long long)t->line, tag);
    return;
  }

  /* back-invalidate messages of the host */
  if (t->kind == DM_BI_CONFLICT) {
    if (opcode != AU_BI_CONFLICT_ACK) {
      dm_error("S2M NDR opcode %d answers the BIConflict of line 0x%llx (tag 0x%x), expected "
               "BIConflictAck", opcode, (unsigned long long)t->line, tag);
    }
    bi_conflict_acked(t);
    return;
  }
  if (opcode == AU_BI_CONFLICT_ACK) {
    dm_error("BIConflictAck with tag 0x%x, which names %s of line 0x%llx and no BIConflict", tag,
             m2s_name(t), (unsigned long long)t->line);
    return;
  }
  if (t->kind == DM_BI_WRITEBACK) {
    if (opcode != AU_CMP) {
      dm_error("S2M NDR opcode %d answers the write-back of line 0x%llx for a BISnp, expected Cmp",
               opcode, (unsigned long long)t->line);
    }
    bi_writeback_done(t);
    return;
  }
  if (t->bi_cmp) {
    bi_read_cmp(t, opcode);
    return;
  }

  s2m_free(t);
  if (!t->m2s_rwd && t->m2s_opcode == 0 && opcode == AU_CMP) {
    dm_error("S2M NDR answers MemRd of line 0x%llx (tag 0x%x), which needs a DRS",
             (unsigned long long)t->line, tag);
  }
  if (opcode != AU_CMP) {
    dm_error("S2M NDR %s answers %s of line 0x%llx, expected Cmp%s",
             opcode == AU_CMP_S ? "Cmp-S" : "Cmp-E", m2s_name(t), (unsigned long long)t->line,
             knob.bi_enable ? "" : " (back-invalidate is off)");
  }
  if (!t->m2s_rwd && (t->m2s_snp == 1 || t->m2s_snp == 3) && au_dm_in_window((long long)t->line)) {
    uint64_t granule = granule_of(t->line);
    if (granule < DM_MAX_GRANULES && dm.bias[granule] == BIAS_TO_HOST) {
      dm.bias[granule] = BIAS_HOST;
    }
  }
  if (t->ref_ticket >= 0) {
    au_ref_host_write_end(t->ref_ticket, 1, (long long)dm.now);
    t->ref_ticket = -1;
  }
  if (t->kind == DM_DEVICE) {
    if (t->opcode == AU_D2H_DIRTY_EVICT) {
      t->dl->block_owns = 0;
    }
    if (t->recall_write) {
      t->recall_write = 0;
      device_answer(t);
      return;
    }
    txn_done(t);
    return;
  }
  txn_done(t);
}

void au_dm_s2m_drs(int tag, int poison, const svBitVecVal *data) {
  struct dm_txn *t;
  uint64_t words[AU_LINE_WORDS];
  dm.count_drs++;
  dm.last_progress = dm.now;
  if (poison) {
    dm.count_drs_poison++;
  }
  au_vec_to_words(data, words);
  dm_trace("S2M DRS tag 0x%x poison %d word0 %016llx", tag, poison, (unsigned long long)words[0]);
  t = s2m_find(tag, "DRS");
  if (!t) {
    return;
  }
  if (t->kind == DM_UNUSED) {
    dm_error("S2M DRS answers the M2S %s of line 0x%llx (tag 0x%x), which must be dropped",
             m2s_name(t), (unsigned long long)t->line, tag);
    return;
  }
  if (t->kind == DM_BI_CONFLICT || t->kind == DM_BI_WRITEBACK) {
    dm_error("S2M DRS answers %s of line 0x%llx (tag 0x%x)", m2s_name(t),
             (unsigned long long)t->line, tag);
    return;
  }
  if (t->bi_cmp && t->drs_got) {
    dm_error("second S2M DRS for %s of line 0x%llx (tag 0x%x)", m2s_name(t),
             (unsigned long long)t->line, tag);
    return;
  }
  if (!t->bi_cmp) {
    s2m_free(t);
  }
  if (t->m2s_rwd || t->m2s_opcode != 0) {
    dm_error("S2M DRS answers a request without data of line 0x%llx (tag 0x%x)",
             (unsigned long long)t->line, tag);
    txn_done(t);
    return;
  }
  if (!au_dm_in_window((long long)t->line)) {
    /* outside the window: poison and zero data */
    int zero = 1;
    for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
      zero &= words[i] == 0;
    }
    if (!poison || !zero) {
      dm_error("S2M DRS of line 0x%llx outside the window has poison %d and %s data", 
               (unsigned long long)t->line, poison, zero ? "zero" : "nonzero");
    }
  } else if (poison && !t->dl->poison_allowed) {
    dm_error("S2M DRS of line 0x%llx carries poison, but no error was injected on it",
             (unsigned long long)t->line);
  }

  /* a caching read has made the granule host bias by the time its data returns */
  if ((t->m2s_snp == 1 || t->m2s_snp == 3) && au_dm_in_window((long long)t->line)) {
    uint64_t granule = granule_of(t->line);
    if (granule < DM_MAX_GRANULES && dm.bias[granule] == BIAS_TO_HOST) {
      dm.bias[granule] = BIAS_HOST;
    }
  }

  if (t->kind == DM_DEVICE) {
    memcpy(t->words, words, sizeof(words));
    t->poison = poison;
    device_answer(t);
    return;
  }

  if (t->ref_ticket >= 0) {
    int wrong = au_ref_host_read_end(t->ref_ticket, words, poison, (long long)dm.now);
    if (wrong) {
      printf("au_dm: %s of line 0x%llx (tag 0x%x) sent at cycle %llu and answered at cycle %llu "
             "returned %d bytes that no write allows\n", m2s_name(t), (unsigned long long)t->line,
             tag, (unsigned long long)t->m2s_sent_at, (unsigned long long)dm.now, wrong);
    }
    t->ref_ticket = -1;
  }

  /* with back-invalidate on, a caching read also waits for its Cmp-S or Cmp-E */
  if (t->bi_cmp) {
    t->drs_got = 1;
    memcpy(t->fill_words, words, sizeof(words));
    t->fill_poison = poison;
    if (t->ndr_got) {
      bi_read_complete(t);
    }
    return;
  }

  if (t->kind == DM_CPU_READ && (t->snp == 1 || t->snp == 3)) {
    struct dm_line *dl = t->dl;
    memcpy(dl->cpu_words, words, sizeof(words));
    dl->cpu_poison = poison;
    dl->cpu = t->snp == 3 ? CPU_E : CPU_S;
  } else if (t->kind == DM_CPU_STORE) {
    struct dm_line *dl = t->dl;
    int ticket;
    memcpy(dl->cpu_words, words, sizeof(words));
    dl->cpu_poison = poison;
    merge_words(dl->cpu_words, t->words, t->mask);
    if (t->mask == ~0ull) {
      dl->cpu_poison = 0;
    }
    dl->cpu = CPU_M;
    ticket = au_ref_host_write_begin((long long)t->line, t->words, t->mask, (long long)dm.now);
    au_ref_host_write_end(ticket, 1, (long long)dm.now);
  }
  txn_done(t);
}

/* ------------------------------------------------------------------------
 * Back-invalidate
 * ------------------------------------------------------------------------ */

static const char *bisnp_name(int opcode) {
  switch (opcode) {
    case AU_BISNP_CUR:
      return "BISnpCur";
    case AU_BISNP_DATA:
      return "BISnpData";
    case AU_BISNP_INV:
      return "BISnpInv";
    default:
      return "BISnp(bad opcode)";
  }
}

static const char *birsp_name(int opcode) {
  switch (opcode) {
    case AU_BIRSP_I:
      return "BIRspI";
    case AU_BIRSP_S:
      return "BIRspS";
    default:
      return "BIRspE";
  }
}

static uint64_t bi_latency(void) {
  long long value = knob.bi_rtt;
  if (knob.bi_jitter > 0) {
    value += (long long)rng_below((uint64_t)(2 * knob.bi_jitter + 1)) - knob.bi_jitter;
  }
  return value < 1 ? 1 : (uint64_t)value;
}

static void birsp_push(int opcode, int tag, struct dm_bi *bi) {
  struct birsp_entry *e;
  if (dm.birsp_count == DM_FIFO) {
    dm_error("internal: BIRsp queue overflow");
    return;
  }
  e = &dm.birsp[(dm.birsp_head + dm.birsp_count) % DM_FIFO];
  e->opcode = opcode;
  e->tag = tag;
  e->bi = bi;
  dm.birsp_count++;
}

/* A BIConflict or write-back of the host, outside the line's order of CPU accesses */
static struct dm_txn *bi_message(int kind, uint64_t line, struct dm_bi *bi) {
  struct dm_txn *t = (struct dm_txn *)calloc(1, sizeof(*t));
  t->kind = kind;
  t->line = line;
  t->dl = dm_line_find(line, 1);
  t->seq = dm.seq++;
  t->created = dm.now;
  t->cqid = -1;
  t->uqid = -1;
  t->tag = -1;
  t->ref_ticket = -1;
  t->bi = bi;
  t->message_next = dm.messages;
  dm.messages = t;
  return t;
}

static void bi_message_free(struct dm_txn *t) {
  struct dm_txn **link = &dm.messages;
  while (*link && *link != t) {
    link = &(*link)->message_next;
  }
  if (*link) {
    *link = t->message_next;
  }
  free(t);
}

/* The BIConflicts that a caching read's Cmp must precede no longer wait for it */
static void bi_release_guards(struct dm_txn *t) {
  for (struct dm_txn *m = dm.messages; m; m = m->message_next) {
    if (m->guard == t) {
      m->guard = NULL;
    }
  }
}

static void bi_send_conflict(uint64_t line, struct dm_bi *bi) {
  struct dm_txn *c = bi_message(DM_BI_CONFLICT, line, bi);
  dm.count_bi_conflict++;
  m2s_send(c, 0, AU_MEM_BI_CONFLICT, AU_MEM_SNP_NONE);
  if (bi) {
    bi->conflict = c;
  }
}

/* The host's own M2S request to the line that has not been answered */
static struct dm_txn *bi_outstanding_request(struct dm_line *dl) {
  for (struct dm_txn *t = dl->cpu_head; t; t = t->next) {
    if (t->m2s_queued && t->phase == PH_M2S) {
      return t;
    }
  }
  for (struct dm_txn *t = dl->dev_head; t; t = t->next) {
    if (t->m2s_queued && t->phase == PH_M2S) {
      return t;
    }
  }
  return NULL;
}

static void bi_send_writeback(struct dm_bi *bi) {
  bi->writeback_held = 0;
  dm.count_bi_writeback++;
  m2s_send(bi->writeback, 1, 0, AU_MEM_SNP_NONE);
}

/* Apply the BISnp to the host's copy and pick the answer */
static void bi_decide(struct dm_bi *bi) {
  struct dm_line *dl = bi->dl;
  int state = dl->cpu;
  int keep;
  int rsp;

  if (bi->crossing) {
    bi->crossing->crossed_by = NULL;
    bi->crossing = NULL;
  }
  switch (bi->opcode) {
    case AU_BISNP_CUR:
      keep = state == CPU_M ? CPU_E : state;
      break;
    case AU_BISNP_DATA:
      keep = state == CPU_I ? CPU_I : CPU_S;
      break;
    default:
      keep = CPU_I;
      break;
  }
  rsp = keep == CPU_I ? AU_BIRSP_I : keep == CPU_S ? AU_BIRSP_S : AU_BIRSP_E;

  /* a deliberately wrong answer states the copy the host then keeps */
  if (bi->opcode == AU_BISNP_INV && dl->bi_inject_rsp) {
    rsp = dl->bi_inject_rsp;
    dl->bi_inject_rsp = 0;
    dm.count_bi_wrong++;
    if (state != CPU_I) {
      keep = (rsp == AU_BIRSP_S || state == CPU_S) ? CPU_S : CPU_E;
    }
  }
  bi->rsp_opcode = rsp;

  /* write a dirty copy back first */
  if (state == CPU_M) {
    struct dm_txn *w = bi_message(DM_BI_WRITEBACK, bi->line, bi);
    memcpy(w->words, dl->cpu_words, sizeof(w->words));
    w->poison = dl->cpu_poison;
    w->mask = ~0ull;
    if (w->poison) {
      dl->poison_allowed = 1;
    }
    bi->writeback = w;
    bi->phase = BI_WRITEBACK;
    if (dl->bi_hold_writeback) {
      dl->bi_hold_writeback = 0;
      bi->writeback_held = 1;
    } else {
      bi_send_writeback(bi);
    }
  } else {
    bi->phase = BI_ANSWER;
  }
  dl->cpu = keep;
  dm_trace("%s tag 0x%x line 0x%llx finds the host in state %d, keeps %d, answers %s",
           bisnp_name(bi->opcode), bi->tag, (unsigned long long)bi->line, state, keep,
           birsp_name(rsp));
}

/*
 * Go on once the conflict is resolved: the host's own write must have its
 * Cmp, and a caching read whose Cmp came before the ack must have brought its
 * copy, before the BISnp applies
 */
static void bi_progress(struct dm_bi *bi) {
  if (bi->phase != BI_CONFLICT || !bi->ack_got) {
    return;
  }
  if (bi->crossing && (bi->crossing_write || (bi->crossing_caching && !bi->ack_early))) {
    return;
  }
  bi_decide(bi);
}

static void bi_request_gone(struct dm_txn *t) {
  struct dm_bi *bi = t->crossed_by;
  t->crossed_by = NULL;
  bi->crossing = NULL;
  bi_progress(bi);
}

static void bi_conflict_acked(struct dm_txn *c) {
  struct dm_bi *bi = c->bi;
  dm.count_bi_ack++;
  if (c->guard) {
    dm_error("BIConflictAck of line 0x%llx (tag 0x%x) before the Cmp of %s (tag 0x%x), which was "
             "sent ahead of the BIConflict", (unsigned long long)c->line, c->tag,
             m2s_name(c->guard), c->guard->tag);
  }
  s2m_free(c);
  if (bi) {
    bi->conflict = NULL;
    bi->ack_got = 1;
    bi->ack_early = c->guard != NULL;
  }
  bi_message_free(c);
  if (bi) {
    bi_progress(bi);
  }
}

static void bi_writeback_done(struct dm_txn *w) {
  struct dm_bi *bi = w->bi;
  s2m_free(w);
  bi->writeback = NULL;
  bi->phase = BI_ANSWER;
  bi_message_free(w);
}

void au_dm_s2m_bisnp(int opcode, int tag, long long line_addr) {
  uint64_t line = (uint64_t)line_addr;
  struct dm_line *dl = NULL;
  struct dm_bi *bi;
  struct dm_txn *crossing;

  dm.count_bisnp++;
  dm.last_progress = dm.now;
  dm_trace("S2M %s tag 0x%x line 0x%llx", bisnp_name(opcode), tag, (unsigned long long)line);
  if (tag < 0 || tag >= DM_BI_TAGS) {
    dm_error("BISnp of line 0x%llx with BI tag 0x%x out of range", (unsigned long long)line, tag);
    return;
  }
  if (dm.bi_owner[tag]) {
    dm_error("BISnp of line 0x%llx reuses BI tag 0x%x of the unanswered BISnp of line 0x%llx",
             (unsigned long long)line, tag, (unsigned long long)dm.bi_owner[tag]->line);
    return;
  }
  if (opcode >= AU_BISNP_CUR && opcode <= AU_BISNP_INV) {
    dm.count_bisnp_by[opcode]++;
  }

  /* messages the block must not send; each is still answered once, with BIRspI */
  if (!knob.bi_enable && !dm.bi_changing) {
    dm_error("%s of line 0x%llx while back-invalidate is off", bisnp_name(opcode),
             (unsigned long long)line);
  }
  if (opcode < AU_BISNP_CUR || opcode > AU_BISNP_INV) {
    dm_error("BISnp opcode %d for line 0x%llx", opcode, (unsigned long long)line);
  } else if (!au_dm_in_window((long long)line)) {
    dm_error("%s of host-memory line 0x%llx", bisnp_name(opcode), (unsigned long long)line);
  } else {
    dl = dm_line_find(line, 1);
    if (dl->bi) {
      dm_error("second BISnp of line 0x%llx (tag 0x%x) while its BISnp with tag 0x%x is "
               "unanswered", (unsigned long long)line, tag, dl->bi->tag);
      dl = NULL;
    } else if (bias_of_line(line) == BIAS_DEVICE) {
      dm_error("%s of line 0x%llx in a device-bias granule", bisnp_name(opcode),
               (unsigned long long)line);
    }
  }

  bi = (struct dm_bi *)calloc(1, sizeof(*bi));
  bi->opcode = opcode;
  bi->tag = tag;
  bi->line = line;
  bi->dl = dl;
  bi->arrived = dm.now;
  bi->answer_at = dm.now + bi_latency();
  dm.bi_owner[tag] = bi;
  note_first_open();
  dm.bi_open++;
  if (!dl) {
    bi->rsp_opcode = AU_BIRSP_I;
    bi->phase = BI_ANSWER;
    return;
  }
  dl->bi = bi;
  dl->bi_answered = 0;

  /* the host's own request to the line is outstanding: BIConflict first */
  crossing = bi_outstanding_request(dl);
  if (crossing) {
    bi->crossing = crossing;
    bi->crossing_write = crossing->m2s_rwd;
    bi->crossing_caching = crossing->bi_cmp;
    crossing->crossed_by = bi;
    bi->phase = BI_CONFLICT;
    bi_send_conflict(line, bi);
    return;
  }
  bi_decide(bi);
}

/* Queue the BIRsps that are due */
static void bi_tick(void) {
  if (!dm.bi_open) {
    return;
  }
  for (int tag = 0; tag < DM_BI_TAGS; tag++) {
    struct dm_bi *bi = dm.bi_owner[tag];
    if (bi && bi->phase == BI_ANSWER && dm.now >= bi->answer_at) {
      bi->phase = BI_QUEUED;
      birsp_push(bi->rsp_opcode, bi->tag, bi);
    }
  }
}

int au_dm_m2s_birsp_pop(int *opcode, int *tag) {
  struct birsp_entry e;
  struct dm_bi *bi;
  if (!dm.birsp_count) {
    return 0;
  }
  e = dm.birsp[dm.birsp_head];
  dm.birsp_head = (dm.birsp_head + 1) % DM_FIFO;
  dm.birsp_count--;
  *opcode = e.opcode;
  *tag = e.tag;
  dm.last_progress = dm.now;
  dm.count_birsp++;
  dm.count_birsp_by[e.opcode % 3]++;
  bi = e.bi;
  if (!bi) {
    dm.count_bi_stale++;
    dm_trace("M2S %s tag 0x%x (stale)", birsp_name(e.opcode), e.tag);
    return 1;
  }
  dm_trace("M2S %s tag 0x%x line 0x%llx after %llu cycles", birsp_name(e.opcode), e.tag,
           (unsigned long long)bi->line, (unsigned long long)(dm.now - bi->arrived));
  dm.bi_owner[e.tag] = NULL;
  dm.bi_open--;
  if (bi->dl) {
    struct dm_line *dl = bi->dl;
    dl->bi = NULL;
    dl->bi_answered = 1;
    au_ref_bi_order((long long)bi->line, (long long)dm.now);
    if (dl->bi_inject_stale) {
      dl->bi_inject_stale = 0;
      birsp_push(e.opcode, e.tag, NULL);
    }
    line_schedule(dl);
  }
  free(bi);
  return 1;
}

/* A caching MemRd of the host whose S2M answer has not all arrived */
static int caching_read_waits(const struct dm_txn *t) {
  return t->m2s_queued && t->phase == PH_M2S && !t->m2s_rwd && t->m2s_opcode == AU_MEM_RD &&
         (t->m2s_snp == AU_MEM_SNP_DATA || t->m2s_snp == AU_MEM_SNP_INV);
}

/* A change of the block's enable bit is about to be written: hold new caching reads */
void au_dm_bi_change(int on) {
  dm_trace("change of the enable bit to %d begins", on);
  dm.bi_changing = 1;
}

/* Caching MemRd that the host has queued and that have not crossed the M2S port */
int au_dm_bi_caching_unsent(void) {
  int unsent = 0;
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      for (struct dm_txn *t = dl->cpu_head; t; t = t->next) {
        unsent += caching_read_waits(t) && !t->m2s_sent;
      }
    }
  }
  return unsent;
}

/*
 * The block's enable bit has taken effect (BI_STATUS.ACTIVE shows it). Each
 * caching read keeps the answer it crossed with; one that has not crossed
 * would not know it. ACTIVE rises only once every caching read answered
 * without a Cmp has its DRS at the host, and falls only with no BISnp open.
 */
void au_dm_bi_enable(int on) {
  int changes = (knob.bi_enable != 0) != (on != 0);
  for (unsigned slot = 0; slot < 4096 && changes; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      for (struct dm_txn *t = dl->cpu_head; t; t = t->next) {
        if (!caching_read_waits(t)) {
          continue;
        }
        if (!t->m2s_sent) {
          dm_error("back-invalidate turned %s while %s of line 0x%llx waits to cross",
                   on ? "on" : "off", m2s_name(t), (unsigned long long)t->line);
        } else if (on && !t->bi_cmp && !t->drs_got) {
          dm_error("back-invalidate turned on while %s of line 0x%llx, answered without a Cmp, "
                   "waits for its DRS", m2s_name(t), (unsigned long long)t->line);
        }
      }
    }
  }
  if (changes && !on) {
    for (int tag = 0; tag < DM_BI_TAGS; tag++) {
      if (dm.bi_owner[tag] && dm.bi_owner[tag]->dl) {
        dm_error("back-invalidate turned off while %s of line 0x%llx (tag 0x%x) is unanswered",
                 bisnp_name(dm.bi_owner[tag]->opcode), (unsigned long long)dm.bi_owner[tag]->line,
                 tag);
      }
    }
  }
  knob.bi_enable = on != 0;
  dm.bi_changing = 0;
}

void au_dm_bi_inject_rsp(long long line_addr, int opcode) {
  if (opcode != AU_BIRSP_S && opcode != AU_BIRSP_E) {
    dm_error("a BISnpInv can only be answered wrongly with BIRspS or BIRspE, not opcode %d",
             opcode);
    return;
  }
  dm_line_find((uint64_t)line_addr, 1)->bi_inject_rsp = opcode;
}

void au_dm_bi_inject_stale(long long line_addr) {
  dm_line_find((uint64_t)line_addr, 1)->bi_inject_stale = 1;
}

void au_dm_bi_send_conflict(long long line_addr) { bi_send_conflict((uint64_t)line_addr, NULL); }

void au_dm_bi_hold_writeback(long long line_addr, int hold) {
  struct dm_line *dl = dm_line_find((uint64_t)line_addr, 1);
  dl->bi_hold_writeback = hold != 0;
  if (!hold && dl->bi && dl->bi->writeback_held) {
    bi_send_writeback(dl->bi);
  }
}

int au_dm_bi_writeback_held(long long line_addr) {
  struct dm_line *dl = dm_line_find((uint64_t)line_addr, 0);
  return dl && dl->bi && dl->bi->writeback_held;
}

/* An accelerator access of the line now needs a BISnp: back-invalidate on, host bias */
int au_dm_bi_ordered(long long line_addr) {
  return knob.bi_enable && au_dm_in_window(line_addr) &&
         bias_of_line((uint64_t)line_addr) == BIAS_HOST;
}

int au_dm_bi_pending(long long line_addr) {
  struct dm_line *dl = dm_line_find((uint64_t)line_addr, 0);
  return dl && dl->bi;
}

/* What an open BISnp waits for, for reports */
static const char *bi_wait_name(const struct dm_bi *bi) {
  switch (bi->phase) {
    case BI_CONFLICT:
      if (!bi->ack_got) {
        return "waits for the BIConflictAck";
      }
      return bi->crossing_write ? "waits for the Cmp of the host's own write"
                                : "waits for the DRS of the host's own read";
    case BI_WRITEBACK:
      return bi->writeback_held ? "write-back held by the test" : "waits for the write-back's Cmp";
    case BI_ANSWER:
      return "answer latency";
    default:
      return "BIRsp queued, waits for the BIRsp channel";
  }
}

/* A flip to device bias by back-invalidate ends with no host copy of the granule */
static void bi_flip_check(uint64_t granule) {
  int copies = au_dm_cpu_copies((long long)granule);
  int open = 0;
  for (int tag = 0; tag < DM_BI_TAGS; tag++) {
    struct dm_bi *bi = dm.bi_owner[tag];
    open += bi && bi->dl && granule_of(bi->line) == granule;
  }
  if (copies || open) {
    dm_error("granule %llu ends its flip to device bias with %d host copies and %d unanswered "
             "BISnps", (unsigned long long)granule, copies, open);
  }
}

int au_dm_bi_open(long long granule) {
  int open = 0;
  for (int tag = 0; tag < DM_BI_TAGS; tag++) {
    struct dm_bi *bi = dm.bi_owner[tag];
    if (bi && bi->dl && au_dm_in_window((long long)bi->line) &&
        granule_of(bi->line) == (uint64_t)granule) {
      open++;
    }
  }
  return open;
}

/* The GO and data of a device request to the line wait while the test holds them */
static int go_held(uint64_t line) {
  return knob.go_hold_lines > 0 && line >= (uint64_t)knob.go_hold_base &&
         line - (uint64_t)knob.go_hold_base < (uint64_t)knob.go_hold_lines;
}

/* Advance the host side by one cycle */
void au_dm_tick(long long cycle) {
  dm.now = (uint64_t)cycle;
  stall_cancels();
  cpu_generate();
  bi_tick();

  /* finish transactions that needed no message, and queue due answers */
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      struct dm_txn *t = dl->active;
      if (!t) {
        if (dl->cpu_head || dl->dev_head) {
          line_schedule(dl);
        }
        continue;
      }
      if (t->phase == PH_DONE) {
        txn_done(t);
        continue;
      }
      if (t->kind == DM_DEVICE && t->phase == PH_GO && !go_held(t->line) && !t->read_ahead) {
        if (!t->go_queued && dm.now >= t->go_time) {
          t->go_queued = 1;
          fifo_push(&dm.rsp_fifo, t);
        }
        if (t->want_data && !t->data_queued && dm.now >= t->data_time) {
          t->data_queued = 1;
          fifo_push(&dm.data_fifo, t);
        }
      }
    }
  }
}

/* ------------------------------------------------------------------------
 * Status
 * ------------------------------------------------------------------------ */

int au_dm_outstanding(void) { return dm.cpu_txns + dm.dev_txns + dm.bi_open; }

/* A host access or a device request of the line is open at the host side */
int au_dm_line_busy(long long line_addr) {
  struct dm_line *dl = dm_line_find((uint64_t)line_addr, 0);
  if (!dl) {
    return 0;
  }
  return dl->active || dl->cpu_head || dl->dev_head || dl->bi;
}

/*
 * Cycles since the host side last moved (an S2M, a GO or data of a device
 * request, a memory burst, a finished access) while accesses are open
 */
long long au_dm_stalled(long long cycle) {
  if (dm.cpu_txns + dm.dev_txns + dm.bi_open == 0 || (uint64_t)cycle < dm.last_progress) {
    return 0;
  }
  return (long long)((uint64_t)cycle - dm.last_progress);
}

/* Describe the oldest open access, for a hang report */
void au_dm_report_open(void) {
  int reported = 0;
  for (unsigned slot = 0; slot < 4096 && reported < 8; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl && reported < 8; dl = dl->hash_next) {
      struct dm_txn *t = dl->active;
      if (!t && (dl->cpu_head || dl->dev_head)) {
        t = dl->dev_head ? dl->dev_head : dl->cpu_head;
      }
      if (t) {
        reported++;
        printf("au_dm: open %s of line 0x%llx since cycle %llu: phase %d, %s, M2S tag %d %s, "
               "block owns the line %d%s\n",
               t->kind == DM_DEVICE ? "device request" : "CPU access", (unsigned long long)t->line,
               (unsigned long long)t->created, t->phase, dl->active == t ? "started" : "queued",
               t->tag, t->m2s_sent ? "sent" : "not sent", dl->block_owns,
               t->read_ahead ? ", GO waits for a CPU read sent ahead of it" : "");
      }
    }
  }
  for (int tag = 0; tag < DM_BI_TAGS && reported < 16; tag++) {
    struct dm_bi *bi = dm.bi_owner[tag];
    if (bi) {
      reported++;
      printf("au_dm: open %s of line 0x%llx (tag 0x%x) since cycle %llu: %s\n",
             bisnp_name(bi->opcode), (unsigned long long)bi->line, tag,
             (unsigned long long)bi->arrived, bi_wait_name(bi));
    }
  }
}

int au_dm_errors(void) { return dm.errors; }

/* Memory bursts taken by the memory slaves and not yet answered */
int au_dm_mem_busy(void) {
  int busy = 0;
  for (int i = 0; i < DM_TICKETS; i++) {
    busy += dm.tickets[i].busy;
  }
  return busy;
}

unsigned long long au_dm_count(const char *name) {
  if (strcmp(name, "m2s_req") == 0) return dm.count_m2s_req;
  if (strcmp(name, "m2s_rwd") == 0) return dm.count_m2s_rwd;
  if (strcmp(name, "s2m_ndr") == 0) return dm.count_ndr;
  if (strcmp(name, "s2m_drs") == 0) return dm.count_drs;
  if (strcmp(name, "drs_poison") == 0) return dm.count_drs_poison;
  if (strcmp(name, "cache_rd") == 0) return dm.count_cache_rd;
  if (strcmp(name, "cache_wr") == 0) return dm.count_cache_wr;
  if (strcmp(name, "host_rd") == 0) return dm.count_host_rd;
  if (strcmp(name, "host_wr") == 0) return dm.count_host_wr;
  if (strcmp(name, "mem_err") == 0) return dm.count_mem_err;
  if (strcmp(name, "cpu_hit") == 0) return dm.count_cpu_hit;
  if (strcmp(name, "dev_req") == 0) return dm.count_dev_req;
  if (strcmp(name, "recall") == 0) return dm.count_recall;
  if (strcmp(name, "poison_wr") == 0) return dm.count_poison_wr;
  if (strcmp(name, "bisnp") == 0) return dm.count_bisnp;
  if (strcmp(name, "bisnp_cur") == 0) return dm.count_bisnp_by[AU_BISNP_CUR];
  if (strcmp(name, "bisnp_data") == 0) return dm.count_bisnp_by[AU_BISNP_DATA];
  if (strcmp(name, "bisnp_inv") == 0) return dm.count_bisnp_by[AU_BISNP_INV];
  if (strcmp(name, "birsp") == 0) return dm.count_birsp;
  if (strcmp(name, "birsp_i") == 0) return dm.count_birsp_by[AU_BIRSP_I];
  if (strcmp(name, "birsp_s") == 0) return dm.count_birsp_by[AU_BIRSP_S];
  if (strcmp(name, "birsp_e") == 0) return dm.count_birsp_by[AU_BIRSP_E];
  if (strcmp(name, "bi_conflict") == 0) return dm.count_bi_conflict;
  if (strcmp(name, "bi_conflict_ack") == 0) return dm.count_bi_ack;
  if (strcmp(name, "bi_writeback") == 0) return dm.count_bi_writeback;
  if (strcmp(name, "bi_stale") == 0) return dm.count_bi_stale;
  if (strcmp(name, "bi_wrong") == 0) return dm.count_bi_wrong;
  if (strcmp(name, "cmp_s") == 0) return dm.count_cmp_s;
  if (strcmp(name, "cmp_e") == 0) return dm.count_cmp_e;
  return 0;
}

int au_dm_final_check(void) {
  int reported = 0;
  for (unsigned slot = 0; slot < 4096; slot++) {
    for (struct dm_line *dl = dm.lines_hash[slot]; dl; dl = dl->hash_next) {
      struct dm_txn *t = dl->active;
      if (t && reported++ < 16) {
        dm_error("unfinished %s of line 0x%llx (phase %d, M2S tag %d %s)",
                 t->kind == DM_DEVICE ? "device request" : "CPU access",
                 (unsigned long long)t->line, t->phase, t->tag,
                 t->m2s_sent ? "sent" : "not sent");
      }
      if (dl->block_owns) {
        dm_error("line 0x%llx is still owned by the block after its RdOwn", (unsigned long long)dl->addr);
      }
    }
  }
  for (int tag = 0; tag < DM_BI_TAGS; tag++) {
    struct dm_bi *bi = dm.bi_owner[tag];
    if (bi && reported++ < 16) {
      dm_error("%s of line 0x%llx (tag 0x%x) has no BIRsp: %s", bisnp_name(bi->opcode),
               (unsigned long long)bi->line, tag, bi_wait_name(bi));
    }
  }
  for (struct dm_txn *m = dm.messages; m; m = m->message_next) {
    if (m->kind == DM_BI_CONFLICT && !m->bi && reported++ < 16) {
      dm_error("BIConflict of line 0x%llx (tag 0x%x) has no BIConflictAck",
               (unsigned long long)m->line, m->tag);
    }
  }
  for (int i = 0; i < DM_TICKETS; i++) {
    if (dm.tickets[i].busy) {
      dm_error("memory burst %d of the %s master not finished", i,
               dm.tickets[i].master ? "host-path" : "cache-path");
      break;
    }
  }
  if (dm.count_bisnp) {
    printf("au_dm: final check: %llu BISnp, %llu BIRsp, %llu BIConflict, %llu write-backs\n",
           dm.count_bisnp, dm.count_birsp, dm.count_bi_conflict, dm.count_bi_writeback);
  }
  printf("au_dm: final check: %llu M2S requests, %llu with data, %llu NDR, %llu DRS, %d errors\n",
         dm.count_m2s_req, dm.count_m2s_rwd, dm.count_ndr, dm.count_drs, dm.errors);
  return dm.errors;
}

/* Register offsets and fields of the register header, by name */
long long au_dm_reg_const(const char *name) {
#define REG_CONST(x) {#x, (long long)(x)}
  static const struct {
    const char *name;
    long long value;
  } table[] = {REG_CONST(AU_DM_BASE_LO_OFFSET),
               REG_CONST(AU_DM_BASE_LO_BASE_SHIFT),
               REG_CONST(AU_DM_BASE_HI_OFFSET),
               REG_CONST(AU_DM_SIZE_OFFSET),
               REG_CONST(AU_DM_INTERLEAVE_OFFSET),
               REG_CONST(AU_BIAS_GRANULE_OFFSET),
               REG_CONST(AU_FLIP_REQ_OFFSET),
               REG_CONST(AU_FLIP_REQ_GRANULE_SHIFT),
               REG_CONST(AU_FLIP_REQ_GRANULE_MASK),
               REG_CONST(AU_FLIP_REQ_TO_DEVICE_SHIFT),
               REG_CONST(AU_FLIP_REQ_START_SHIFT),
               REG_CONST(AU_FLIP_STATUS_OFFSET),
               REG_CONST(AU_FLIP_STATUS_PENDING_SHIFT),
               REG_CONST(AU_FLIP_STATUS_BUSY_SHIFT),
               REG_CONST(AU_FLIP_STATUS_LAST_CANCELLED_SHIFT),
               REG_CONST(AU_FLIP_STATUS_LAST_GRANULE_SHIFT),
               REG_CONST(AU_FLIP_STATUS_LAST_GRANULE_MASK),
               REG_CONST(AU_BIAS_QUERY_OFFSET),
               REG_CONST(AU_BIAS_QUERY_GRANULE_MASK),
               REG_CONST(AU_BIAS_QUERY_VALID_SHIFT),
               REG_CONST(AU_BIAS_QUERY_DEVICE_SHIFT),
               REG_CONST(AU_IRQ_STATUS_OFFSET),
               REG_CONST(AU_IRQ_STATUS_FLIP_DONE_SHIFT),
               REG_CONST(AU_IRQ_STATUS_FLIP_CANCELLED_SHIFT),
               REG_CONST(AU_ERR_STATUS_OFFSET),
               REG_CONST(AU_ERR_COUNT_OFFSET(AU_ERR_CLASS_MEMORY)),
               REG_CONST(AU_ERR_COUNT_OFFSET(AU_ERR_CLASS_PROTOCOL)),
               REG_CONST(AU_ERR_CLASS_MEMORY)};
#undef REG_CONST
  for (size_t i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    if (strcmp(name, table[i].name) == 0) {
      return table[i].value;
    }
  }
  dm_error("register constant %s is not in the register header", name);
  return 0;
}
