/* Unit tests of the reference model against hand-computed cases */
#include <stdio.h>
#include <string.h>

#include "fst_model_int.h"

static int passed;
static int failed;

#define CHECK(cond, ...)                              \
  do {                                                \
    if (cond) {                                       \
      passed++;                                       \
    } else {                                          \
      failed++;                                       \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);     \
      printf(__VA_ARGS__);                            \
      printf("\n");                                   \
    }                                                 \
  } while (0)

#define CHECK_EQ(got, want, what)                                                         \
  CHECK((unsigned long)(got) == (unsigned long)(want), "%s: got 0x%lx, want 0x%lx", what, \
        (unsigned long)(got), (unsigned long)(want))

static unsigned int rd(unsigned int addr) {
  unsigned int data;
  unsigned int mask;
  fst_model_reg_read(addr, &data, &mask);
  return data;
}

static unsigned int rd_mask(unsigned int addr) {
  unsigned int data;
  unsigned int mask;
  fst_model_reg_read(addr, &data, &mask);
  return mask;
}

static int wr(unsigned int addr, unsigned int data) {
  return fst_model_reg_write(addr, data, 0xF, -1);
}

static unsigned int rgb(unsigned int r, unsigned int g, unsigned int b) {
  return (r << 20) | (g << 10) | b;
}

/* Frame buffer filled with one value, then set pixel by pixel */
/* OUT_FLAGS.FADE at full motion compensation */
#define FADE_FULL_FLAGS (256u << 16)

static void fill_frame(unsigned int base, unsigned int stride, int width, int height,
                       unsigned int value) {
  int x;
  int y;
  for (y = 0; y < height; y++)
    for (x = 0; x < width; x++) fst_model_mem_write_word(base + y * stride + 4 * x, value);
}

static void set_pix(unsigned int base, unsigned int stride, int x, int y, unsigned int value) {
  fst_model_mem_write_word(base + y * stride + 4 * x, value);
}

static int post_raw(unsigned int base, unsigned int stride, unsigned long long pts) {
  wr(0x040, base);
  wr(0x044, stride);
  wr(0x048, (unsigned int)pts);
  wr(0x04C, (unsigned int)(pts >> 32));
  return wr(0x050, 0);
}

/* Post with an empty queue, as if the scheduler kept up */
static int post(unsigned int base, unsigned int stride, unsigned long long pts) {
  fst_model_queue_level(0);
  return post_raw(base, stride, pts);
}

static void set_size(int width, int height) {
  wr(0x080, (unsigned int)width | ((unsigned int)height << 16));
}

static unsigned long long used_pts(int index) {
  unsigned int lo = 0;
  unsigned int hi = 0;
  fst_model_frame_pts(index, &lo, &hi);
  return ((unsigned long long)hi << 32) | lo;
}

/* Registers */
static void test_registers(void) {
  static const struct {
    unsigned int addr;
    unsigned int reset;
    unsigned int rw;
  } regs[] = {
      {0x008, 0, 0x1},
      {0x014, 0, 0x3F},
      {0x024, 0, 0xFFFFF000},
      {0x040, 0, 0xFFFFFFFF},
      {0x044, 0, 0x00FFFFFF},
      {0x048, 0, 0xFFFFFFFF},
      {0x04C, 0, 0x1},
      {0x080, 3840 | (2160u << 16), 0x0FFF0FFF},
      {0x084, 1500, 0xFFFFF},
      {0x088, 96 | (48u << 16), 0x003F007F},
      {0x08C, 512, 0xFFFF},
      {0x090, 64, 0x3FFF},
      {0x094, 128, 0x1FF},
      {0x098, 1 | (10u << 8) | (16u << 16), 0x00FFFF01},
      {0x09C, 90000, 0xFFFFFFFF},
      {0x0C0, 750u << 16, 0xFFFFFFFF},
      {0x0C4, 128u << 8, 0xFF07},
      {0x0C8, 1 | (32u << 8) | (64u << 16) | (160u << 24), 0xFFFFFF01},
      {0x0CC, 3, 0x7},
  };
  static const unsigned int unmapped[] = {0x028, 0x03C, 0x05C, 0x0A0, 0x0D0, 0x114,
                                          0x168, 0x188, 0x200, 0xFFC, 0x02B};
  size_t i;
  unsigned int data;
  unsigned int mask;

  fst_model_init(1, 1, 1, 3840, 2160);
  CHECK_EQ(rd(0x000), 0x46535401u, "ID");
  CHECK_EQ(rd(0x004), 0x0870F007u, "BUILD");
  for (i = 0; i < sizeof regs / sizeof regs[0]; i++) {
    char what[40];
    snprintf(what, sizeof what, "reset of 0x%03x", regs[i].addr);
    CHECK_EQ(rd(regs[i].addr), regs[i].reset, what);
    CHECK_EQ(rd_mask(regs[i].addr), 0xFFFFFFFFu, what);
    if (regs[i].addr == 0x008) continue;
    CHECK_EQ(wr(regs[i].addr, 0xFFFFFFFF), 0, "write OKAY");
    snprintf(what, sizeof what, "mask of 0x%03x", regs[i].addr);
    CHECK_EQ(rd(regs[i].addr), regs[i].rw, what);
    wr(regs[i].addr, 0);
    CHECK_EQ(rd(regs[i].addr), 0, what);
  }

  /* partial strobes are ignored */
  CHECK_EQ(fst_model_reg_write(0x090, 5, 0x7, -1), 0, "partial strobe OKAY");
  CHECK_EQ(rd(0x090), 0, "partial strobe ignored");

  /* unmapped offsets */
  for (i = 0; i < sizeof unmapped / sizeof unmapped[0]; i++) {
    CHECK_EQ(fst_model_reg_read(unmapped[i], &data, &mask), 2, "unmapped read SLVERR");
    CHECK_EQ(fst_model_reg_write(unmapped[i], 1, 0xF, -1), 2, "unmapped write SLVERR");
  }

  /* address bits 1:0 are ignored */
  CHECK_EQ(rd(0x002), 0x46535401u, "ID at offset 2");
  wr(0x0C7, 5);
  CHECK_EQ(rd(0x0C4), 5, "MODE_CTRL written at offset 0xC7");
  wr(0x0C4, 128u << 8);

  /* read-only and write-only */
  CHECK_EQ(wr(0x000, 0), 0, "write to ID OKAY");
  CHECK_EQ(rd(0x000), 0x46535401u, "ID unchanged");
  CHECK_EQ(rd(0x050), 0, "DESC_POST reads 0");
  wr(0x008, 3);
  CHECK_EQ(rd(0x008), 1, "CNT_CLEAR reads 0");
  CHECK_EQ(rd_mask(0x00C), 0, "STATUS not predicted");

  /* minimal build */
  fst_model_init(0, 0, 0, 1920, 1080);
  CHECK_EQ(rd(0x004), (120u << 8) | (1080u << 16), "minimal BUILD");
  CHECK_EQ(rd(0x098), 0, "CADENCE_CTRL reads 0 without cadence");
  wr(0x098, 0xFFFFFFFF);
  CHECK_EQ(rd(0x098), 0, "CADENCE_CTRL ignores writes");
}

