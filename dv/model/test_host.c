/* Host home agent self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "au_dpi.h"

static int passed;
static int failed;
static int test_failed;

#define CHECK(cond, ...)                           \
  do {                                             \
    if (!(cond)) {                                 \
      printf("  check failed, line %d: ", __LINE__); \
      printf(__VA_ARGS__);                         \
      printf("\n");                                \
      test_failed = 1;                             \
    }                                              \
  } while (0)

/* ------------------------------------------------------------------------
 * Helpers driving the host like the channel model does
 * ------------------------------------------------------------------------ */

struct go_msg {
  int opcode;
  int state;
  int cqid;
  int uqid;
};

struct data_msg {
  int cqid;
  int poison;
  uint64_t words[AU_LINE_WORDS];
};

struct snoop_msg {
  int opcode;
  int uqid;
  unsigned long long line;
};

static void start(unsigned seed, unsigned rtt) {
  au_host_knob("jitter", 24);
  au_host_knob("go_order", 0);
  au_host_knob("grant_s_pct", 0);
  au_host_knob("go_m_pct", 50);
  au_host_knob("peer", 0);
  au_host_knob("peer_rate", 20);
  au_host_knob("peer_write_pct", 50);
  au_host_knob("peer_cur_pct", 25);
  au_host_knob("snoop_delay", 8);
  au_host_knob("snoop_any_pct", 0);
  au_host_knob("go_release_pct", 0);
  au_host_knob("verbose", 0);
  au_host_peer_range(0, 0);
  au_host_dm_window(0, 0);
  au_host_init(seed, rtt);
  au_host_knob("rtt", rtt);
}

static void send_data(int uqid, int bogus, int poison, const uint64_t *words) {
  svBitVecVal vec[AU_LINE_VEC_WORDS];
  au_words_to_vec(words, vec);
  au_host_d2h_data(uqid, bogus, poison, vec);
}

static int pop_go(struct go_msg *m) {
  return au_host_h2d_rsp_pop(&m->opcode, &m->state, &m->cqid, &m->uqid);
}

static int pop_data(struct data_msg *m) {
  svBitVecVal vec[AU_LINE_VEC_WORDS];
  if (!au_host_h2d_data_pop(&m->cqid, &m->poison, vec)) {
    return 0;
  }
  au_vec_to_words(vec, m->words);
  return 1;
}

static int pop_snoop(struct snoop_msg *m) {
  return au_host_h2d_req_pop(&m->opcode, &m->uqid, &m->line);
}

/* Tick until a GO (and data when asked) for the CQID arrives */
static int wait_answer(int cqid, int want_data, struct go_msg *go, struct data_msg *data,
                       int limit) {
  int got_go = 0;
  int got_data = !want_data;
  for (int cycle = 0; cycle < limit && !(got_go && got_data); cycle++) {
    struct go_msg g;
    struct data_msg d;
    au_host_tick();
    while (pop_go(&g)) {
      if (g.cqid == cqid && !got_go) {
        *go = g;
        got_go = 1;
      }
    }
    while (pop_data(&d)) {
      if (d.cqid == cqid && !got_data) {
        if (data) {
          *data = d;
        }
        got_data = 1;
      }
    }
  }
  return got_go && got_data;
}

static void init_line(unsigned long long line, uint64_t *words) {
  for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
    words[i] = au_mem_init_word(line, i);
  }
}

static int same_line(const uint64_t *a, const uint64_t *b) {
  return memcmp(a, b, AU_LINE_WORDS * sizeof(uint64_t)) == 0;
}

/* Take ownership of a line through RdOwn */
static void own_line(unsigned long long line, int cqid) {
  struct go_msg go;
  struct data_msg data;
  au_host_d2h_req(0, AU_D2H_RD_OWN, cqid, line);
  CHECK(wait_answer(cqid, 1, &go, &data, 1000), "no answer to RdOwn");
}

/* ------------------------------------------------------------------------
 * Directed tests
 * ------------------------------------------------------------------------ */

static void test_read_shared(void) {
  struct go_msg go;
  struct data_msg data;
  uint64_t expect[AU_LINE_WORDS];
  start(1, 40);
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 5, 0x1234);
  CHECK(au_host_outstanding() == 1, "outstanding %d, expected 1", au_host_outstanding());
  CHECK(wait_answer(5, 1, &go, &data, 200), "no GO and data");
  CHECK(go.opcode == AU_H2D_GO && go.state == AU_STATE_E, "got op %d state %d", go.opcode,
        go.state);
  init_line(0x1234, expect);
  CHECK(same_line(expect, data.words), "fill data differs from the initial image");
  CHECK(!data.poison, "fill poisoned");
  CHECK(au_host_outstanding() == 0, "outstanding %d after completion", au_host_outstanding());
  CHECK(au_host_errors() == 0, "errors %d", au_host_errors());
  CHECK(au_host_final_check() == 0, "final check failed");
}

