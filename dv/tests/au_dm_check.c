/* Unit checks of the device-memory model's own checks */

#include <stdio.h>
#include <string.h>

#include "au_dpi.h"

/* Entry points of au_dm.c used here */
void au_dm_init(unsigned int seed);
void au_dm_config(unsigned long long base_line, unsigned long long lines, int interleave_shift,
                  int granule_shift);
long long au_dm_map(long long host_line);
void au_dm_bias_set(long long granule, int state);
int au_dm_mem_request(int master, int write, long long addr, int len, int size, int burst,
                      int user, int bus_bytes, long long cycle, int *resp);
void au_dm_mem_release(int ticket, long long cycle);
void au_dm_mem_write(int master, long long mem_line, const svBitVecVal *data, long long mask,
                     int poison);
void au_dm_mem_read(long long mem_line, svBitVecVal *data, int *poison);
void au_dm_image_line(long long host_line, svBitVecVal *data);
void au_dm_tick(long long cycle);
void au_dm_cpu_read(long long line, int snp);
void au_dm_cpu_write(long long line, long long mask);
int au_dm_m2s_req_pop(int *opcode, int *snp, int *tag, long long *line);
int au_dm_m2s_rwd_pop(int *opcode, int *snp, int *tag, long long *line, int *poison,
                      long long *mask, svBitVecVal *data);
void au_dm_s2m_ndr(int opcode, int tag);
void au_dm_s2m_drs(int tag, int poison, const svBitVecVal *data);
void au_dm_d2h_req(int opcode, int cqid, unsigned long long line);
int au_dm_outstanding(void);
int au_dm_h2d_rsp_pop(int *opcode, int *state, int *cqid, int *uqid);
long long au_dm_stalled(long long cycle);
int au_dm_errors(void);
int au_dm_knob(const char *name, long long value);
int au_dm_cancel_seen(long long granule);
int au_dm_cancel_other(long long granule);
void au_dm_m2s_held(int requests, int writes);
int au_dm_recalls_open(long long granule);

static int failures;
static int checks;

static void expect(int condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    printf("FAIL: %s\n", what);
  } else {
    printf("ok: %s\n", what);
  }
}

/* Errors the model reported while running one step */
static int errors_of(int before) { return au_dm_errors() - before; }

#define BASE 0x4000000ull
#define LINES 32768ull