/* Descriptor checks, errors and the queue */
static void test_descriptors(void) {
  int k;

  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(320, 180);

  /* misaligned base, first error capture */
  CHECK_EQ(post(0x10000 + 4, 1280, 0), 2, "misaligned base SLVERR");
  CHECK_EQ(rd(0x018), 0x02, "ERR_STATUS MISALIGNED");
  CHECK_EQ(rd(0x01C), 0x80000001u, "ERR_FIRST MISALIGNED");
  CHECK_EQ(rd(0x020), 0x10004u, "ERR_ADDR DESC_BASE");
  CHECK_EQ(rd(0x010), 0x04, "IRQ ERROR");
  CHECK_EQ(rd(0x054), 0, "no sequence used");

  /* later errors keep the first capture */
  CHECK_EQ(post(0x20000, 1216, 0), 2, "undersized SLVERR");
  CHECK_EQ(rd(0x018), 0x06, "ERR_STATUS sticky");
  CHECK_EQ(rd(0x01C), 0x80000001u, "ERR_FIRST kept");
  CHECK_EQ(rd(0x020), 0x10004u, "ERR_ADDR kept");

  /* W1C of one bit keeps valid, clearing all drops it */
  wr(0x018, 0x02);
  CHECK_EQ(rd(0x018), 0x04, "W1C one bit");
  CHECK_EQ(rd(0x01C) >> 31, 1, "valid while not all zero");
  wr(0x018, 0xFF);
  CHECK_EQ(rd(0x018), 0, "W1C all");
  CHECK_EQ(rd(0x01C), 0x00000001u, "valid cleared, fields held");
  CHECK_EQ(rd_mask(0x01C), 0xFFFFFFFFu, "fields known once cleared");
  CHECK_EQ(rd(0x020), 0x10004u, "ERR_ADDR held");
  wr(0x010, 0x04);
  CHECK_EQ(rd(0x010), 0, "IRQ W1C");

  /* several causes, lowest captured */
  set_size(65, 62);
  CHECK_EQ(post(0x30020, 100, 0), 2, "many causes SLVERR");
  CHECK_EQ(rd(0x018), 0x0E, "MISALIGNED, UNDERSIZED, BAD_SIZE");
  CHECK_EQ(rd(0x01C), 0x80000001u, "lowest cause first");
  CHECK_EQ(rd(0x020), 0x30020u, "ERR_ADDR");
  wr(0x018, 0xFF);

  /* bad sizes one by one */
  set_size(3856, 180);
  CHECK_EQ(post(0x40000, 16384, 0), 2, "width above MAX_WIDTH");
  CHECK_EQ(rd(0x01C), 0x80000003u, "BAD_SIZE first");
  wr(0x018, 0xFF);
  set_size(48, 180);
  CHECK_EQ(post(0x40000, 16384, 0), 2, "width below 64");
  set_size(328, 180);
  CHECK_EQ(post(0x40000, 16384, 0), 2, "width not a multiple of 16");
  set_size(320, 182);
  CHECK_EQ(post(0x40000, 16384, 0), 2, "height not a multiple of 4");
  set_size(320, 2164);
  CHECK_EQ(post(0x40000, 16384, 0), 2, "height above MAX_HEIGHT");
  CHECK_EQ(rd(0x018), 0x08, "only BAD_SIZE");
  wr(0x018, 0xFF);
  wr(0x010, 0xFF);

  /* queue fills while disabled */
  set_size(64, 64);
  for (k = 0; k < 4; k++) CHECK_EQ(post_raw(0x100000 + k * 0x10000, 256, 1500u * k), 0, "accept");
  CHECK_EQ(rd(0x054), (4u << 16) | 4u, "QUEUE_STATUS level 4, next seq 4");
  CHECK_EQ(post_raw(0x200000, 256, 6000), 2, "queue full");
  CHECK_EQ(rd(0x018), 0x01, "QUEUE_FULL");
  CHECK_EQ(rd(0x01C), 0x80000000u, "ERR_FIRST QUEUE_FULL");
  CHECK_EQ(rd(0x054) >> 16, 4, "no sequence used");
  CHECK_EQ(fst_model_frame_seq(3), 3, "seq of frame 3");

  /* enabled: the level comes from the testbench */
  wr(0x008, 1);
  CHECK_EQ(rd_mask(0x054) & 7u, 0, "level unknown while enabled");
  fst_model_queue_level(2);
  CHECK_EQ(post_raw(0x200000, 256, 6000), 0, "accepted at level 2");
  fst_model_queue_level(4);
  CHECK_EQ(post_raw(0x210000, 256, 7500), 2, "rejected at level 4");
  CHECK_EQ(fst_model_reg_write(0x050, 0, 0xF, 2), 2, "unknown level follows SLVERR");
  CHECK_EQ(fst_model_reg_write(0x050, 0, 0xF, 0), 0, "unknown level follows OKAY");
  CHECK_EQ(fst_model_frame_count(), 6, "six accepted");
  CHECK_EQ(rd(0x054) >> 16, 6, "next seq 6");

}