static void test_grants(void) {
  struct go_msg go;
  struct data_msg data;
  start(2, 30);

  /* RdCurr answers GO-I */
  au_host_d2h_req(0, AU_D2H_RD_CURR, 1, 0x10);
  CHECK(wait_answer(1, 1, &go, &data, 200) && go.state == AU_STATE_I, "RdCurr not GO-I");

  /* RdOwnNoData answers GO-E without data */
  au_host_d2h_req(0, AU_D2H_RD_OWN_NO_DATA, 2, 0x11);
  CHECK(wait_answer(2, 0, &go, NULL, 200) && go.state == AU_STATE_E, "RdOwnNoData not GO-E");
  for (int i = 0; i < 100; i++) {
    au_host_tick();
    CHECK(!pop_data(&data), "data sent for RdOwnNoData");
  }

  /* RdOwn answers GO-E or GO-M */
  au_host_d2h_req(0, AU_D2H_RD_OWN, 3, 0x12);
  CHECK(wait_answer(3, 1, &go, &data, 200) &&
            (go.state == AU_STATE_E || go.state == AU_STATE_M),
        "RdOwn state %d", go.state);

  /* a line the second agent shares is granted S */
  au_host_peer_read(0x13, AU_SNP_DATA);
  for (int i = 0; i < 20; i++) {
    au_host_tick();
  }
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 4, 0x13);
  CHECK(wait_answer(4, 1, &go, &data, 200) && go.state == AU_STATE_S, "shared line not GO-S");
  CHECK(au_host_count("peer_read") == 1, "peer read not counted");
  CHECK(au_host_errors() == 0 && au_host_final_check() == 0, "errors");
}

static void test_dirty_evict(void) {
  struct go_msg go;
  uint64_t words[AU_LINE_WORDS];
  svBitVecVal vec[AU_LINE_VEC_WORDS];
  uint64_t image[AU_LINE_WORDS];
  start(3, 30);
  own_line(0x40, 7);

  au_host_d2h_req(0, AU_D2H_DIRTY_EVICT, 8, 0x40);
  CHECK(wait_answer(8, 0, &go, NULL, 200), "no GO for DirtyEvict");
  CHECK(go.opcode == AU_H2D_GO_WRITE_PULL, "DirtyEvict answered %d", go.opcode);
  CHECK(au_host_outstanding() == 1, "pull not outstanding");
  for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
    words[i] = 0xD1D1000000000000ull + i;
  }
  send_data(go.uqid, 0, 0, words);
  au_host_read_line(0x40, vec);
  au_vec_to_words(vec, image);
  CHECK(same_line(image, words), "write-back not in the host image");
  CHECK(au_host_outstanding() == 0, "outstanding after pull");

  /* ItoMWr writes the whole line */
  au_host_d2h_req(0, AU_D2H_ITOM_WR, 9, 0x41);
  CHECK(wait_answer(9, 0, &go, NULL, 200) && go.opcode == AU_H2D_GO_WRITE_PULL,
        "ItoMWr not pulled");
  words[0] = 0x1707;
  send_data(go.uqid, 0, 0, words);
  au_host_line_words(0x41, image);
  CHECK(same_line(image, words), "ItoMWr data not in the host image");
  CHECK(au_host_errors() == 0 && au_host_final_check() == 0, "errors");
}

static void test_clean_evicts(void) {
  struct go_msg go;
  uint64_t words[AU_LINE_WORDS];
  start(4, 30);

  /* CleanEvictNoData of an E line */
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 1, 0x50);
  CHECK(wait_answer(1, 1, &go, NULL, 200), "no fill");
  au_host_d2h_req(0, AU_D2H_CLEAN_EVICT_NO_DATA, 2, 0x50);
  CHECK(wait_answer(2, 0, &go, NULL, 200) && go.opcode == AU_H2D_GO && go.state == AU_STATE_I,
        "CleanEvictNoData not GO-I");

  /* CleanEvict of an E line carries the memory value */
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 3, 0x51);
  CHECK(wait_answer(3, 1, &go, NULL, 200), "no fill");
  au_host_d2h_req(0, AU_D2H_CLEAN_EVICT, 4, 0x51);
  CHECK(wait_answer(4, 0, &go, NULL, 200) && go.opcode == AU_H2D_GO_WRITE_PULL,
        "CleanEvict not pulled");
  init_line(0x51, words);
  send_data(go.uqid, 0, 0, words);
  CHECK(au_host_errors() == 0, "clean data refused");

  /* a CleanEvict whose data differs from memory is an error */
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 5, 0x52);
  CHECK(wait_answer(5, 1, &go, NULL, 200), "no fill");
  au_host_d2h_req(0, AU_D2H_CLEAN_EVICT, 6, 0x52);
  CHECK(wait_answer(6, 0, &go, NULL, 200), "CleanEvict not answered");
  words[3] ^= 1;
  printf("  (one error expected)\n");
  send_data(go.uqid, 0, 0, words);
  CHECK(au_host_errors() == 1, "modified clean data not flagged (errors %d)", au_host_errors());
}

static void test_ordering_per_line(void) {
  struct go_msg go;
  int order[4];
  int seen = 0;
  start(5, 60);
  au_host_knob("jitter", 50);
  own_line(0x60, 1);

  /* evict and refetch in one cycle on two lanes, then once more */
  au_host_d2h_req(0, AU_D2H_CLEAN_EVICT_NO_DATA, 2, 0x60);
  au_host_d2h_req(1, AU_D2H_RD_SHARED, 3, 0x60);
  au_host_tick();
  au_host_d2h_req(0, AU_D2H_RD_OWN, 4, 0x61);
  for (int cycle = 0; cycle < 1000 && (seen < 3 || au_host_outstanding()); cycle++) {
    struct data_msg data;
    au_host_tick();
    while (pop_go(&go)) {
      order[seen++] = go.cqid;
    }
    while (pop_data(&data)) {
    }
  }
  CHECK(seen == 3, "saw %d GOs", seen);
  int evict_at = -1;
  int read_at = -1;
  for (int i = 0; i < seen; i++) {
    if (order[i] == 2) evict_at = i;
    if (order[i] == 3) read_at = i;
  }
  CHECK(evict_at >= 0 && read_at > evict_at, "lane 1 request answered before lane 0");
  CHECK(au_host_errors() == 0 && au_host_final_check() == 0, "errors");
}