int main(void) {
  svBitVecVal vec[AU_LINE_VEC_WORDS];
  svBitVecVal image[AU_LINE_VEC_WORDS];
  int resp;
  int before;
  int ticket;
  int opcode;
  int snp;
  int tag;
  int poison;
  long long line;
  long long mask;
  int ok = 1;

  printf("device-memory model checks\n");
  au_ref_init(1, 64, 0);
  au_dm_init(1);
  au_dm_config(BASE, LINES, 12, 16);

  /* Address layout: channel in bit 51, interleave bit removed */
  expect(au_dm_map(BASE) == 0, "first line of the window maps to memory line 0");
  expect(au_dm_map(BASE + 64) == (long long)(1ull << 45), "line 64 is line 0 of channel 1");
  expect(au_dm_map(BASE + 128) == 64, "line 128 is line 64 of channel 0");
  for (unsigned long long k = 0; k < LINES; k += 37) {
    for (unsigned long long j = 0; j < k; j += 997) {
      ok &= au_dm_map((long long)(BASE + j)) != au_dm_map((long long)(BASE + k));
    }
  }
  expect(ok, "the mapping gives different memory lines to different window lines");

  /* The image starts with the initial pattern of the host line */
  au_dm_image_line((long long)(BASE + 70), image);
  au_ref_init_line((long long)(BASE + 70), vec);
  expect(memcmp(image, vec, sizeof(vec)) == 0, "untouched image line holds its initial pattern");

  /* Ordering of the memory masters */
  au_dm_bias_set(0, 1);
  before = au_dm_errors();
  ticket = au_dm_mem_request(0, 1, au_dm_map(BASE + 1) << 6, 0, 6, 1, 0, 64, 10, &resp);
  au_dm_mem_request(1, 0, au_dm_map(BASE + 1) << 6, 0, 6, 1, 0, 64, 11, &resp);
  expect(errors_of(before) == 1, "a host-path read while a cache-path write waits for B fails");
  au_dm_mem_release(ticket, 12);
  before = au_dm_errors();
  au_dm_mem_request(1, 0, au_dm_map(BASE + 1) << 6, 0, 6, 1, 0, 64, 13, &resp);
  expect(errors_of(before) == 0, "a read after the B passes");

  /* Bias of the cache path */
  before = au_dm_errors();
  au_dm_mem_request(0, 0, au_dm_map(BASE + 2000) << 6, 0, 6, 1, 0, 64, 14, &resp);
  expect(errors_of(before) == 1, "a cache-path read of a host-bias granule fails");
  before = au_dm_errors();
  au_dm_mem_request(0, 0, (long long)(1ull << 52), 0, 6, 1, 0, 64, 15, &resp);
  expect(errors_of(before) == 1, "an address outside the window fails");
  before = au_dm_errors();
  au_dm_mem_request(0, 0, au_dm_map(BASE + 3) << 6, 3, 6, 1, 0, 64, 16, &resp);
  expect(errors_of(before) == 0, "a four-line read of a device-bias granule passes");

  /* Poison written without an injected error */
  before = au_dm_errors();
  memset(vec, 0, sizeof(vec));
  au_dm_mem_write(0, au_dm_map(BASE + 5), vec, -1, 1);
  expect(errors_of(before) == 1, "a poisoned write without an injected error fails");

  /* One S2M response per M2S request */
  au_dm_cpu_read((long long)(BASE + 9), 2);
  au_dm_tick(20);
  expect(au_dm_m2s_req_pop(&opcode, &snp, &tag, &line) == 1 && line == (long long)(BASE + 9),
         "a CPU read sends MemRd");
  before = au_dm_errors();
  au_dm_s2m_ndr(0, tag);
  expect(errors_of(before) == 1, "NDR to a MemRd fails");
  au_dm_cpu_read((long long)(BASE + 10), 2);
  au_dm_tick(21);
  au_dm_m2s_req_pop(&opcode, &snp, &tag, &line);
  au_ref_init_line((long long)(BASE + 10), vec);
  before = au_dm_errors();
  au_dm_s2m_drs(tag, 0, vec);
  expect(errors_of(before) == 0 && au_ref_errors() == 0, "the right DRS passes");
  before = au_dm_errors();
  au_dm_s2m_drs(tag, 0, vec);
  expect(errors_of(before) == 1, "a second DRS for the same tag fails");

  /* A wrong DRS value reaches the reference model */
  au_dm_cpu_read((long long)(BASE + 11), 2);
  au_dm_tick(22);
  au_dm_m2s_req_pop(&opcode, &snp, &tag, &line);
  au_ref_init_line((long long)(BASE + 11), vec);
  vec[0] ^= 1;
  au_dm_s2m_drs(tag, 0, vec);
  expect(au_ref_errors() > 0, "a DRS with a wrong byte is reported by the reference model");

  /* Host guarantee 8: no M2S request while the block owns the line */
  au_dm_bias_set(0, 0);
  au_dm_d2h_req(AU_D2H_RD_OWN, 5, BASE + 20);
  au_dm_tick(30);
  expect(au_dm_m2s_req_pop(&opcode, &snp, &tag, &line) == 1, "RdOwn is served by a MemRd");
  au_ref_init_line((long long)(BASE + 20), vec);
  au_dm_s2m_drs(tag, 0, vec);
  au_dm_cpu_write((long long)(BASE + 20), -1);
  for (int cycle = 31; cycle < 200; cycle++) {
    au_dm_tick(cycle);
  }
  expect(au_dm_m2s_rwd_pop(&opcode, &snp, &tag, &line, &poison, &mask, vec) == 0,
         "a CPU write waits while the block owns the line");
  expect(au_dm_outstanding() > 0, "the RdOwn and the write are still open");

  /* Hang detection: open accesses that have not moved since the DRS */
  expect(au_dm_stalled(199) >= 160, "open accesses that do not move are reported as stalled");
  {
    int state;
    int cqid;
    int uqid;
    expect(au_dm_h2d_rsp_pop(&opcode, &state, &cqid, &uqid) == 1 && cqid == 5,
           "the GO of the RdOwn is queued");
  }
  expect(au_dm_stalled(205) == 6, "a GO counts as progress");

  /* The end-of-test image check covers the device-memory image */
  au_dm_cpu_write((long long)(BASE + 40), -1);
  au_dm_tick(300);
  expect(au_dm_m2s_rwd_pop(&opcode, &snp, &tag, &line, &poison, &mask, vec) == 1 &&
             line == (long long)(BASE + 40),
         "a CPU write sends MemWr");
  au_dm_mem_write(1, au_dm_map(BASE + 40), vec, mask, 0);
  au_dm_s2m_ndr(0, tag);
  au_dm_image_line((long long)(BASE + 40), image);
  expect(au_ref_check_image((long long)(BASE + 40), image) == 0,
         "the image of a line the CPU wrote matches the model");
  image[5] ^= 0x10u;
  expect(au_ref_check_image((long long)(BASE + 40), image) == 1,
         "a changed byte of the device-memory image is reported");

  /* A recall GO held by the test waits for its release */
  au_dm_bias_set(0, 3);
  au_dm_knob("go_hold_base", (long long)(BASE + 50));
  au_dm_knob("go_hold_lines", 1);
  au_dm_d2h_req(AU_D2H_RD_OWN_NO_DATA, 7, BASE + 50);
  for (int cycle = 400; cycle < 700; cycle++) {
    au_dm_tick(cycle);
  }
  {
    int state;
    int cqid;
    int uqid;
    expect(au_dm_h2d_rsp_pop(&opcode, &state, &cqid, &uqid) == 0, "a held recall GO is not sent");
    au_dm_knob("go_hold_lines", 0);
    au_dm_tick(700);
    expect(au_dm_h2d_rsp_pop(&opcode, &state, &cqid, &uqid) == 1 && cqid == 7,
           "the recall GO is sent once released");
  }

  /* A caching read waiting for a flip to host bias may cancel a flip to device bias of another
     granule, and nothing else may */
  {
    long long granule_lines = 1024;
    long long device_line = (long long)BASE + 8 * granule_lines + 3;
    au_dm_bias_set(8, 1);
    au_dm_bias_set(9, 3);
    expect(au_dm_cancel_other(9) == 0 && au_dm_cancel_seen(9) == 0,
           "a flip to device bias with no caching read open may not be cancelled");
    au_dm_cpu_read((long long)BASE + 10 * granule_lines + 3, 1);
    au_dm_tick(800);
    au_dm_m2s_req_pop(&opcode, &snp, &tag, &line);
    au_ref_init_line(line, vec);
    au_dm_s2m_drs(tag, 0, vec);
    au_dm_cpu_read(device_line + 1, 2);
    au_dm_tick(801);
    au_dm_m2s_req_pop(&opcode, &snp, &tag, &line);
    au_ref_init_line(line, vec);
    au_dm_s2m_drs(tag, 0, vec);
    expect(au_dm_cancel_other(9) == 0,
           "a caching read of a host-bias granule and a SnpCur read of a device-bias one may not cancel");
    au_dm_cpu_read(device_line, 1);
    au_dm_tick(802);
    expect(au_dm_m2s_req_pop(&opcode, &snp, &tag, &line) == 1 && line == device_line &&
               au_dm_cancel_other(9) == 0 && au_dm_cancel_seen(9) == 0,
           "a caching read of a device-bias granule may not cancel while the intake moves");
    /* The block holds an M2S message from cycle 803 on, so the intake may
       stall in cycle 1058 */
    au_dm_m2s_held(1, 0);
    for (int cycle = 803; cycle < 1058; cycle++) {
      au_dm_tick(cycle);
    }
    expect(au_dm_cancel_other(9) == 0,
           "a caching read may not cancel before a message has waited 256 cycles");
    au_dm_tick(1058);
    expect(au_dm_cancel_other(9) == 1 && au_dm_cancel_seen(9) == 0,
           "a caching read of a device-bias granule may cancel once the intake may stall");
    au_dm_bias_set(11, 3);
    au_dm_tick(1059);
    expect(au_dm_cancel_other(11) == 1,
           "a caching read still waiting when the flip is asked for may cancel it in a stall");
    au_dm_m2s_held(0, 0);
    au_dm_tick(1060);
    au_dm_bias_set(13, 3);
    au_dm_m2s_held(0, 2);
    for (int cycle = 1061; cycle < 1400; cycle++) {
      au_dm_m2s_held(0, cycle % 100 == 0 ? 0 : 2);
      au_dm_tick(cycle);
    }
    expect(au_dm_cancel_other(13) == 0,
           "a caching read may not cancel while each held message leaves within 256 cycles");
    au_dm_m2s_held(0, 0);
    au_ref_init_line(device_line, vec);
    au_dm_s2m_drs(tag, 0, vec);
    au_dm_bias_set(12, 3);
    au_dm_m2s_held(3, 0);
    for (int cycle = 1400; cycle < 1700; cycle++) {
      au_dm_tick(cycle);
    }
    expect(au_dm_cancel_other(12) == 0, "an answered read may not cancel a later flip");
    au_dm_m2s_held(0, 0);
    au_dm_tick(1700);
  }

  /* Recalls waiting for their GO hold the granule and every other granule's recalls */
  {
    long long first = (long long)BASE + 16 * 1024;
    long long other = (long long)BASE + 17 * 1024;
    int state;
    int cqid;
    int uqid;
    au_dm_bias_set(16, 3);
    au_dm_bias_set(17, 3);
    before = au_dm_errors();
    au_dm_d2h_req(AU_D2H_RD_OWN_NO_DATA, 20, (unsigned long long)first + 5);
    au_dm_d2h_req(AU_D2H_RD_OWN_NO_DATA, 21, (unsigned long long)first + 6);
    expect(errors_of(before) == 0 && au_dm_recalls_open(16) == 2, "ascending recalls pass");
    au_dm_d2h_req(AU_D2H_RD_CURR, 22, (unsigned long long)first + 9);
    expect(errors_of(before) == 1, "a request to a granule whose recalls wait for their GO fails");
    before = au_dm_errors();
    au_dm_d2h_req(AU_D2H_RD_OWN_NO_DATA, 23, (unsigned long long)first);
    expect(errors_of(before) == 1, "a recall restarting the granule before its drain ends fails");
    before = au_dm_errors();
    au_dm_d2h_req(AU_D2H_RD_OWN_NO_DATA, 24, (unsigned long long)other);
    expect(errors_of(before) == 1, "a recall while another granule's recalls wait for their GO fails");
    for (int cycle = 1800; cycle < 1900; cycle++) {
      au_dm_tick(cycle);
      while (au_dm_h2d_rsp_pop(&opcode, &state, &cqid, &uqid)) {
      }
    }
    expect(au_dm_recalls_open(16) == 0 && au_dm_recalls_open(17) == 0,
           "every recall GO ends its recall");
    before = au_dm_errors();
    au_dm_d2h_req(AU_D2H_RD_OWN_NO_DATA, 25, (unsigned long long)other + 1);
    expect(errors_of(before) == 0, "a recall after the last GO of another granule passes");
  }

  printf("%d checks, %d failed\n", checks, failures);
  return failures != 0;
}