/* Predictability of interrupt and error bits, reset */
static void test_pending(void) {
  unsigned int data;
  unsigned int mask;

  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  wr(0x014, 0x3F);
  CHECK_EQ(fst_model_irq(), 0, "no interrupt after reset");

  /* unknown level with another cause leaves QUEUE_FULL open */
  wr(0x008, 1);
  wr(0x040, 0x100010);
  wr(0x044, 256);
  CHECK_EQ(fst_model_reg_write(0x050, 0, 0xF, 2), 2, "misaligned post");
  fst_model_reg_read(0x018, &data, &mask);
  CHECK_EQ(data & mask, 0x02, "MISALIGNED known");
  CHECK_EQ(mask & 0x01, 0, "QUEUE_FULL open");
  CHECK_EQ(rd_mask(0x01C), 0xFFFFFF00u, "ERR_FIRST fields open, valid known");
  CHECK_EQ(fst_model_irq(), 1, "ERROR interrupt");
  wr(0x018, 0xFF);
  CHECK_EQ(rd(0x018), 0, "all clear after W1C");
  CHECK_EQ(rd_mask(0x01C), 0xFFFFFF00u, "valid known clear");
  wr(0x010, 0xFF);
  CHECK_EQ(fst_model_irq(), 0, "interrupt cleared");

  /* PTS error pending, then a W1C that may come before or after it */
  wr(0x008, 0);
  post(0x100000, 256, 3000);
  post(0x100000, 256, 3000);
  CHECK_EQ(rd_mask(0x018) & 0x10, 0, "PTS pending");
  CHECK_EQ(rd_mask(0x01C), 0x7FFFFF00u, "capture pending");
  CHECK_EQ(fst_model_irq(), FST_UNKNOWN, "interrupt open while pending");
  fst_model_settle();
  CHECK_EQ(rd(0x01C), 0x80000004u, "PTS captured once settled");
  CHECK_EQ(fst_model_irq(), 1, "interrupt after settle");
  post(0x100000, 256, 3000);
  wr(0x018, 0x10);
  fst_model_settle();
  CHECK_EQ(rd_mask(0x018) & 0x10, 0, "W1C racing a pending event stays open");
  wr(0x018, 0x10);
  CHECK_EQ(rd(0x018), 0, "W1C after settle is exact");
  CHECK_EQ(rd_mask(0x018), 0xFFFFFFFFu, "all known");

  /* ingest traffic at quiet points */
  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  post(0x100000, 256, 0);
  post(0x100000, 256, 1500);
  CHECK_EQ(rd_mask(0x150), 0, "traffic open while ingesting");
  fst_model_settle();
  CHECK_EQ(rd(0x150), 2u * 2u * 64u * 64u, "RD_BYTES_INGEST, even rows of two frames");
  CHECK_EQ(rd(0x154), 64u + 32u * 64u, "RD_BYTES_PREV, record line and plane");
  CHECK_EQ(rd(0x160), 2u * (2048u + 256u + 256u + 128u), "WR_BYTES");
  wr(0x008, 2);
  CHECK_EQ(rd(0x150), 0, "cleared at a quiet point");
  post(0x100000, 256, 3000);
  wr(0x008, 2);
  fst_model_settle();
  CHECK_EQ(rd_mask(0x150), 0, "clear during an ingest leaves the counters open");

  /* reset returns registers and makes the next frame the first */
  wr(0x090, 5);
  fst_model_mem_write_word(0x7000, 0x12345678);
  fst_model_reset();
  CHECK_EQ(rd(0x090), 64, "STATIC_THRESH reset");
  CHECK_EQ(rd(0x018), 0, "ERR_STATUS reset");
  CHECK_EQ(rd(0x054), 0, "QUEUE_STATUS reset");
  CHECK_EQ(fst_model_frame_count(), 0, "frames dropped");
  set_size(64, 64);
  post(0x100000, 256, 100);
  CHECK_EQ(used_pts(0), 100, "first frame after reset keeps its PTS");
  CHECK_EQ(fst_model_mem_read_word(0x7000), 0x12345678, "memory image kept");
}

/* PTS normalization */
static void test_pts(void) {
  unsigned long long wrap = 1ull << 33;

  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);

  /* wrap */
  post(0x100000, 256, wrap - 1500);
  post(0x100000, 256, 0);
  post(0x100000, 256, 1500);
  CHECK_EQ(used_pts(0), wrap - 1500, "first frame keeps its PTS");
  CHECK_EQ(used_pts(1), 0, "wrap to 0");
  CHECK_EQ(used_pts(2), 1500, "after wrap");

  /* not increasing, offset carried on */
  post(0x100000, 256, 1500);
  CHECK_EQ(used_pts(3), 3000, "equal PTS gets p + IN_PERIOD");
  post(0x100000, 256, 3000);
  CHECK_EQ(used_pts(4), 4500, "offset 1500 kept");
  fst_model_settle();
  CHECK_EQ(rd(0x018), 0x10, "PTS error after settle");
  CHECK_EQ(rd(0x01C), 0x80000004u, "ERR_FIRST PTS");
  CHECK_EQ(rd(0x020), 0, "ERR_ADDR 0 for PTS");
  wr(0x018, 0xFF);

  /* going backwards */
  post(0x100000, 256, 100);
  CHECK_EQ(used_pts(5), 6000, "backward PTS");
  CHECK_EQ(rd_mask(0x018) & 0x10u, 0, "PTS bit pending before settle");
  post(0x100000, 256, 1600);
  CHECK_EQ(used_pts(6), 7500, "offset 5900 kept");

  /* discontinuity, frame's own IN_PERIOD */
  wr(0x084, 3000);
  post(0x100000, 256, 1600 + 90001);
  CHECK_EQ(used_pts(7), 10500, "gap above PTS_GAP");
  post(0x100000, 256, 1600 + 90001 + 3000);
  CHECK_EQ(used_pts(8), 13500, "spacing kept after seek");
  post(0x100000, 256, 1600 + 90001 + 3000 + 90000);
  CHECK_EQ(used_pts(9), 13500 + 90000, "step equal to PTS_GAP is continuous");
  fst_model_settle();
  CHECK_EQ(rd(0x010) & 0x08u, 0x08, "DISCONT after settle");

  /* gap rule off */
  wr(0x09C, 0);
  post(0x100000, 256, 1600 + 90001 + 3000 + 90000 + 1000000);
  CHECK_EQ(used_pts(10), 13500 + 90000 + 1000000, "PTS_GAP 0 accepts any step");

  /* wrap of the difference: a step of 2^32 reads as negative */
  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  wr(0x09C, 0);
  post(0x100000, 256, 0);
  post(0x100000, 256, 1ull << 32);
  CHECK_EQ(used_pts(1), 1500, "difference of 2^32 is negative");
}