static void test_latency(void) {
  const int count = 2000;
  unsigned long long sum;
  double mean;
  int go_first = 0;
  int data_first = 0;
  start(6, 180);

  /* random lines, one request per cycle until all are sent */
  for (int order_mode = 0; order_mode < 3; order_mode++) {
    unsigned long long sum_before = au_host_count("latency_sum");
    unsigned long long count_before = au_host_count("latency_count");
    int go_at[4096];
    int data_at[4096];
    au_host_knob("go_order", order_mode);
    for (int i = 0; i < count; i++) {
      go_at[i] = -1;
      data_at[i] = -1;
    }
    int cycle = 0;
    int sent = 0;
    while ((sent < count || au_host_outstanding()) && cycle < 100000) {
      struct go_msg go;
      struct data_msg data;
      if (sent < count) {
        au_host_d2h_req(0, AU_D2H_RD_CURR, sent, 0x100000ull + (unsigned)sent * 977u);
        sent++;
      }
      au_host_tick();
      cycle++;
      while (pop_go(&go)) {
        go_at[go.cqid] = cycle;
      }
      while (pop_data(&data)) {
        data_at[data.cqid] = cycle;
      }
    }
    sum = au_host_count("latency_sum") - sum_before;
    mean = (double)sum / (double)(au_host_count("latency_count") - count_before);
    go_first = 0;
    data_first = 0;
    for (int i = 0; i < count; i++) {
      if (go_at[i] < data_at[i]) go_first++;
      if (data_at[i] < go_at[i]) data_first++;
    }
    printf("  go_order %d: mean round trip %.1f cycles, GO first %d, data first %d\n",
           order_mode, mean, go_first, data_first);
    CHECK(mean > 177.0 && mean < 183.0, "mean round trip %.1f", mean);
    if (order_mode == 0) {
      CHECK(go_first > count / 4 && data_first > count / 4, "GO/data order not random");
    } else if (order_mode == 1) {
      CHECK(data_first == 0, "data before GO with go_order 1");
    } else {
      CHECK(go_first == 0, "GO before data with go_order 2");
    }
  }
  CHECK(au_host_errors() == 0 && au_host_final_check() == 0, "errors");
}

static void test_injection(void) {
  struct go_msg go;
  struct data_msg data;
  uint64_t words[AU_LINE_WORDS];
  uint64_t image[AU_LINE_WORDS];
  start(7, 30);

  /* GO-Err answers the next request, without data */
  au_host_inject_go_err(0x70);
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 1, 0x70);
  CHECK(wait_answer(1, 0, &go, NULL, 200) && go.opcode == AU_H2D_GO_ERR, "no GO-Err");
  for (int i = 0; i < 100; i++) {
    au_host_tick();
    CHECK(!pop_data(&data), "data after GO-Err");
  }
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 2, 0x70);
  CHECK(wait_answer(2, 1, &go, &data, 200) && go.opcode == AU_H2D_GO, "GO-Err repeated");

  /* poison on the next fill only */
  au_host_inject_poison(0x71);
  au_host_d2h_req(0, AU_D2H_RD_CURR, 3, 0x71);
  CHECK(wait_answer(3, 1, &go, &data, 200) && data.poison, "fill not poisoned");
  au_host_d2h_req(0, AU_D2H_RD_CURR, 4, 0x71);
  CHECK(wait_answer(4, 1, &go, &data, 200) && !data.poison, "poison repeated");

  /* pull drop keeps the old image */
  own_line(0x72, 5);
  au_host_inject_pull_drop(0x72);
  au_host_d2h_req(0, AU_D2H_DIRTY_EVICT, 6, 0x72);
  CHECK(wait_answer(6, 0, &go, NULL, 200) && go.opcode == AU_H2D_GO_WRITE_PULL_DROP,
        "no GO-WritePullDrop");
  init_line(0x72, words);
  au_host_line_words(0x72, image);
  CHECK(same_line(words, image), "image changed by a dropped eviction");
  CHECK(au_host_outstanding() == 0, "dropped eviction outstanding");

  /* a poisoned write-back poisons later fills */
  own_line(0x73, 7);
  au_host_d2h_req(0, AU_D2H_DIRTY_EVICT, 8, 0x73);
  CHECK(wait_answer(8, 0, &go, NULL, 200), "no pull");
  send_data(go.uqid, 0, 1, words);
  CHECK(au_host_line_poisoned(0x73), "poisoned write-back not kept");
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 9, 0x73);
  CHECK(wait_answer(9, 1, &go, &data, 200) && data.poison, "refill of a poisoned line clean");

  /* extra delay on one request */
  au_host_knob("jitter", 0);
  au_host_inject_delay(0x74, 500);
  au_host_d2h_req(0, AU_D2H_RD_CURR, 10, 0x74);
  CHECK(!wait_answer(10, 1, &go, &data, 400), "delay not applied");
  CHECK(wait_answer(10, 1, &go, &data, 400), "delayed request not answered");
  CHECK(au_host_errors() == 0 && au_host_final_check() == 0, "errors");
}

