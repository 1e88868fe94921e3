/* Unit checks of the reference model's ordering rules */

#include <stdio.h>
#include <string.h>

#include "au_dpi.h"

static int failures;
static int checks;

/* One full-line value on a 64-byte bus */
static void fill(svBitVecVal *vec, uint8_t value) {
  memset(vec, value, AU_LINE_VEC_WORDS * sizeof(svBitVecVal));
}

static void expect(int condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    printf("FAIL: %s\n", what);
  } else {
    printf("ok: %s\n", what);
  }
}

/* Full-line write of value to line, AW at start and B at end */
static void write_line(long long line, uint8_t value, long long start, long long end) {
  svBitVecVal vec[AU_LINE_VEC_WORDS];
  fill(vec, value);
  int ticket = au_ref_write_begin(0, 1, line * 64, 0, 6, 1, 15, start);
  au_ref_write_beat(ticket, 0, vec, -1);
  au_ref_write_done(ticket, 0, end);
}

/* Full-line read from start to end; returns the errors it raised */
static int read_line(long long line, uint8_t value, long long start, long long end) {
  svBitVecVal vec[AU_LINE_VEC_WORDS];
  fill(vec, value);
  int ticket = au_ref_read_begin(0, 2, line * 64, 0, 6, 1, 15, start);
  return au_ref_read_beat(ticket, 0, vec, 0, 1, end);
}

int main(void) {
  svBitVecVal vec[AU_LINE_VEC_WORDS];

  printf("reference model checks\n");
  au_ref_init(1, 64, 0);
  au_ref_init_line(5, vec);

  /* Sequential writes: only the last is legal once its B is out */
  write_line(10, 0x11, 10, 20);
  write_line(10, 0x22, 30, 40);
  expect(read_line(10, 0x22, 50, 60) == 0, "read after two ordered writes returns the second");
  expect(read_line(10, 0x11, 50, 60) > 0, "stale value after a later B is reported");

  /* Overlapping writes may land in either order */
  write_line(11, 0x33, 100, 130);
  write_line(11, 0x44, 110, 140);
  expect(read_line(11, 0x33, 150, 160) == 0, "overlapping writes: first value legal");
  expect(read_line(11, 0x55, 150, 160) > 0, "value never written is reported");

  /* A read overlapping a write may see the old or the new value */
  write_line(12, 0x66, 200, 200);
  {
    svBitVecVal data[AU_LINE_VEC_WORDS];
    int read = au_ref_read_begin(0, 3, 12 * 64, 0, 6, 1, 15, 205);
    int write = au_ref_write_begin(0, 4, 12 * 64, 0, 6, 1, 15, 206);
    fill(data, 0x77);
    au_ref_write_beat(write, 0, data, -1);
    fill(data, 0x66);
    expect(au_ref_read_beat(read, 0, data, 0, 1, 210) == 0, "read racing a write sees the old value");
    au_ref_write_done(write, 0, 215);
  }
  expect(read_line(12, 0x66, 220, 230) > 0, "old value after the racing write's B is reported");
  expect(read_line(12, 0x77, 220, 230) == 0, "new value after the racing write's B is legal");

  /* Untouched lines hold the initial pattern */
  {
    int read = au_ref_read_begin(0, 2, 5 * 64, 0, 6, 1, 15, 300);
    expect(au_ref_read_beat(read, 0, vec, 0, 1, 310) == 0, "untouched line returns the initial pattern");
    vec[3] ^= 0x100;
    read = au_ref_read_begin(0, 2, 5 * 64, 0, 6, 1, 15, 320);
    expect(au_ref_read_beat(read, 0, vec, 0, 1, 330) > 0, "wrong initial data is reported");
  }

  /* DECERR above the physical address range */
  {
    svBitVecVal data[AU_LINE_VEC_WORDS];
    int read = au_ref_read_begin(0, 5, 1ll << 52, 0, 6, 1, 15, 400);
    fill(data, 0);
    expect(au_ref_read_beat(read, 0, data, 0, 1, 410) > 0, "OKAY above 2^52 is reported");
  }

  /* Image check after quiescence */
  fill(vec, 0x22);
  expect(au_ref_check_image(10, vec) == 0, "final image of line 10 accepted");
  fill(vec, 0x11);
  expect(au_ref_check_image(10, vec) > 0, "stale final image of line 10 reported");

  /* Lines checked at the end of a maintenance command while other traffic runs */
  write_line(20, 0x81, 500, 510);
  fill(vec, 0x81);
  expect(au_ref_check_settled(20, 520, vec) == 0, "settled line holding its last write accepted");
  fill(vec, 0x5a);
  expect(au_ref_check_settled(20, 520, vec) > 0, "settled line without its last write reported");
  expect(au_ref_check_settled(20, 505, vec) < 0, "line written after the command was issued skipped");
  {
    svBitVecVal data[AU_LINE_VEC_WORDS];
    int write = au_ref_write_begin(0, 6, 21 * 64, 0, 6, 1, 15, 490);
    fill(data, 0x93);
    au_ref_write_beat(write, 0, data, -1);
    expect(au_ref_check_settled(21, 520, data) < 0, "line with a write in flight skipped");
    au_ref_write_done(write, 0, 530);
  }

  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures != 0;
}