/* Phases at 120 Hz output */
static void run_rate(unsigned int in_period, const unsigned int (*want)[2], int count) {
  unsigned int seq_a;
  unsigned int seq_b;
  unsigned int phase;
  unsigned int flags;
  unsigned int size;
  int k;
  int status;
  char what[64];

  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_strict_timing(1);
  set_size(64, 64);
  wr(0x084, in_period);
  for (k = 0; k < 8; k++) post(0x100000 + 0x10000u * k, 256, 1000000ull + (unsigned long long)in_period * k);
  wr(0x008, 1);

  status = fst_model_out_start(0x40 | 0x80, &seq_a, &seq_b, &phase, &flags, &size);
  snprintf(what, sizeof what, "%u: first output", in_period);
  CHECK_EQ(status, 0, what);
  CHECK_EQ(flags, 0xC7 | FADE_FULL_FLAGS, what);
  CHECK_EQ(seq_a | (seq_b << 16), 0, what);
  CHECK_EQ(size, 64u | (64u << 16), what);

  for (k = 0; k < count; k++) {
    unsigned int adv = want[k][0] != (k > 0 ? want[k - 1][0] : 0) ? 0x20u : 0u;
    status = fst_model_out_start(adv | 0xC0, &seq_a, &seq_b, &phase, &flags, &size);
    snprintf(what, sizeof what, "%u Hz step %d", 90000 / in_period, k + 1);
    CHECK(status == 0 && seq_a == want[k][0] && seq_b == want[k][0] + 1 && phase == want[k][1] &&
              flags == (0xC4u | FADE_FULL_FLAGS | adv),
          "%s: status %d seq %u/%u phase %u flags 0x%x, want seq %u phase %u", what, status,
          seq_a, seq_b, phase, flags, want[k][0], want[k][1]);
  }
}

static void test_phases(void) {
  static const unsigned int hz24[][2] = {{0, 13107}, {0, 26214}, {0, 39321}, {0, 52428},
                                         {1, 0},     {1, 13107}, {1, 26214}};
  static const unsigned int hz25[][2] = {{0, 13653}, {0, 27306}, {0, 40960}, {0, 54613},
                                         {1, 2730},  {1, 16384}, {1, 30037}};
  static const unsigned int hz30[][2] = {{0, 16384}, {0, 32768}, {0, 49152}, {1, 0},
                                         {1, 16384}, {1, 32768}};
  static const unsigned int hz50[][2] = {{0, 27306}, {0, 54613}, {1, 16384}, {1, 43690},
                                         {2, 5461},  {2, 32768}, {2, 60074}};
  static const unsigned int hz60[][2] = {{0, 32768}, {1, 0}, {1, 32768}, {2, 0}, {2, 32768}};
  unsigned int seq_a;
  unsigned int seq_b;
  unsigned int phase;
  unsigned int flags;
  unsigned int size;

  run_rate(3750, hz24, 7);
  run_rate(3600, hz25, 7);
  run_rate(3000, hz30, 6);
  run_rate(1800, hz50, 7);
  run_rate(1500, hz60, 5);

  /* fractional output period, 119.88 Hz against frames 3754 ticks apart */
  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_strict_timing(1);
  set_size(64, 64);
  post(0x100000, 256, 0);
  post(0x110000, 256, 3754);
  post(0x120000, 256, 7508);
  wr(0x0C0, (750u << 16) | 0xC000u);
  wr(0x008, 1);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(phase, 13106, "750.75 / 3754");
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(phase, 26212, "1501.5 / 3754");
}