static void test_snoops(void) {
  struct go_msg go;
  struct snoop_msg snoop;
  uint64_t words[AU_LINE_WORDS];
  uint64_t image[AU_LINE_WORDS];
  unsigned long long line;
  unsigned long long cycle;
  svBitVecVal vec[AU_LINE_VEC_WORDS];
  int got = 0;
  start(8, 30);
  own_line(0x80, 1);

  /* a peer write snoops the owner, takes its data, then writes */
  au_host_peer_write(0x80);
  for (int i = 0; i < 20 && !got; i++) {
    au_host_tick();
    got = pop_snoop(&snoop);
  }
  CHECK(got && snoop.opcode == AU_SNP_INV && snoop.line == 0x80, "no SnpInv");
  CHECK(au_host_outstanding() == 1, "snoop not outstanding");
  for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
    words[i] = 0x5500 + i;
  }
  send_data(snoop.uqid, 0, 0, words);
  CHECK(!au_host_peer_log_pop(&line, vec, &cycle), "peer wrote before the response");
  au_host_d2h_rsp(AU_RSP_I_FWD_M, snoop.uqid);
  CHECK(au_host_peer_log_pop(&line, vec, &cycle) && line == 0x80, "peer write not logged");
  au_vec_to_words(vec, words);
  au_host_line_words(0x80, image);
  CHECK(same_line(words, image), "peer data not in the image");
  CHECK(au_host_outstanding() == 0, "snoop outstanding after response");
  CHECK(au_host_errors() == 0, "errors %d", au_host_errors());

  /* no snoop for a line the device does not hold */
  au_host_peer_write(0x81);
  for (int i = 0; i < 20; i++) {
    au_host_tick();
    CHECK(!pop_snoop(&snoop), "snoop of an unheld line");
  }
  CHECK(au_host_count("peer_write") == 2, "second peer write missing");

  /* injected SnpInv reaches the device before the GO of its RdOwn */
  au_host_inject_snoop(0x82, AU_SNP_INV);
  au_host_d2h_req(0, AU_D2H_RD_OWN, 2, 0x82);
  got = 0;
  for (int i = 0; i < 20 && !got; i++) {
    au_host_tick();
    CHECK(!pop_go(&go), "GO before the injected snoop");
    got = pop_snoop(&snoop);
  }
  CHECK(got && snoop.opcode == AU_SNP_INV, "no injected SnpInv");
  au_host_d2h_rsp(AU_RSP_I_HIT_I, snoop.uqid);
  CHECK(wait_answer(2, 1, &go, NULL, 200), "RdOwn not answered after the snoop");

  /* injected SnpInv hits a DirtyEvict; the pull must then be bogus */
  au_host_inject_snoop(0x82, AU_SNP_INV);
  au_host_d2h_req(0, AU_D2H_DIRTY_EVICT, 3, 0x82);
  got = 0;
  for (int i = 0; i < 20 && !got; i++) {
    au_host_tick();
    got = pop_snoop(&snoop);
  }
  CHECK(got, "no snoop ahead of DirtyEvict");
  words[0] = 0xAAAA;
  send_data(snoop.uqid, 0, 0, words);
  au_host_d2h_rsp(AU_RSP_I_FWD_M, snoop.uqid);
  CHECK(wait_answer(3, 0, &go, NULL, 200) && go.opcode == AU_H2D_GO_WRITE_PULL,
        "DirtyEvict not pulled after snoop");
  au_host_line_words(0x82, image);
  send_data(go.uqid, 1, 0, words);
  au_host_line_words(0x82, words);
  CHECK(same_line(image, words), "bogus data written to memory");
  CHECK(au_host_errors() == 0 && au_host_final_check() == 0, "errors %d", au_host_errors());
}

