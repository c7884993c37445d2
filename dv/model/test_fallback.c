/* Unit tests of the fallback, the power skips and the static record bit */
#include <stdio.h>
#include <string.h>

#include "fst_model.h"

static int passed;
static int failed;

#define CHECK(cond, ...)                          \
  do {                                            \
    if (cond) {                                   \
      passed++;                                   \
    } else {                                      \
      failed++;                                   \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                        \
      printf("\n");                               \
    }                                             \
  } while (0)

#define CHECK_EQ(got, want, what)                                                   \
  CHECK((long)(got) == (long)(want), "%s: got %ld, want %ld", what, (long)(got), \
        (long)(want))

#define SIZE 64
#define STRIDE 256u
#define FRAME_BASE 0x01000000u
#define FRAME_BYTES 0x10000u
#define SLOT_BASE 0x20000000u
#define SLOT_BYTES 0x280000u
#define FWD_OFFSET 0x228000u
#define BWD_OFFSET 0x248000u
#define PAIR_OFFSET 0x268000u
#define FIELD_PITCH_BYTES 64u
#define MAX_FRAMES 32

#define FLAG_LONE 0x01u
#define FLAG_CUT 0x100u
#define FADE_OF(flags) (((flags) >> 16) & 0x1FFu)

#define STATIC_BIT 0x40000u

/* 64x64 frames: 16 blocks */
#define BLOCKS 16

static unsigned int gray(unsigned int value) { return (value << 20) | (value << 10) | value; }

static unsigned int record(int vx, int vy, int block_class, int confidence) {
  return ((unsigned int)vx & 0xFFu) | (((unsigned int)vy & 0xFFu) << 8) |
         ((unsigned int)block_class << 16) | ((unsigned int)confidence << 24);
}

static void wr(unsigned int addr, unsigned int data) { fst_model_reg_write(addr, data, 0xF, -1); }

static unsigned int frame_base(int index) { return FRAME_BASE + (unsigned int)index * FRAME_BYTES; }

static unsigned int slot_base(int index) { return SLOT_BASE + (unsigned int)index * SLOT_BYTES; }

/* Frame index in gray level, with block (bx, by) at level spot when bx >= 0 */
static void fill_frame(int index, unsigned int level, int bx, int by, unsigned int spot) {
  int x;
  int y;
  for (y = 0; y < SIZE; y++)
    for (x = 0; x < SIZE; x++) {
      int in_spot = bx >= 0 && x / 16 == bx && y / 16 == by;
      fst_model_mem_write_word(frame_base(index) + (unsigned int)y * STRIDE + 4u * (unsigned int)x,
                               gray(in_spot ? spot : level));
    }
}

static void post(int index, unsigned int pts) {
  fst_model_queue_level(0);
  wr(0x040, frame_base(index));
  wr(0x044, STRIDE);
  wr(0x048, pts);
  wr(0x04C, 0);
  wr(0x050, 0);
}

/* Both fields of the pair that ends with frame index, every block the same record */
static void write_fields(int index, unsigned int value) {
  unsigned int row;
  unsigned int col;
  for (row = 0; row < 4; row++)
    for (col = 0; col < 4; col++) {
      unsigned int offset = row * FIELD_PITCH_BYTES + 4u * col;
      fst_model_mem_write_word(slot_base(index) + FWD_OFFSET + offset, value);
      fst_model_mem_write_word(slot_base(index) + BWD_OFFSET + offset, value);
    }
}

/* Pair record words 1 and 2 and the pair flags of every pair of the run */
static int pair_count;

static void set_pairs(unsigned int unreliable, unsigned int confidence, unsigned int pair_flags) {
  int index;
  for (index = 1; index < pair_count; index++) {
    fst_model_mem_write_word(slot_base(index) + PAIR_OFFSET, pair_flags);
    fst_model_mem_write_word(slot_base(index) + PAIR_OFFSET + 4u, unreliable);
    fst_model_mem_write_word(slot_base(index) + PAIR_OFFSET + 8u, confidence);
    fst_model_pair_field(index, slot_base(index), pair_flags);
  }
}