/* Late frames, size change and inconsistent flags */
static void test_timeline(void) {
  unsigned int seq_a;
  unsigned int seq_b;
  unsigned int phase;
  unsigned int flags;
  unsigned int size;
  int status;

  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  wr(0x084, 3000);
  post(0x100000, 256, 0);
  post(0x110000, 256, 3000);
  post(0x120000, 256, 6000);
  wr(0x008, 1);

  /* frame 1 late: first frame then one hold */
  status = fst_model_out_start(0x00, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(status, 0, "first frame alone");
  CHECK_EQ(flags, 0x07 | FADE_FULL_FLAGS, "LONE HOLD NO_FIELD");
  status = fst_model_out_start(0x00, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(flags, 0x07 | FADE_FULL_FLAGS, "held while B is late");
  CHECK_EQ(fst_model_retire_max(), 0, "nothing may retire");

  /* B ingested, pair not ready: hold again at p_a */
  status = fst_model_out_start(0x40, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(flags, 0x47 | FADE_FULL_FLAGS, "held, B ingested");
  /* pair ready: timeline restarts from p_0 */
  status = fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(status, 0, "pair shown");
  CHECK_EQ(phase, 16384, "750 / 3000 after the holds");
  CHECK_EQ(flags, 0xC4 | FADE_FULL_FLAGS, "pair flags");

  /* inconsistent flags */
  status = fst_model_out_start(0x20 | 0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(status, 3, "ADVANCE before B is due");
  CHECK_EQ(phase, 32768, "model keeps its own choice");
  status = fst_model_out_start(0x00, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(status, 3, "NEXT_INGESTED dropped");
  status = fst_model_out_start(0x20 | 0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(status, 0, "advance at 3000");
  CHECK_EQ(seq_a, 1, "A is frame 1");
  CHECK_EQ(fst_model_retire_max(), 1, "frame 0 may retire");

  /* size boundary */
  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  wr(0x084, 1500);
  post(0x100000, 256, 0);
  post(0x110000, 256, 1500);
  set_size(128, 64);
  post(0x120000, 512, 3000);
  post(0x130000, 512, 4500);
  wr(0x008, 1);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(phase, 32768, "pair 0-1");
  fst_model_out_start(0x60, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(flags, 0x75 | FADE_FULL_FLAGS, "size boundary: LONE NO_FIELD SIZE_BOUNDARY ADVANCE NEXT_INGESTED");
  CHECK_EQ(seq_a | (seq_b << 16), 1u | (1u << 16), "frame 1 alone");
  CHECK_EQ(size, 64u | (64u << 16), "old size");
  status = fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(status, 3, "PAIR_READY across sizes is inconsistent");
  status = fst_model_out_start(0x60, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(flags, 0x67 | FADE_FULL_FLAGS, "new-size frame held until its pair is ready");
  CHECK_EQ(size, 128u | (64u << 16), "new size");
  status = fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(flags, 0xC4 | FADE_FULL_FLAGS, "new-size pair");
  CHECK_EQ(phase, 32768, "from p_2 on");

  /* with workspace writes watched, ingested frames must have written their records */
  {
    unsigned int line[16];
    unsigned int expect[16];
    memset(line, 0, sizeof line);
    fst_model_init(1, 1, 1, 3840, 2160);
    set_size(64, 64);
    post(0x100000, 256, 0);
    post(0x110000, 256, 1500);
    wr(0x008, 1);
    fst_model_check_write(0x000000, line, expect);
    status = fst_model_out_start(0x00, &seq_a, &seq_b, &phase, &flags, &size);
    CHECK_EQ(status, 3, "first output before frame 0's record");
    fst_model_check_write(0x224000, line, expect);
    fst_model_check_write(0x224040, line, expect);
    status = fst_model_out_start(0x40, &seq_a, &seq_b, &phase, &flags, &size);
    CHECK_EQ(status, 3, "frame 1 ingested before its record");
    fst_model_check_write(WS_SLOT_SIZE + 0x224000, line, expect);
    fst_model_check_write(WS_SLOT_SIZE + 0x224040, line, expect);
    status = fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
    CHECK_EQ(status, 0, "records written");
  }
}

/* Decimator: a 2x2 corner of the plane, statistics and frame records */
static void test_decimator(void) {
  const unsigned int ws = 0x10000000u;
  const unsigned int slot = 0x280000u;
  unsigned int line[16];
  unsigned int expect[16];
  unsigned int flags;
  unsigned int sad;
  int k;

  fst_model_init(1, 1, 1, 3840, 2160);
  wr(0x024, ws);
  set_size(64, 64);
  fill_frame(0x100000, 256, 64, 64, 0);
  set_pix(0x100000, 256, 0, 0, rgb(1023, 1023, 1023));
  set_pix(0x100000, 256, 1, 0, rgb(1023, 1023, 1023) | 0xC0000000u);
  set_pix(0x100000, 256, 2, 0, rgb(512, 256, 100));
  set_pix(0x100000, 256, 3, 0, rgb(0, 1000, 0));
  for (k = 0; k < 4; k++) {
    set_pix(0x100000, 256, k, 1, 0x3FFFFFFFu);
    set_pix(0x100000, 256, k, 3, 0x3FFFFFFFu);
  }
  set_pix(0x100000, 256, 1, 2, rgb(0, 0, 1023));
  set_pix(0x100000, 256, 2, 2, rgb(100, 200, 300));
  set_pix(0x100000, 256, 3, 2, rgb(100, 200, 300));
  fill_frame(0x200000, 256, 64, 64, 0);
  post(0x100000, 256, 0);
  post(0x200000, 256, 1500);

  CHECK_EQ(fst_model_luma10(rgb(512, 256, 100)), 315, "luma 512,256,100");
  CHECK_EQ(fst_model_luma10(rgb(0, 1000, 0)), 586, "luma 0,1000,0");

  /* frame 0 into slot 2 */
  memset(line, 0, sizeof line);
  line[0] = 255u | (112u << 8);
  CHECK_EQ(fst_model_check_write(ws + 2 * slot, line, expect), 0, "plane row 0");
  line[0] = 14u | (45u << 8);
  CHECK_EQ(fst_model_check_write(ws + 2 * slot + 64, line, expect), 0, "plane row 1");
  line[0] = 0;
  CHECK_EQ(fst_model_check_write(ws + 2 * slot + 64 * 31, line, expect), 0, "plane row 31");
  CHECK_EQ(fst_model_check_write(ws + 2 * slot + 64 * 32, line, expect), 1,
           "row 32 is past the plane");
  CHECK_EQ(fst_model_check_write(ws + 2 * slot + 0x200000, line, expect), 0,
           "no statistics without a previous frame");
  CHECK_EQ(fst_model_check_write(ws + 2 * slot + 0x220000, line, expect), 0, "no static blocks");
  CHECK_EQ(fst_model_check_write(ws + 2 * slot + 0x224000, line, expect), 0,
           "record of a first frame");
  line[0] = 1021;
  line[2] = 1;
  line[7] = 1;
  line[15] = 1;
  CHECK_EQ(fst_model_check_write(ws + 2 * slot + 0x224040, line, expect), 0, "histogram");

  /* frame 1 cannot use slot 2 */
  memset(line, 0, sizeof line);
  CHECK_EQ(fst_model_check_write(ws + 2 * slot, line, expect), 1, "slot still held");

  /* frame 1 in slot 0 after frame 0 in slot 2 */
  fst_model_init(1, 1, 1, 3840, 2160);
  wr(0x024, ws);
  set_size(64, 64);
  post(0x100000, 256, 0);
  post(0x200000, 256, 1500);
  fst_model_check_write(ws + 2 * slot + 0x224000, line, expect);
  fst_model_check_write(ws + 2 * slot + 0x224040, line, expect);
  CHECK_EQ(fst_model_frame_stat(1, &flags, &sad), 0, "frame 1 stats");
  CHECK_EQ(flags, 0x0A, "previous valid and repeat");
  CHECK_EQ(sad, 426, "frame SAD 255 + 112 + 14 + 45");
  for (k = 0; k < 4; k++) {
    fst_model_check_write(ws + 0x200000 + 64u * k, line, expect);
    CHECK_EQ(expect[0], k == 0 ? (426u | 0x80000000u) : 0x80008000u, "block stats words 0, 1");
    CHECK_EQ(expect[1], 0x80008000u, "block stats words 2, 3");
    CHECK_EQ(expect[2], 0, "block stats padding");
  }
  fst_model_check_write(ws + 0x220000, line, expect);
  CHECK_EQ(expect[0], 0x0E, "static map row 0");
  fst_model_check_write(ws + 0x220040, line, expect);
  CHECK_EQ(expect[0], 0x0F, "static map row 1");
  fst_model_check_write(ws + 0x224000, line, expect);
  CHECK_EQ(expect[0], 0x0A, "record flags");
  CHECK_EQ(expect[1], 426, "record frame SAD");
  CHECK_EQ(expect[2], 15, "record static blocks");
  CHECK_EQ(expect[3], 6, "record histogram difference");
  CHECK_EQ(expect[4] | expect[15], 0, "record zero bytes");

  /* scene cut: a white frame after a black one */
  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  wr(0x094, 511);
  fill_frame(0x300000, 256, 64, 64, rgb(1023, 1023, 1023));
  post(0x200000, 256, 0);
  post(0x300000, 256, 1500);
  fst_model_frame_stat(1, &flags, &sad);
  CHECK_EQ(flags, 0x06, "scene cut at threshold 511");
  CHECK_EQ(sad, 255u * 1024u, "frame SAD of a full swing");
  fst_model_settle();
  CHECK_EQ(rd(0x010) & 0x10u, 0x10, "SCENE_CUT interrupt after settle");

  /* bad frame: one failed ingest beat, no flags, next frame without previous plane */
  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  fill_frame(0x300000, 256, 64, 64, rgb(1023, 1023, 1023));
  post(0x300000, 256, 0);
  post(0x300000, 256, 1500);
  post(0x300000, 256, 3000);
  fst_model_read_error(4, 0x300020, 0, -1);
  memset(line, 0, sizeof line);
  fst_model_check_write(0, line, expect);
  CHECK_EQ(expect[0], 0xFFFFFFFFu, "first beat of row 0 intact");
  CHECK_EQ(expect[1], 0, "second beat of row 0 zero");
  CHECK_EQ(expect[2], 0xFFFFFFFFu, "row 0 past the failed beat");
  CHECK_EQ(expect[7], 0xFFFFFFFFu, "end of plane row");
  CHECK_EQ(expect[8], 0, "row padding");
  fst_model_frame_stat(0, &flags, &sad);
  CHECK_EQ(flags, 0x01, "first frame bad");
  fst_model_frame_stat(1, &flags, &sad);
  CHECK_EQ(flags, 0x00, "no previous plane after a bad frame");
  fst_model_frame_stat(2, &flags, &sad);
  CHECK_EQ(flags, 0x0A, "third frame compares with the second");
  fst_model_settle();
  CHECK_EQ(rd(0x018), 0x40, "INGEST error");
  CHECK_EQ(rd(0x01C), 0x80000046u, "ERR_FIRST INGEST, ID 4");
  CHECK_EQ(rd(0x020), 0x300000u, "ERR_ADDR of the read");

  /* failed read of the previous plane: zeros in the SAD, frame bad */
  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  post(0x300000, 256, 0);
  post(0x300000, 256, 1500);
  fst_model_check_write(0x224000, line, expect);
  fst_model_check_write(0x224040, line, expect);
  fst_model_read_error(5, 0x000000, 0, -1);
  fst_model_check_write(WS_SLOT_SIZE + 0x224000, line, expect);
  CHECK_EQ(expect[0], 0x03, "bad, previous valid, no repeat");
  CHECK_EQ(expect[1], 4u * 8u * 255u, "SAD of a zeroed row of four blocks");
  CHECK_EQ(expect[2], 12, "other blocks static");
  CHECK_EQ(expect[3], 0, "histogram of the previous frame as recorded");
  fst_model_write_error(WS_SLOT_SIZE + 0x224000);
  fst_model_frame_stat(1, &flags, &sad);
  CHECK_EQ(flags, 0x03, "record write error adds bad in FRAME_STAT");
  fst_model_settle();
  CHECK_EQ(rd(0x01C), 0x80000056u, "ERR_FIRST INGEST, ID 5, before the write error");
  wr(0x018, 0xFF);

  /* failed read of the previous histogram, upper eight bins */
  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  post(0x300000, 256, 0);
  post(0x300000, 256, 1500);
  fst_model_check_write(0x224000, line, expect);
  fst_model_check_write(0x224040, line, expect);
  fst_model_read_error(5, 0x224060, 0, -1);
  fst_model_check_write(WS_SLOT_SIZE + 0x224000, line, expect);
  CHECK_EQ(expect[0], 0x03, "bad, previous valid");
  CHECK_EQ(expect[1], 0, "plane SAD unaffected");
  CHECK_EQ(expect[3], 1024, "bin 15 read as zero");

  /* error on a record write: record unchanged, frame bad for the next one */
  fst_model_init(1, 1, 1, 3840, 2160);
  set_size(64, 64);
  post(0x300000, 256, 0);
  post(0x300000, 256, 1500);
  post(0x300000, 256, 3000);
  fst_model_check_write(0x224000, line, expect);
  fst_model_check_write(0x224040, line, expect);
  fst_model_check_write(WS_SLOT_SIZE + 0x224000, line, expect);
  CHECK_EQ(expect[0], 0x0A, "second frame repeats the first");
  fst_model_check_write(WS_SLOT_SIZE + 0x224040, line, expect);
  fst_model_write_error(WS_SLOT_SIZE + 0x224040);
  fst_model_frame_stat(1, &flags, &sad);
  CHECK_EQ(flags, 0x0B, "FRAME_STAT adds bad to the written flags");
  fst_model_check_write(2 * WS_SLOT_SIZE + 0x224000, line, expect);
  CHECK_EQ(expect[0], 0x00, "third frame without a previous plane");
  fst_model_settle();
  CHECK_EQ(rd(0x01C), 0x80000086u, "write error captured: INGEST, ID 0, write");
  CHECK_EQ(rd(0x020), WS_SLOT_SIZE + 0x224040, "ERR_ADDR of the write");
  wr(0x018, 0xFF);

  /* a bus error reported after a PTS error may have come first */
  post(0x300000, 256, 0);
  fst_model_read_error(4, 0x300000, 0, -1);
  fst_model_settle();
  CHECK_EQ(rd_mask(0x01C), 0xFFFFFF00u, "order of PTS and bus error open");
  CHECK_EQ(rd(0x018), 0x50, "both bits");
}

/* Output pixels */
static void test_output(void) {
  unsigned int seq_a;
  unsigned int seq_b;
  unsigned int phase;
  unsigned int flags;
  unsigned int size;
  unsigned int a = rgb(1000, 0, 500);
  unsigned int b = rgb(0, 1000, 501);

  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_strict_timing(1);
  set_size(64, 64);
  wr(0x084, 3750);
  fill_frame(0x100000, 256, 64, 64, a);
  fill_frame(0x200000, 256, 64, 64, b);
  post(0x100000, 256, 0);
  post(0x200000, 256, 3750);
  /* B is a scene cut after A, so the fallback is off to see the blend */
  wr(0x0C8, 0);
  wr(0x008, 1);

  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(fst_model_out_pixel(0, 5, 7), a, "LONE copies A");
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(phase, 26214, "phase 0.4");
  CHECK_EQ(fst_model_out_pixel(2, 63, 63), rgb(602, 398, 500), "blend at w = 102");

  /* policy 7 picks the nearer frame */
  wr(0x0C4, 7);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(phase, 39321, "phase 0.6");
  CHECK_EQ(fst_model_out_pixel(3, 0, 0), b, "policy 7 repeats B from 1/2 on");
  wr(0x0C4, 6);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(phase, 52428, "phase 0.8");
  CHECK_EQ(fst_model_out_pixel(4, 0, 0),
           rgb((1000u * 51u + 128u) >> 8, (1000u * 205u + 128u) >> 8,
               (500u * 51u + 501u * 205u + 128u) >> 8),
           "policy 6 blends at w = 205");

  /* tile errors: persistent zeroes a read, one-time is undefined */
  fst_model_read_error(0, 0x200000 + 256 * 3 + 64, 1, -1);
  fst_model_read_error(1, 0x100000 + 256 * 5, 0, 4);
  CHECK_EQ(fst_model_out_pixel(4, 16, 3),
           rgb((1000u * 51u + 128u) >> 8, 0, (500u * 51u + 128u) >> 8), "B read as zero");
  CHECK_EQ(fst_model_out_pixel(4, 15, 3) == fst_model_out_pixel(4, 0, 0), 1,
           "pixel before the failed read");
  CHECK_EQ(fst_model_out_pixel(4, 15, 5), -1, "one-time error undefined");
  CHECK_EQ(fst_model_out_pixel(4, 16, 5) == fst_model_out_pixel(4, 0, 0), 1,
           "pixel after the one-time read");
  CHECK_EQ(fst_model_out_pixel(9, 0, 0), -1, "frame not started");
}

/* Pixel library */
static void test_library(void) {
  unsigned int frame[64 * 64];
  int k;

  for (k = 0; k < 64 * 64; k++) frame[k] = rgb(100, 100, 100);
  for (k = 0; k < 64; k++) frame[k * 64 + 1] = rgb(200, 200, 200);
  CHECK_EQ(fst_model_bilinear(frame, 64, 64, 8, 0), rgb(150, 150, 150), "half way in x");
  CHECK_EQ(fst_model_bilinear(frame, 64, 64, 4, 4), rgb(125, 125, 125), "quarter in x");
  CHECK_EQ(fst_model_bilinear(frame, 64, 64, -40, -40), rgb(100, 100, 100), "clamped corner");
  CHECK_EQ(fst_model_bilinear(frame, 64, 64, 16 * 63 + 8, 16 * 63 + 8), rgb(100, 100, 100),
           "clamped far corner");

  CHECK_EQ(fst_model_mode_pixel(1, 100, 300, 0, 0, 128), 200, "average");
  CHECK_EQ(fst_model_mode_pixel(2, 100, 300, 150, 160, 128), 160, "static median");
  CHECK_EQ(fst_model_mode_pixel(3, 100, 300, 150, 160, 128), 155, "dynamic median");
  CHECK_EQ(fst_model_mode_pixel(4, 100, 300, 150, 160, 128), 160, "cascaded median");
  CHECK_EQ(fst_model_mode_pixel(5, 100, 300, 150, 150, 128), 150, "soft, large difference");
  CHECK_EQ(fst_model_mode_pixel(5, 100, 110, 200, 0, 128), 105, "soft, small difference");
  CHECK_EQ(fst_model_mode_pixel(8, 100, 110, 200, 0, 128), 100, "side A");
  CHECK_EQ(fst_model_mode_pixel(9, 100, 110, 200, 0, 128), 110, "side B");
  CHECK_EQ(fst_model_overlap(80, 160, 3, 0, 0), 110, "overlap 5/3");
  CHECK_EQ(fst_model_overlap(80, 80, 3, 80, 1), 80, "equal vectors cost nothing");

  CHECK_EQ(fst_model_disp_a(-3, 32768), 24, "d_A of -3 at 1/2");
  CHECK_EQ(fst_model_disp_b(-3, 32768), -24, "d_B of -3 at 1/2");
  CHECK_EQ(fst_model_disp_a(5, 13107), -16, "d_A of 5 at 0.2");
  CHECK_EQ(fst_model_disp_b(5, 13107), 64, "d_B of 5 at 0.2");
}

/* Per-pixel interpolation with a block plan and overlap */
static void test_overlap(void) {
  static unsigned int ramp[64 * 64];
  static unsigned int black[64 * 64];
  fst_block_plan_t plan[16];
  fst_block_plan_t block;
  int k;

  for (k = 0; k < 64 * 64; k++) {
    unsigned int v = 10u * (unsigned int)(k % 64);
    ramp[k] = rgb(v, v, v);
    black[k] = 0;
  }
  for (k = 0; k < 16; k++) {
    plan[k].vx = 0;
    plan[k].vy = 0;
    plan[k].mode = 1;
    plan[k].side = FST_SIDE_BOTH;
  }
  plan[1].vx = 2;

  CHECK_EQ(fst_interp_pixel(ramp, black, 64, 64, plan, 32768, 1, 20, 40), rgb(100, 100, 100),
           "zero vector half way");
  CHECK_EQ(fst_interp_pixel(ramp, black, 64, 64, plan, 32768, 1, 16, 5), rgb(77, 77, 77),
           "left edge of the moving block");
  CHECK_EQ(fst_interp_pixel(ramp, black, 64, 64, plan, 32768, 1, 15, 5), rgb(73, 73, 73),
           "right edge of its neighbour");
  CHECK_EQ(fst_interp_pixel(ramp, black, 64, 64, plan, 32768, 1, 20, 16), rgb(98, 98, 98),
           "top edge below the moving block");
  CHECK_EQ(fst_interp_pixel(ramp, black, 64, 64, plan, 32768, 1, 16, 16), rgb(78, 78, 78),
           "corner with both neighbours");
  CHECK_EQ(fst_interp_pixel(ramp, black, 64, 64, plan, 32768, 1, 0, 0), rgb(0, 0, 0),
           "frame corner has no neighbour");

  block.vx = 0;
  block.side = FST_SIDE_BOTH;
  block.mode = 3;
  block.vy = 4;
  CHECK_EQ(fst_block_mode(&block, 32768, 1), 3, "two rows keep the median");
  block.vy = -4;
  CHECK_EQ(fst_block_mode(&block, 32768, 1), 3, "minus two rows keep the median");
  block.vy = 5;
  CHECK_EQ(fst_block_mode(&block, 32768, 1), 1, "past two rows falls back to the average");
  block.vy = 6;
  block.mode = 4;
  CHECK_EQ(fst_block_mode(&block, 0, 1), 1, "B side alone beyond the bound at phase 0");
  block.vy = 0;
  CHECK_EQ(fst_block_mode(&block, 0, 0), 3, "cascaded acts as dynamic without CMF");

  fst_block_choice(0, CLASS_NORMAL, 128, 128, &block);
  CHECK(block.mode == 1 && block.side == FST_SIDE_BOTH, "confident normal block averages");
  fst_block_choice(0, CLASS_NORMAL, 127, 128, &block);
  CHECK(block.mode == 5 && block.side == FST_SIDE_BOTH, "doubtful block switches softly");
  fst_block_choice(0, CLASS_UNRELIABLE, 255, 128, &block);
  CHECK(block.mode == 3, "unreliable block takes the dynamic median");
  fst_block_choice(0, CLASS_COVERED, 0, 128, &block);
  CHECK(block.side == FST_SIDE_A, "covered block takes A");
  fst_block_choice(0, CLASS_UNCOVERED, 0, 128, &block);
  CHECK(block.side == FST_SIDE_B, "uncovered block takes B");
  fst_block_choice(4, CLASS_COVERED, 0, 128, &block);
  CHECK(block.mode == 4 && block.side == FST_SIDE_BOTH, "forced policy ignores the class");
  fst_block_choice(6, CLASS_UNRELIABLE, 0, 128, &block);
  CHECK(block.mode == 1 && block.side == FST_SIDE_BOTH, "linear blend averages");
}

/* Random late frames: legal progress flags are never inconsistent and no frame is skipped */
static unsigned int rand_state = 12345u;

static unsigned int next_rand(unsigned int range) {
  rand_state = rand_state * 1103515245u + 12345u;
  return (rand_state >> 16) % range;
}

static void test_random_lateness(void) {
  int stream;
  for (stream = 0; stream < 200; stream++) {
    static const unsigned int periods[] = {3750, 3600, 3000, 1800, 1500};
    int frames = 6 + (int)next_rand(10);
    int ingested = 0;
    int ready = 0;
    int last_a = 0;
    int bad = 0;
    int shown[32];
    int k;
    unsigned long long pts = (unsigned long long)next_rand(1u << 16) << 17;

    fst_model_init(1, 1, 1, 3840, 2160);
    for (k = 0; k < frames; k++) {
      unsigned int period = periods[next_rand(5)];
      set_size(next_rand(6) == 0 ? 128 : 64, 64);
      wr(0x084, period);
      post(0x100000, 512, pts & ((1ull << 33) - 1));
      pts += period + next_rand(3) * 50u;
      shown[k] = 0;
    }
    wr(0x0C0, (750u << 16) | next_rand(1u << 16));
    wr(0x008, 1);
    ingested = 1;

    for (k = 0; k < 40 * frames && !bad; k++) {
      unsigned int seq_a;
      unsigned int seq_b;
      unsigned int phase;
      unsigned int flags;
      unsigned int size;
      unsigned int obs = 0;
      int status;
      int a = fst_model_out_a_index();

      /* progress of ingest and estimation, in order and never undone */
      if (ingested < frames && next_rand(3) != 0) ingested++;
      if (ready + 1 < ingested && next_rand(3) != 0) ready++;
      if (a >= 0 && a + 1 < ingested) {
        uint64_t next_time = (fst_m.time + fst_m.out_period) & TIME_MASK;
        uint64_t due = (fst_m.frames[a + 1].used_pts << 16) & TIME_MASK;
        if (((next_time - due) & TIME_MASK) < (UINT64_C(1) << 48)) {
          obs |= 0x20;
          a++;
        }
      }
      if (a < 0) a = 0;
      if (a + 1 < ingested) obs |= 0x40;
      if (a + 1 < ingested && a < ready && fst_m.frames[a].cfg.width == fst_m.frames[a + 1].cfg.width)
        obs |= 0x80;

      status = fst_model_out_start(obs, &seq_a, &seq_b, &phase, &flags, &size);
      a = fst_model_out_a_index();
      shown[a] = 1;
      if (status != 0 || a < last_a || a > last_a + 1 || phase > 0xFFFFu ||
          ((flags & 1u) && (phase != 0 || seq_a != seq_b)) ||
          (!(flags & 1u) && seq_b != seq_a + 1) || ((flags & 2u) && !(flags & 1u)) ||
          ((flags & 0x10u) && size == fst_m.frames[a + 1].cfg.width + (64u << 16))) {
        printf("stream %d output %d: status %d a %d flags 0x%x phase %u: %s\n", stream, k, status, a,
               flags, phase, fst_model_last_error());
        bad = 1;
      }
      last_a = a;
    }
    for (k = 0; k < frames; k++)
      if (!shown[k]) bad = 1;
    CHECK(!bad, "random stream %d", stream);
  }
}

int main(void) {
  test_registers();
  test_descriptors();
  test_pending();
  test_pts();
  test_phases();
  test_timeline();
  test_decimator();
  test_output();
  test_library();
  test_overlap();
  test_random_lateness();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