static void test_errors_detected(void) {
  struct go_msg go;
  struct snoop_msg snoop;
  uint64_t words[AU_LINE_WORDS] = {0};
  int expected = 0;
  int got = 0;
  start(9, 30);
  printf("  (each step below expects one error)\n");

  /* malformed opcode */
  au_host_d2h_req(0, 0, 1, 0x90);
  CHECK(au_host_errors() == ++expected, "malformed request not flagged");

  /* CQID reused before GO */
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 2, 0x91);
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 2, 0x92);
  CHECK(au_host_errors() == ++expected, "CQID reuse not flagged");
  for (int i = 0; i < 200; i++) {
    struct data_msg data;
    au_host_tick();
    while (pop_go(&go)) {
    }
    while (pop_data(&data)) {
    }
  }

  /* eviction of a line the device never got */
  au_host_d2h_req(0, AU_D2H_DIRTY_EVICT, 3, 0x93);
  CHECK(au_host_errors() == ++expected, "eviction of an unheld line not flagged");
  CHECK(wait_answer(3, 0, &go, NULL, 200), "eviction not answered");
  send_data(go.uqid, 0, 0, words);
  CHECK(au_host_errors() == expected, "pull of an unheld line flagged");

  /* DirtyEvict of a line granted S */
  au_host_knob("grant_s_pct", 100);
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 4, 0x94);
  CHECK(wait_answer(4, 1, &go, NULL, 200) && go.state == AU_STATE_S, "not GO-S");
  au_host_d2h_req(0, AU_D2H_DIRTY_EVICT, 5, 0x94);
  CHECK(wait_answer(5, 0, &go, NULL, 200), "eviction not answered");
  CHECK(au_host_errors() == ++expected, "DirtyEvict from S not flagged");

  /* second pull data */
  send_data(go.uqid, 0, 0, words);
  send_data(go.uqid, 0, 0, words);
  CHECK(au_host_errors() == ++expected, "second pull data not flagged");

  /* data and response for an unknown UQID */
  send_data(0x777, 0, 0, words);
  CHECK(au_host_errors() == ++expected, "unknown data not flagged");
  au_host_d2h_rsp(AU_RSP_I_HIT_I, 0x777);
  CHECK(au_host_errors() == ++expected, "unknown response not flagged");

  /* wrong response, second response */
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 8, 0x97);
  CHECK(wait_answer(8, 1, &go, NULL, 200) && go.state == AU_STATE_S, "not GO-S");
  au_host_peer_write(0x97);
  for (int i = 0; i < 20 && !got; i++) {
    au_host_tick();
    got = pop_snoop(&snoop);
  }
  CHECK(got && snoop.opcode == AU_SNP_INV, "no snoop of an S line");
  au_host_d2h_rsp(AU_RSP_S_HIT_SE, snoop.uqid);
  CHECK(au_host_errors() == ++expected, "RspSHitSE to SnpInv not flagged");
  au_host_d2h_rsp(AU_RSP_I_HIT_I, snoop.uqid);
  CHECK(au_host_errors() == ++expected, "second response not flagged");

  own_line(0x95, 6);
  au_host_peer_read(0x95, AU_SNP_DATA);
  got = 0;
  for (int i = 0; i < 20 && !got; i++) {
    au_host_tick();
    got = pop_snoop(&snoop);
  }
  CHECK(got && snoop.opcode == AU_SNP_DATA, "no SnpData");
  send_data(snoop.uqid, 0, 0, words);
  au_host_d2h_rsp(AU_RSP_S_HIT_SE, snoop.uqid);
  expected += 2;
  CHECK(au_host_errors() == expected,
        "snoop data with a no-data response, from a modified line, not flagged twice");

  /* RspIHitI from a line the device holds, with no eviction sent */
  au_host_knob("grant_s_pct", 0);
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 9, 0x98);
  CHECK(wait_answer(9, 1, &go, NULL, 200) && go.state == AU_STATE_E, "not GO-E");
  au_host_peer_read(0x98, AU_SNP_CUR);
  got = 0;
  for (int i = 0; i < 20 && !got; i++) {
    au_host_tick();
    got = pop_snoop(&snoop);
  }
  CHECK(got && snoop.opcode == AU_SNP_CUR, "no SnpCur of an owned line");
  au_host_d2h_rsp(AU_RSP_I_HIT_I, snoop.uqid);
  CHECK(au_host_errors() == ++expected, "RspIHitI from a held line not flagged");

  /* the final check reports an unfinished request */
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 7, 0x96);
  au_host_tick();
  CHECK(au_host_final_check() == ++expected, "unfinished request not flagged");

  /* unknown knob */
  CHECK(au_host_knob("no_such_knob", 1) == -1, "unknown knob accepted");
  CHECK(au_host_errors() == ++expected, "unknown knob not counted");
}

static void test_reset(void) {
  struct go_msg go;
  struct data_msg data;
  start(10, 30);
  own_line(0xA0, 1);
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 2, 0xA1);
  au_host_tick();
  CHECK(au_host_outstanding() == 1, "request not outstanding");
  au_host_reset();
  CHECK(au_host_outstanding() == 0, "reset left transactions");

  /* after reset the device holds nothing and CQIDs are free */
  au_host_d2h_req(0, AU_D2H_RD_SHARED, 2, 0xA0);
  CHECK(wait_answer(2, 1, &go, &data, 200), "no answer after reset");
  CHECK(au_host_errors() == 0 && au_host_final_check() == 0, "errors");
}

/* ------------------------------------------------------------------------
 * Random traffic against a device model that follows the specification
 * ------------------------------------------------------------------------ */

#define DEV_LINES 12
#define DEV_SLOTS 64

enum { ST_I, ST_S, ST_E, ST_M };

struct dev_req {
  int active;
  int opcode;
  int line;
  int got_go;
  int got_data;
  int go_state;
  int state_before;
  int snooped_fwd;
  int invalidated;
  uint64_t words[AU_LINE_WORDS];
  uint64_t go_shadow[AU_LINE_WORDS];
};

struct dev_line {
  int state;
  uint64_t words[AU_LINE_WORDS];
  int main_req;
  int clean_req;
  int deferred;
  struct snoop_msg deferred_snoop;
  int snoop_open;
};

static struct dev_req reqs[DEV_SLOTS];
static struct dev_line lines[DEV_LINES];
static uint64_t shadow[DEV_LINES][AU_LINE_WORDS];
static uint64_t write_counter;
static unsigned long long rng_state;

static unsigned rnd(unsigned bound) {
  rng_state += 0x9E3779B97F4A7C15ull;
  return (unsigned)(au_splitmix64(rng_state) % bound);
}

static unsigned long long line_of(int index) { return 0x2000ull + (unsigned)index * 64u; }