/* Run of count equal gray frames at in_period ticks, output at 750 ticks, strict timing */
static void start_run(int count, unsigned int in_period) {
  int index;
  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_strict_timing(1);
  wr(0x080, SIZE | (SIZE << 16));
  wr(0x084, in_period);
  for (index = 0; index < count; index++) {
    fill_frame(index, 100, -1, 0, 0);
    write_fields(index, record(0, 0, 0, 255));
  }
  pair_count = count;
}

static void post_run(int count, unsigned int in_period) {
  int index;
  for (index = 0; index < count; index++) post(index, in_period * (unsigned int)index);
  wr(0x008, 1);
}

static unsigned int out_flags;
static unsigned int out_phase;

static int next_output(void) {
  unsigned int seq_a;
  unsigned int seq_b;
  unsigned int size;
  return fst_model_out_start(0xE0, &seq_a, &seq_b, &out_phase, &out_flags, &size);
}

/* One output frame of a pair with the given record words, returning the fade level */
static int step(unsigned int unreliable, unsigned int confidence, unsigned int pair_flags) {
  set_pairs(unreliable, confidence, pair_flags);
  next_output();
  return (int)FADE_OF(out_flags);
}

/* Rule 2 with n = 16, low 64 (S < 1024) and high 160 (S >= 2560), step 32 by default */
static void test_rules(void) {
  start_run(24, 1500);
  set_pairs(0, 0, 2);
  post_run(24, 1500);

  next_output();
  CHECK_EQ(out_flags & FLAG_LONE, FLAG_LONE, "first frame alone");
  CHECK_EQ(FADE_OF(out_flags), 256, "F after reset");
  CHECK_EQ(step(0, 255 * BLOCKS, 2), 256, "high pair at 256 stays at 256");
  CHECK_EQ(step(5, 255 * BLOCKS, 2), 224, "4U > n is low");
  CHECK_EQ(step(4, 1023, 2), 192, "4U = n and S = low n - 1 is low");
  CHECK_EQ(step(4, 1024, 2), 192, "S = low n is neither");
  CHECK_EQ(step(0, 2559, 2), 192, "S = high n - 1 is neither");
  CHECK_EQ(step(0, 2560, 2), 224, "S = high n is high");
  CHECK_EQ(step(5, 4080, 2), 192, "unreliable blocks win over a high sum");
  CHECK_EQ(out_flags & FLAG_CUT, 0, "no cut among equal frames");

  /* step arithmetic at both ends */
  wr(0x0C8, 1u | (100u << 8) | (64u << 16) | (160u << 24));
  CHECK_EQ(step(5, 0, 2), 92, "192 - 100");
  CHECK_EQ(step(5, 0, 2), 0, "max(0, 92 - 100)");
  CHECK_EQ(step(5, 0, 2), 0, "low at 0 stays at 0");
  CHECK_EQ(step(0, 4080, 2), 100, "0 + 100");
  wr(0x0C8, 1u | (255u << 8) | (64u << 16) | (160u << 24));
  CHECK_EQ(step(0, 4080, 2), 256, "min(256, 100 + 255)");
  CHECK_EQ(step(5, 0, 2), 1, "256 - 255");
  CHECK_EQ(step(5, 0, 2), 0, "max(0, 1 - 255)");
  wr(0x0C8, 1u | (0u << 8) | (64u << 16) | (160u << 24));
  CHECK_EQ(step(0, 4080, 2), 0, "step 0 holds F");

  /* rule 3 */
  wr(0x0C8, 1u | (32u << 8) | (64u << 16) | (160u << 24));
  CHECK_EQ(step(0, 4080, 2), 32, "back up by one step");
  CHECK_EQ(step(0, 4080, 3), 32, "a bad pair keeps F");
  CHECK_EQ(step(5, 0, 3), 32, "a bad low pair keeps F");
  CHECK_EQ(step(0, 4080, 0), 32, "no field set keeps F");
  CHECK_EQ(out_flags & 0x0Cu, 0x04u, "no field set has NO_FIELD");

  /* enable off puts F at 256 at once, and F moves from there when it comes back */
  wr(0x0C8, 0);
  CHECK_EQ(step(5, 0, 2), 256, "enable off, low pair");
  wr(0x0C8, 1u | (32u << 8) | (64u << 16) | (160u << 24));
  CHECK_EQ(step(5, 0, 2), 224, "enable on again, low pair");
  CHECK_EQ(next_output(), 0, "model status");
}