static void new_value(uint64_t *words) {
  write_counter++;
  for (unsigned i = 0; i < AU_LINE_WORDS; i++) {
    words[i] = (write_counter << 8) | i;
  }
}

static int find_line(unsigned long long addr) {
  for (int i = 0; i < DEV_LINES; i++) {
    if (line_of(i) == addr) {
      return i;
    }
  }
  return -1;
}

static int alloc_slot(void) {
  for (int i = 0; i < DEV_SLOTS; i++) {
    if (!reqs[i].active) {
      return i;
    }
  }
  return -1;
}

static void device_send(int lane, int line, int opcode) {
  int slot = alloc_slot();
  struct dev_line *l = &lines[line];
  struct dev_req *r = &reqs[slot];
  memset(r, 0, sizeof(*r));
  r->active = 1;
  r->opcode = opcode;
  r->line = line;
  r->state_before = l->state;
  if (opcode == AU_D2H_CLEAN_EVICT_NO_DATA) {
    l->clean_req = slot;
    l->state = ST_I;
  } else {
    l->main_req = slot;
  }
  if (opcode == AU_D2H_DIRTY_EVICT || opcode == AU_D2H_CLEAN_EVICT) {
    memcpy(r->words, l->words, sizeof(r->words));
    l->state = ST_I;
  }
  if (opcode == AU_D2H_ITOM_WR) {
    new_value(r->words);
  }
  au_host_d2h_req(lane, opcode, slot, line_of(line));
}

static void answer_snoop(const struct snoop_msg *s);

static void request_done(struct dev_req *r) {
  struct dev_line *l = &lines[r->line];
  if (r->opcode == AU_D2H_CLEAN_EVICT_NO_DATA) {
    l->clean_req = -1;
  } else {
    l->main_req = -1;
  }
  r->active = 0;
  if (l->deferred) {
    l->deferred = 0;
    answer_snoop(&l->deferred_snoop);
  }
}

static void install(struct dev_req *r) {
  struct dev_line *l = &lines[r->line];
  switch (r->opcode) {
    case AU_D2H_RD_CURR:
      /* a line released at the GO may be written by the peer before the data arrives */
      CHECK(same_line(r->words, r->go_shadow), "RdCurr data stale on line %d", r->line);
      break;
    case AU_D2H_RD_SHARED:
      CHECK(same_line(r->words, shadow[r->line]), "RdShared data stale on line %d", r->line);
      memcpy(l->words, r->words, sizeof(l->words));
      l->state = r->go_state == AU_STATE_S ? ST_S : ST_E;
      break;
    case AU_D2H_RD_OWN:
      CHECK(same_line(r->words, shadow[r->line]), "RdOwn data stale on line %d", r->line);
      memcpy(l->words, r->words, sizeof(l->words));
      l->words[rnd(AU_LINE_WORDS)] = ++write_counter << 8;
      l->state = ST_M;
      break;
    case AU_D2H_RD_OWN_NO_DATA:
      new_value(l->words);
      l->state = ST_M;
      break;
    default:
      break;
  }
}

static void device_go(const struct go_msg *g) {
  struct dev_req *r = &reqs[g->cqid];
  CHECK(r->active && !r->got_go, "GO for CQID %d, which waits for none", g->cqid);
  if (!r->active || r->got_go) {
    return;
  }
  if (r->opcode != AU_D2H_CLEAN_EVICT_NO_DATA && lines[r->line].clean_req >= 0) {
    CHECK(0, "GO of a later request before the CleanEvictNoData of line %d", r->line);
  }
  r->got_go = 1;
  r->go_state = g->state;
  memcpy(r->go_shadow, shadow[r->line], sizeof(r->go_shadow));
  switch (r->opcode) {
    case AU_D2H_CLEAN_EVICT_NO_DATA:
      request_done(r);
      break;
    case AU_D2H_DIRTY_EVICT:
    case AU_D2H_CLEAN_EVICT:
    case AU_D2H_ITOM_WR:
      CHECK(g->opcode == AU_H2D_GO_WRITE_PULL, "no GO-WritePull");
      if (r->snooped_fwd) {
        send_data(g->uqid, 1, 0, r->words);
      } else {
        if (r->opcode != AU_D2H_CLEAN_EVICT) {
          memcpy(shadow[r->line], r->words, sizeof(r->words));
        }
        send_data(g->uqid, 0, 0, r->words);
      }
      request_done(r);
      break;
    case AU_D2H_RD_OWN_NO_DATA:
      install(r);
      request_done(r);
      break;
    default:
      if (r->got_data) {
        install(r);
        request_done(r);
      }
      break;
  }
}

static void device_data(const struct data_msg *d) {
  struct dev_req *r = &reqs[d->cqid];
  CHECK(r->active && !r->got_data, "data for CQID %d, which waits for none", d->cqid);
  if (!r->active || r->got_data) {
    return;
  }
  r->got_data = 1;
  memcpy(r->words, d->words, sizeof(r->words));
  if (r->got_go) {
    install(r);
    request_done(r);
  }
}

static void respond(const struct snoop_msg *s, int rsp, const uint64_t *words) {
  if (words) {
    send_data(s->uqid, 0, 0, words);
  }
  lines[find_line(s->line)].snoop_open = 0;
  au_host_d2h_rsp(rsp, s->uqid);
}