/* A frame shown alone leaves F as it is */
static void test_lone(void) {
  start_run(3, 1500);
  post_run(3, 1500);
  set_pairs(5, 0, 2);
  next_output();
  CHECK_EQ(step(5, 0, 2), 224, "pair 0-1 low");
  CHECK_EQ(step(5, 0, 2), 192, "pair 1-2 at 0 low");
  CHECK_EQ(step(5, 0, 2), 160, "pair 1-2 at 1/2 low");
  CHECK_EQ(step(0, 4080, 2), 160, "held frame alone keeps F");
  CHECK_EQ(out_flags & 0x3u, 0x3u, "LONE HOLD");
}

/* Frame 1 at 900 after frame 0 at 100 is a scene cut. 24 Hz gives phases k/5. */
static void test_cut(void) {
  unsigned int a = gray(100);
  unsigned int b = gray(900);
  start_run(3, 3750);
  fill_frame(1, 900, -1, 0, 0);
  fill_frame(2, 900, -1, 0, 0);
  post_run(3, 3750);
  set_pairs(0, 4080, 2);
  next_output();

  next_output();
  CHECK_EQ(out_phase, 13107, "phase 0.2");
  CHECK_EQ(out_flags, 0xC0u | FLAG_CUT, "CUT with F at 0");
  CHECK_EQ(fst_model_out_pixel(1, 20, 20), a, "cut below one half copies A");
  CHECK_EQ(fst_model_out_block_copy(1, 1, 1), 1, "cut frame is a copy");
  set_pairs(0, 4080, 3);
  next_output();
  CHECK_EQ(out_flags & (FLAG_CUT | 0x08u), FLAG_CUT | 0x08u, "rule 1 also for a bad pair");
  set_pairs(0, 4080, 2);
  next_output();
  CHECK_EQ(out_phase, 39321, "phase 0.6");
  CHECK_EQ(fst_model_out_pixel(3, 63, 63), b, "cut from one half copies B");
  CHECK_EQ(FADE_OF(out_flags), 0, "F stays 0 through the cut");
  next_output();
  CHECK_EQ(fst_model_out_pixel(4, 0, 0), b, "cut at 0.8 copies B");

  /* pair 1-2 is confident and F climbs from 0 */
  next_output();
  CHECK_EQ(out_flags & FLAG_CUT, 0, "no cut between equal frames");
  CHECK_EQ(FADE_OF(out_flags), 32, "0 + 32");

  /* without the fallback the cut is interpolated: w = 51 */
  start_run(3, 3750);
  fill_frame(1, 900, -1, 0, 0);
  wr(0x0C8, 0);
  post_run(3, 3750);
  set_pairs(0, 4080, 2);
  next_output();
  next_output();
  CHECK_EQ(out_flags & FLAG_CUT, 0, "no CUT with the enable off");
  CHECK_EQ(fst_model_out_pixel(1, 20, 20), gray((100u * 205u + 900u * 51u + 128u) >> 8),
           "blend across the cut");
}

/* Dynamic median at phase 0 on block (1, 1) of B at 300: med(100, 300, 200) */
static void test_skip_repeat(void) {
  int power;
  for (power = 0; power < 2; power++) {
    start_run(3, 1500);
    fill_frame(2, 100, 1, 1, 300);
    wr(0x0C4, (128u << 8) | 3u);
    wr(0x0CC, power ? 0x3u : 0x7u);
    post_run(3, 1500);
    set_pairs(0, 4080, 2);
    next_output();
    next_output();
    next_output();
    CHECK_EQ(out_phase, 0, "pair 1-2 at phase 0");
    CHECK_EQ(out_flags & (FLAG_LONE | FLAG_CUT), 0, "pair shown, no cut");
    CHECK_EQ(fst_model_out_pixel(2, 24, 24), power ? gray(200) : gray(100),
             power ? "dynamic median without the skip" : "skipped repeat copies A");
    CHECK_EQ(fst_model_out_block_copy(2, 1, 1), power ? 0 : 1, "copy query");
  }
}

static unsigned int weight(unsigned int alpha, int fade, int side) {
  return fst_model_fade_weight(alpha, fade, side);
}

/* Faded weights and displacements at phase 0.4 */
static void test_weights(void) {
  CHECK_EQ(weight(26214, 256, 0), 26214, "F 256, A");
  CHECK_EQ(weight(26214, 256, 1), 39322, "F 256, B");
  CHECK_EQ(weight(26214, 128, 0), 13107, "F 128, A: (26214 x 128 + 128) >> 8");
  CHECK_EQ(weight(26214, 128, 1), 19661, "F 128, B: (39322 x 128 + 128) >> 8");
  CHECK_EQ(weight(26214, 0, 0), 0, "F 0, A");
  CHECK_EQ(weight(26214, 0, 1), 0, "F 0, B");
  CHECK_EQ(weight(0, 256, 1), 65536, "phase 0, B");
  CHECK_EQ(weight(65535, 256, 1), 1, "last phase, B");
  CHECK_EQ(weight(65535, 1, 0), 256, "(65535 + 128) >> 8");
}

static unsigned int forward[16 * 4];
static unsigned int backward[16 * 4];
static unsigned int frame_a[SIZE * SIZE];
static unsigned int frame_b[SIZE * SIZE];

static void fields_still(int confidence) {
  int k;
  for (k = 0; k < 16 * 4; k++) forward[k] = backward[k] = record(0, 0, 0, confidence);
}

static void ramps(void) {
  int x;
  int y;
  for (y = 0; y < SIZE; y++)
    for (x = 0; x < SIZE; x++) {
      frame_a[y * SIZE + x] = gray((unsigned int)(4 * x + y));
      frame_b[y * SIZE + x] = gray((unsigned int)(8 * x + 2 * y));
    }
}

/* Average of the bilinear sides at (x, y) with displacements in 1/16 pixel */
static unsigned int average_at(int x, int y, int dax, int day, int dbx, int dby, unsigned int alpha) {
  unsigned int a = fst_model_bilinear(frame_a, SIZE, SIZE, 16 * x + dax, 16 * y + day);
  unsigned int b = fst_model_bilinear(frame_b, SIZE, SIZE, 16 * x + dbx, 16 * y + dby);
  return fst_model_mode_pixel(1, a, b, a, b, (int)((alpha + 128u) >> 8));
}

static int vx;
static int vy;
static int mode;
static int side;
static int substitute;

static void query(int bx, int by) { fst_model_plan_block(bx, by, &vx, &vy, &mode, &side, &substitute); }