static void answer_snoop(const struct snoop_msg *s) {
  int index = find_line(s->line);
  struct dev_line *l = &lines[index];
  struct dev_req *r = l->main_req >= 0 ? &reqs[l->main_req] : NULL;

  /* pending request on the line */
  if (r) {
    if (r->opcode == AU_D2H_DIRTY_EVICT) {
      if (s->opcode == AU_SNP_CUR) {
        respond(s, AU_RSP_V_FWD_V, r->words);
        return;
      }
      r->snooped_fwd = 1;
      memcpy(shadow[index], r->words, sizeof(r->words));
      respond(s, AU_RSP_I_FWD_M, r->words);
      return;
    }
    if (r->opcode == AU_D2H_CLEAN_EVICT) {
      respond(s, s->opcode == AU_SNP_CUR ? AU_RSP_V_HIT_V : AU_RSP_I_HIT_SE, NULL);
      return;
    }
    if (r->opcode == AU_D2H_ITOM_WR) {
      respond(s, AU_RSP_I_HIT_I, NULL);
      return;
    }
    if (!r->got_go) {
      if (r->state_before == ST_S) {
        if (s->opcode == AU_SNP_INV) {
          r->state_before = ST_I;
          l->state = ST_I;
          respond(s, AU_RSP_I_HIT_SE, NULL);
        } else {
          respond(s, s->opcode == AU_SNP_DATA ? AU_RSP_S_HIT_SE : AU_RSP_V_HIT_V, NULL);
        }
      } else {
        respond(s, AU_RSP_I_HIT_I, NULL);
      }
      return;
    }
    l->deferred = 1;
    l->deferred_snoop = *s;
    return;
  }

  /* stable state */
  switch (l->state) {
    case ST_M:
      if (s->opcode == AU_SNP_DATA) {
        memcpy(shadow[index], l->words, sizeof(l->words));
        l->state = ST_S;
        respond(s, AU_RSP_S_FWD_M, l->words);
      } else if (s->opcode == AU_SNP_INV) {
        memcpy(shadow[index], l->words, sizeof(l->words));
        l->state = ST_I;
        respond(s, AU_RSP_I_FWD_M, l->words);
      } else {
        respond(s, AU_RSP_V_FWD_V, l->words);
      }
      break;
    case ST_E:
    case ST_S:
      if (s->opcode == AU_SNP_DATA) {
        l->state = ST_S;
        respond(s, AU_RSP_S_HIT_SE, NULL);
      } else if (s->opcode == AU_SNP_INV) {
        l->state = ST_I;
        respond(s, AU_RSP_I_HIT_SE, NULL);
      } else {
        respond(s, AU_RSP_V_HIT_V, NULL);
      }
      break;
    default:
      respond(s, AU_RSP_I_HIT_I, NULL);
      break;
  }
}

static void device_snoop(const struct snoop_msg *s) {
  int index = find_line(s->line);
  CHECK(index >= 0, "snoop of line 0x%llx, which the device never used", s->line);
  if (index < 0) {
    return;
  }
  CHECK(!lines[index].snoop_open, "second snoop outstanding on line %d", index);
  lines[index].snoop_open = 1;
  answer_snoop(s);
}

static void device_issue(int lane, int line) {
  struct dev_line *l = &lines[line];
  if (l->main_req >= 0 || l->deferred || alloc_slot() < 0) {
    return;
  }
  switch (l->state) {
    case ST_I: {
      static const int opcodes[] = {AU_D2H_RD_SHARED, AU_D2H_RD_SHARED, AU_D2H_RD_OWN,
                                    AU_D2H_RD_OWN_NO_DATA, AU_D2H_RD_CURR, AU_D2H_ITOM_WR};
      device_send(lane, line, opcodes[rnd(6)]);
      break;
    }
    case ST_S:
      if (l->clean_req >= 0) {
        break;
      }
      device_send(lane, line, rnd(2) ? AU_D2H_RD_OWN : AU_D2H_CLEAN_EVICT_NO_DATA);
      break;
    case ST_E:
      if (rnd(3) == 0) {
        new_value(l->words);
        l->state = ST_M;
      } else {
        device_send(lane, line, rnd(2) ? AU_D2H_CLEAN_EVICT : AU_D2H_CLEAN_EVICT_NO_DATA);
      }
      break;
    default:
      if (rnd(2)) {
        new_value(l->words);
      } else {
        device_send(lane, line, AU_D2H_DIRTY_EVICT);
      }
      break;
  }
}

static void device_step(int issue) {
  struct go_msg go;
  struct data_msg data;
  struct snoop_msg snoop;
  unsigned long long line;
  unsigned long long cycle;
  svBitVecVal vec[AU_LINE_VEC_WORDS];

  if (issue && rnd(4) == 0) {
    int first = (int)rnd(DEV_LINES);
    device_issue(0, first);
    if (rnd(2)) {
      device_issue(1, (first + 1 + (int)rnd(DEV_LINES - 1)) % DEV_LINES);
    }
  }
  au_host_tick();
  for (int lane = 0; lane < 2 && pop_go(&go); lane++) {
    device_go(&go);
  }
  if (pop_data(&data)) {
    device_data(&data);
  }
  if (pop_snoop(&snoop)) {
    device_snoop(&snoop);
  }

  /* a peer write needs every device copy gone */
  while (au_host_peer_log_pop(&line, vec, &cycle)) {
    int index = find_line(line);
    CHECK(index >= 0, "peer wrote an unknown line");
    if (index >= 0) {
      struct dev_line *l = &lines[index];
      int owner_to_be = l->main_req >= 0 && reqs[l->main_req].got_go &&
                        reqs[l->main_req].opcode != AU_D2H_RD_CURR;
      CHECK(l->state == ST_I && !owner_to_be, "peer wrote line %d while the device held it",
            index);
      au_vec_to_words(vec, shadow[index]);
    }
  }

  /* clean copies must match memory */
  for (int i = 0; i < DEV_LINES; i++) {
    if ((lines[i].state == ST_S || lines[i].state == ST_E) && lines[i].main_req < 0) {
      if (!same_line(lines[i].words, shadow[i])) {
        CHECK(0, "clean copy of line %d differs from memory", i);
        lines[i].state = ST_I;
      }
    }
  }
}