/* Block (2, 1) moves 20 pixels right. At phase 0.4 its centre lands at 24 + 8, in block 2. */
static void test_faded_plan(void) {
  fields_still(200);
  forward[1 * 16 + 2] = record(20, 0, 0, 250);
  ramps();

  /* F 128: dA = -((20 x 13107 + 2048) >> 12) = -64, dB = (20 x 19661 + 2048) >> 12 = 96 */
  fst_model_plan_options(128, 0);
  fst_model_plan_fields(forward, backward, 16, SIZE, SIZE, 26214, 0, 128, 1, 1);
  query(2, 1);
  CHECK(vx == 20 && vy == 0, "F 128 keeps the unfaded projection: (%d, %d)", vx, vy);
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 40, 24), average_at(40, 24, -64, 0, 96, 0, 26214),
           "F 128 pixel with faded displacements");

  /* F 256: -128 and 192 */
  fst_model_plan_options(256, 0);
  fst_model_plan_fields(forward, backward, 16, SIZE, SIZE, 26214, 0, 128, 1, 1);
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 40, 24),
           average_at(40, 24, -128, 0, 192, 0, 26214), "F 256 pixel with full displacements");

  /* F 0: the linear blend at the unfaded weight w = 102 */
  fst_model_plan_options(0, 0);
  fst_model_plan_fields(forward, backward, 16, SIZE, SIZE, 26214, 0, 128, 1, 1);
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 40, 24), average_at(40, 24, 0, 0, 0, 0, 26214),
           "F 0 is the linear blend");
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 40, 24),
           gray((184u * 154u + 368u * 102u + 128u) >> 8), "F 0 by hand");
}

/* Block (1, 1) moves (0, 40) and lands at 24 + 16 in block row 2, so output block (1, 1) is a
 * hole that keeps its own vector. Unfaded, dB is 24 rows: rows 40 to 55 grow tile column 0 of
 * side B from [16, 31] to [16, 55], 16 + 24 = 40 > 34, and the block takes its left
 * neighbour's zero vector. At F 128 dB is 12 rows (charge 12, total 28) and dA 8 rows
 * (total 24), so it is accepted. */
static void test_faded_cap(void) {
  fields_still(200);
  forward[1 * 16 + 1] = record(0, 40, 0, 250);

  fst_model_plan_options(256, 0);
  fst_model_plan_fields(forward, backward, 16, SIZE, SIZE, 26214, 0, 128, 1, 1);
  query(1, 1);
  CHECK(vx == 0 && vy == 0 && substitute == 1, "unfaded: left substitute, got (%d, %d) %d", vx,
        vy, substitute);
  CHECK_EQ(fst_model_plan_row_charge(1, 1), 16, "unfaded row charge B");

  fst_model_plan_options(128, 0);
  fst_model_plan_fields(forward, backward, 16, SIZE, SIZE, 26214, 0, 128, 1, 1);
  query(1, 1);
  CHECK(vx == 0 && vy == 40 && substitute == 0, "F 128: accepted, got (%d, %d) %d", vx, vy,
        substitute);
  CHECK_EQ(fst_model_plan_row_charge(1, 0), 24, "F 128 row charge A");
  CHECK_EQ(fst_model_plan_row_charge(1, 1), 28, "F 128 row charge B");
}

/* Static block (1, 1) next to block (2, 1), which moves 20 pixels right at phase 0.4 */
static void test_static_copy(void) {
  unsigned int off[SIZE * SIZE];
  int x;
  int y;
  int same = 1;

  fields_still(200);
  forward[1 * 16 + 1] |= STATIC_BIT;
  forward[1 * 16 + 2] = record(20, 0, 0, 250);
  forward[2 * 16 + 3] = record(4, 0, 0, 100) | STATIC_BIT;
  ramps();

  fst_model_plan_options(256, 0);
  fst_model_plan_fields(forward, backward, 16, SIZE, SIZE, 26214, 0, 128, 1, 1);
  for (y = 0; y < SIZE; y++)
    for (x = 0; x < SIZE; x++) off[y * SIZE + x] = fst_model_plan_pixel(frame_a, frame_b, x, y);
  CHECK(off[24 * SIZE + 20] != frame_a[24 * SIZE + 20], "interpolated without the skip");

  fst_model_plan_options(256, 1);
  fst_model_plan_fields(forward, backward, 16, SIZE, SIZE, 26214, 0, 128, 1, 1);
  CHECK_EQ(fst_model_plan_block_copy(1, 1), 1, "static and still is copied");
  CHECK_EQ(fst_model_plan_block_copy(3, 2), 0, "static bit with a vector is interpolated");
  CHECK_EQ(fst_model_plan_block_copy(0, 1), 0, "no static bit");
  for (y = 16; y < 32; y++)
    for (x = 16; x < 32; x++)
      if (fst_model_plan_pixel(frame_a, frame_b, x, y) != frame_a[y * SIZE + x]) same = 0;
  CHECK(same, "all 256 pixels of the static block, zones included, are A");

  /* the moving neighbour blends its zone with the static block's zero vector as usual */
  same = 1;
  for (y = 0; y < SIZE; y++)
    for (x = 0; x < SIZE; x++)
      if ((x < 16 || x >= 32 || y < 16 || y >= 32) &&
          fst_model_plan_pixel(frame_a, frame_b, x, y) != off[y * SIZE + x])
        same = 0;
  CHECK(same, "pixels outside the static block do not change");
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 32, 24),
           fst_model_overlap(average_at(32, 24, -128, 0, 192, 0, 26214),
                             average_at(32, 24, 0, 0, 0, 0, 26214), 3, 0, 0),
           "neighbour edge pixel: own 5/8, zero vector 3/8");

  /* a block that another block lands on takes that vector and is not copied */
  forward[1 * 16 + 2] = record(0, 0, 0, 200) | STATIC_BIT;
  forward[1 * 16 + 1] = record(20, 0, 0, 250);
  fst_model_plan_fields(forward, backward, 16, SIZE, SIZE, 26214, 0, 128, 1, 1);
  query(2, 1);
  CHECK(vx == 20 && fst_model_plan_block_copy(2, 1) == 0,
        "landed-on static block is interpolated: (%d, %d)", vx, vy);
  fst_model_plan_options(256, 0);
}

/* B's statistics mark block (1, 0) static: both records carry bit 18 */
static void test_static_record(void) {
  unsigned int a_plane = 0x30000000u;
  unsigned int b_plane = 0x30100000u;
  unsigned int bstat = 0x30200000u;
  int v;
  int u;
  fst_model_init(1, 1, 1, 3840, 2160);
  for (v = 0; v < 32; v++)
    for (u = 0; u < 64; u += 4) {
      unsigned int word = (unsigned int)(((u * 3 + v * 5) & 0xFF) * 0x01010101u);
      fst_model_mem_write_word(a_plane + (unsigned int)(v * 64 + u), word);
      fst_model_mem_write_word(b_plane + (unsigned int)(v * 64 + u), word);
    }
  for (v = 0; v < 4; v++)
    for (u = 0; u < 8; u += 2) fst_model_mem_write_word(bstat + (unsigned int)(v * 64 + 2 * u), 0);
  fst_model_mem_write_word(bstat, 0x8005u << 16);
  CHECK_EQ(fst_model_me_pair(a_plane, b_plane, 64, bstat, 64, 0, 0, 0, 64, 64, 64, 96, 48, 512, 1,
                             0),
           FST_OK, "pair");
  CHECK_EQ(fst_model_me_record(0, 1, 0) & STATIC_BIT, STATIC_BIT, "forward record static");
  CHECK_EQ(fst_model_me_record(1, 1, 0) & STATIC_BIT, STATIC_BIT, "backward record static");
  CHECK_EQ(fst_model_me_record(0, 0, 0) & STATIC_BIT, 0, "forward record of a moving block");
  CHECK_EQ(fst_model_me_record(1, 2, 1) & STATIC_BIT, 0, "backward record of a moving block");
  CHECK_EQ(fst_model_me_record(0, 1, 0) & 0x00F80000u, 0, "bits 23:19 zero");
  CHECK_EQ(fst_model_me_pair(a_plane, b_plane, 64, bstat, 64, 0, 0, 0, 64, 64, 64, 96, 48, 512, 0,
                             0),
           FST_OK, "forward-only pair");
  CHECK_EQ(fst_model_me_record(0, 1, 0) & STATIC_BIT, STATIC_BIT, "static without BIDIR_EN");
}

int main(void) {
  test_rules();
  test_lone();
  test_cut();
  test_skip_repeat();
  test_weights();
  test_faded_plan();
  test_faded_cap();
  test_static_copy();
  test_static_record();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