static void test_random(unsigned seed, int peer, int cycles) {
  int pending;
  unsigned long long observed = 0;
  unsigned long long observe_line;
  unsigned long long observe_start;
  unsigned long long observe_end;
  int observe_has_data;
  int observe_poison;
  svBitVecVal observe_vec[AU_LINE_VEC_WORDS];
  start(seed, 40);
  au_host_knob("peer", peer != 0);
  if (peer > 1) {
    au_host_knob("snoop_any_pct", 30);
    au_host_knob("go_release_pct", 30);
  }
  au_host_knob("peer_rate", 60);
  au_host_peer_range(0x2000, 0);
  rng_state = seed * 7919ull;
  write_counter = 0;
  for (int i = 0; i < DEV_LINES; i++) {
    memset(&lines[i], 0, sizeof(lines[i]));
    lines[i].main_req = -1;
    lines[i].clean_req = -1;
    init_line(line_of(i), shadow[i]);
  }
  memset(reqs, 0, sizeof(reqs));

  /* traffic, then quiesce */
  for (int c = 0; c < cycles && !test_failed; c++) {
    device_step(1);
    while (au_host_observe_pop(&observe_line, observe_vec, &observe_has_data, &observe_poison,
                               &observe_start, &observe_end)) {
      CHECK(find_line(observe_line) >= 0 && observe_start <= observe_end && !observe_poison,
            "bad observation of line 0x%llx", observe_line);
      observed++;
    }
  }
  au_host_knob("peer", 0);
  for (int c = 0; c < 2000 && au_host_outstanding(); c++) {
    device_step(0);
  }

  /* write back every line and compare memory */
  for (int i = 0; i < DEV_LINES; i++) {
    if (lines[i].state == ST_M) {
      device_send(0, i, AU_D2H_DIRTY_EVICT);
    } else if (lines[i].state != ST_I) {
      device_send(0, i, AU_D2H_CLEAN_EVICT_NO_DATA);
    }
  }
  for (int c = 0; c < 2000 && au_host_outstanding(); c++) {
    device_step(0);
  }
  pending = au_host_outstanding();
  CHECK(pending == 0, "%d transactions left", pending);
  for (int i = 0; i < DEV_LINES; i++) {
    uint64_t image[AU_LINE_WORDS];
    au_host_line_words(line_of(i), image);
    CHECK(same_line(image, shadow[i]), "host image of line %d differs", i);
  }
  printf("  seed %u peer %d: %llu requests, %llu snoops, %llu peer writes, %llu bogus pulls\n",
         seed, peer, au_host_count("d2h_req"), au_host_count("snoop"),
         au_host_count("peer_write"), au_host_count("bogus_data"));
  if (peer > 1) {
    printf("  %llu snoops of unheld lines, %llu lines released at the GO, %llu observations\n",
           au_host_count("snoop_unneeded"), au_host_count("go_released"), observed);
    CHECK(au_host_count("snoop_unneeded") > 50 && au_host_count("go_released") > 50,
          "imprecise snoops or early line release did not happen");
  }
  if (peer) {
    CHECK(observed > 100, "too few observations");
    CHECK(au_host_count("snoop") > 100, "too few snoops");
  } else {
    CHECK(au_host_count("snoop") == 0, "snoops sent with the second agent off");
  }
  CHECK(au_host_errors() == 0 && au_host_final_check() == 0, "errors %d", au_host_errors());
}

static void test_random_no_peer(void) { test_random(21, 0, 20000); }
static void test_random_peer_a(void) { test_random(22, 1, 40000); }
static void test_random_peer_b(void) { test_random(23, 1, 40000); }
static void test_random_peer_early(void) { test_random(24, 2, 40000); }

/* ------------------------------------------------------------------------ */

static void run(const char *name, void (*body)(void)) {
  printf("test %s\n", name);
  fflush(stdout);
  test_failed = 0;
  body();
  if (test_failed) {
    failed++;
    printf("FAIL %s\n", name);
  } else {
    passed++;
    printf("pass %s\n", name);
  }
  fflush(stdout);
}

int main(void) {
  run("read_shared", test_read_shared);
  run("grants", test_grants);
  run("dirty_evict", test_dirty_evict);
  run("clean_evicts", test_clean_evicts);
  run("ordering_per_line", test_ordering_per_line);
  run("latency", test_latency);
  run("injection", test_injection);
  run("snoops", test_snoops);
  run("errors_detected", test_errors_detected);
  run("reset", test_reset);
  run("random_no_peer", test_random_no_peer);
  run("random_peer_early", test_random_peer_early);
  run("random_peer_a", test_random_peer_a);
  run("random_peer_b", test_random_peer_b);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
