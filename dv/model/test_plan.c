/* Unit tests of the projection planner against hand-computed cases */
#include <stdio.h>
#include <string.h>

#include "fst_model_int.h"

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

#define MAX_BLOCKS (16 * 16)
#define PITCH 16

static unsigned int forward[MAX_BLOCKS];
static unsigned int backward[MAX_BLOCKS];
static unsigned int frame_a[64 * 256];
static unsigned int frame_b[64 * 256];

static unsigned int gray(unsigned int value) { return (value << 20) | (value << 10) | value; }

static unsigned int record(int vx, int vy, int block_class, int confidence) {
  return ((unsigned int)vx & 0xFFu) | (((unsigned int)vy & 0xFFu) << 8) |
         ((unsigned int)block_class << 16) | ((unsigned int)confidence << 24);
}

/* Every block still with the given confidence */
static void field_still(unsigned int *field, int confidence) {
  int k;
  for (k = 0; k < MAX_BLOCKS; k++) field[k] = record(0, 0, 0, confidence);
}

static void set_block(unsigned int *field, int bx, int by, unsigned int value) {
  field[by * PITCH + bx] = value;
}

/* Frames with luma value(x, y) on every channel */
static void fill(unsigned int *frame, int width, int height, int mx, int my, int scale) {
  int x;
  int y;
  for (y = 0; y < height; y++)
    for (x = 0; x < width; x++)
      frame[y * width + x] = gray((unsigned int)(scale * (mx * x + my * y)));
}

static int block_vx;
static int block_vy;
static int block_mode;
static int block_side;
static int block_substitute;

static int query(int bx, int by) {
  return fst_model_plan_block(bx, by, &block_vx, &block_vy, &block_mode, &block_side,
                              &block_substitute);
}

static void check_block(int bx, int by, int vx, int vy, int mode, int side, int substitute,
                        const char *what) {
  int status = query(bx, by);
  CHECK(status == FST_OK && block_vx == vx && block_vy == vy && block_mode == mode &&
            block_side == side && block_substitute == substitute,
        "%s: block (%d, %d) gave status %d vector (%d, %d) mode %d side %d substitute %d, "
        "want (%d, %d) mode %d side %d substitute %d",
        what, bx, by, status, block_vx, block_vy, block_mode, block_side, block_substitute, vx,
        vy, mode, side, substitute);
}

static int plan(int width, int height, unsigned int alpha, int policy, int bidir_en, int cmf_en) {
  return fst_model_plan_fields(forward, backward, PITCH, width, height, alpha, policy, 128,
                               bidir_en, cmf_en);
}

/* Block (1, 1) moves 20 pixels right. At 0.4 its centre 24 lands on 32, in block (2, 1). */
static void test_single_block(void) {
  field_still(forward, 100);
  field_still(backward, 100);
  set_block(forward, 1, 1, record(20, 0, 0, 200));
  CHECK_EQ(plan(64, 64, 26214, 0, 1, 1), FST_OK, "plan");
  check_block(2, 1, 20, 0, 1, 0, 0, "landing block takes the confident vector");
  check_block(1, 1, 20, 0, 1, 0, 0, "hole takes the vector at its own position");
  check_block(3, 1, 0, 0, 5, 0, 0, "doubtful still block switches softly");
  check_block(0, 0, 0, 0, 5, 0, 0, "untouched block");

  /* d_A = -128 and d_B = 192 sixteenths, w = 102: a = 32, b = 104 */
  fill(frame_a, 64, 64, 1, 0, 1);
  fill(frame_b, 64, 64, 1, 0, 2);
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 40, 24), gray(61), "moved pixel");
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 32, 24), gray(50),
           "equal vectors across an edge cost nothing");
  /* own 70, right neighbour still 66, weights 5 and 3 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 47, 24), gray(69), "right edge blends");
  CHECK_EQ(fst_model_plan_row_charge(1, 0), 16, "still rows on A");
  CHECK_EQ(fst_model_plan_row_charge(1, 1), 16, "still rows on B");
}

/* Blocks 0 and 2 of row 0 both land on block 1 at 1/2, r(v) = (v + 1) >> 1 */
static void test_conflicts(void) {
  field_still(forward, 100);
  set_block(forward, 0, 0, record(32, 0, 0, 100));
  set_block(forward, 2, 0, record(-32, 0, 0, 150));
  set_block(forward, 1, 0, record(0, 0, 0, 120));
  plan(64, 64, 32768, 1, 0, 1);
  check_block(1, 0, -32, 0, 1, 0, 0, "highest confidence wins");
  check_block(0, 0, 32, 0, 1, 0, 0, "left source is a hole");
  check_block(2, 0, -32, 0, 1, 0, 0, "right source is a hole");

  set_block(forward, 0, 0, record(32, 0, 0, 150));
  set_block(forward, 2, 0, record(-30, 0, 0, 150));
  set_block(forward, 1, 0, record(0, 0, 0, 100));
  plan(64, 64, 32768, 1, 0, 1);
  check_block(1, 0, -30, 0, 1, 0, 0, "smaller vector wins at equal confidence");

  set_block(forward, 2, 0, record(-32, 0, 0, 150));
  plan(64, 64, 32768, 1, 0, 1);
  check_block(1, 0, 32, 0, 1, 0, 0, "first in raster order wins a full tie");

  /* sizes 17, 0 and 18 */
  set_block(forward, 1, 0, record(0, 0, 0, 150));
  set_block(forward, 0, 0, record(16, 1, 0, 150));
  set_block(forward, 2, 0, record(-18, 0, 0, 150));
  plan(64, 64, 32768, 1, 0, 1);
  check_block(1, 0, 0, 0, 1, 0, 0, "still block beats movers of equal confidence");
  check_block(0, 0, 16, 1, 1, 0, 0, "hole keeps its mover");

  /* from 1/2 on the backward field is used, vectors negated */
  field_still(forward, 100);
  field_still(backward, 100);
  set_block(forward, 1, 0, record(5, 0, 0, 200));
  set_block(backward, 1, 0, record(-40, 0, 0, 200));
  plan(64, 64, 49152, 1, 1, 1);
  check_block(0, 0, 40, 0, 1, 0, 0, "backward vector lands 10 pixels back from B");
  check_block(1, 0, 40, 0, 1, 0, 0, "its own block is a hole");
  plan(64, 64, 49152, 1, 0, 1);
  check_block(1, 0, 5, 0, 1, 0, 0, "without BIDIR_EN the forward field serves every phase");
  check_block(0, 0, 0, 0, 1, 0, 0, "forward field untouched");
  plan(64, 64, 32767, 1, 1, 1);
  check_block(1, 0, 5, 0, 1, 0, 0, "forward field below 1/2");
}

/* Output block rows 2 and 5 of a 128-pixel frame, two tile columns, cap 68 rows per side.
 * At 1/2 each side moves by half the vector, so vy = 60 reaches 30 rows up on A and down on
 * B. The sources sit where their vectors project onto those rows. */
static void test_tile_cap(void) {
  field_still(forward, 100);
  set_block(forward, 1, 0, record(0, 60, 0, 200));
  set_block(forward, 2, 3, record(0, -20, 0, 200));
  set_block(forward, 3, 4, record(0, -60, 0, 200));
  set_block(forward, 4, 2, record(0, 4, 0, 200));
  set_block(forward, 1, 3, record(0, 60, 0, 200));
  set_block(forward, 2, 7, record(0, -80, 0, 200));
  plan(128, 256, 32768, 1, 0, 1);

  /* A rows [32,47], [2,17], [42,57]: 16, +30, +10 */
  check_block(1, 2, 0, 60, 1, 0, 0, "first swing fits");
  check_block(2, 2, 0, -20, 1, 0, 0, "total 56 fits");
  /* own needs A [62,77]: 76; the left neighbour's vector adds nothing, since a zero
   * horizontal fraction needs no right tap column */
  check_block(3, 2, 0, -20, 1, 0, 1, "own over, left vector fits");
  /* block 4 opens tile column 1: own A [30,45] and left A [42,57] both reach 72, so it
   * takes the zero vector, which is charged past the cap */
  check_block(4, 2, 0, 0, 1, 0, 2, "own and left over, zero vector");
  CHECK_EQ(fst_model_plan_row_charge(2, 0), 72, "zero vector accepted past the cap");

  /* A rows [80,95], [50,65], then [120,135] would grow by 40 to 86 */
  check_block(1, 5, 0, 60, 1, 0, 0, "first swing fits");
  check_block(2, 5, 0, 60, 1, 0, 1, "left neighbour's vector adds nothing");
  check_block(3, 5, 0, 0, 1, 0, 0, "still block fits");
  CHECK_EQ(fst_model_plan_row_charge(5, 0), 62, "A total of row 5");
  CHECK_EQ(fst_model_plan_row_charge(5, 1), 62, "B total of row 5");
  CHECK_EQ(fst_model_plan_row_charge(1, 0), 32, "still row, both tile columns");

  /* one tile column, cap 34: 16 still rows and 18 more reach it exactly, 19 pass it */
  field_still(forward, 100);
  set_block(forward, 1, 2, record(0, 36, 0, 200));
  plan(64, 128, 32768, 1, 0, 1);
  check_block(1, 3, 0, 36, 1, 0, 0, "total at the cap is accepted");
  CHECK_EQ(fst_model_plan_row_charge(3, 0), 34, "A rows [30,63]");
  CHECK_EQ(fst_model_plan_row_charge(3, 1), 34, "B rows [48,81]");
  set_block(forward, 1, 2, record(0, 38, 0, 200));
  plan(64, 128, 32768, 1, 0, 1);
  check_block(1, 3, 0, 0, 1, 0, 1, "one row past the cap takes the left vector");
  CHECK_EQ(fst_model_plan_row_charge(3, 0), 16, "A rows of the still row");

  /* a half-row vertical fraction adds the bottom tap row: 17 rows */
  field_still(forward, 100);
  set_block(forward, 0, 1, record(0, 1, 0, 100));
  plan(64, 64, 32768, 1, 0, 1);
  CHECK_EQ(fst_model_plan_row_charge(1, 0), 17, "A rows 15 to 31");
  CHECK_EQ(fst_model_plan_row_charge(1, 1), 17, "B rows 16 to 32");
  CHECK_EQ(fst_model_plan_row_charge(2, 0), 16, "zero vectors need the co-located rows");

  /* policy 6 takes every vector as zero */
  set_block(forward, 2, 2, record(0, 100, 0, 200));
  plan(64, 64, 32768, 6, 0, 1);
  check_block(2, 2, 0, 0, 1, 0, 0, "linear blend has zero vectors");
  CHECK_EQ(fst_model_plan_row_charge(2, 1), 16, "co-located rows only");
}

static void test_modes(void) {
  field_still(forward, 100);
  set_block(forward, 0, 0, record(0, 0, 0, 128));
  set_block(forward, 1, 0, record(0, 0, 0, 127));
  set_block(forward, 2, 0, record(0, 0, 3, 255));
  set_block(forward, 3, 0, record(0, 0, 1, 255));
  set_block(forward, 0, 1, record(0, 0, 2, 50));
  set_block(forward, 1, 1, record(6, 0, 0, 200));

  plan(64, 64, 16384, 0, 1, 1);
  check_block(0, 0, 0, 0, 1, 0, 0, "confidence at the threshold averages");
  check_block(1, 0, 0, 0, 5, 0, 0, "below the threshold switches softly");
  check_block(2, 0, 0, 0, 3, 0, 0, "unreliable takes the dynamic median");
  check_block(3, 0, 0, 0, 1, 1, 0, "covered takes A");
  check_block(0, 1, 0, 0, 1, 2, 0, "uncovered takes B");

  plan(64, 64, 16384, 0, 0, 1);
  check_block(2, 0, 0, 0, 1, 0, 0, "without BIDIR_EN unreliable is normal");
  check_block(3, 0, 0, 0, 1, 0, 0, "without BIDIR_EN covered is normal");
  check_block(0, 1, 0, 0, 5, 0, 0, "without BIDIR_EN uncovered is normal");

  plan(64, 64, 16384, 2, 1, 1);
  check_block(3, 0, 0, 0, 2, 0, 0, "forced static median ignores the class");
  plan(64, 64, 16384, 3, 1, 1);
  check_block(0, 1, 0, 0, 3, 0, 0, "forced dynamic median");
  plan(64, 64, 16384, 4, 1, 1);
  check_block(1, 0, 0, 0, 4, 0, 0, "forced cascaded median");
  plan(64, 64, 16384, 4, 1, 0);
  check_block(1, 0, 0, 0, 3, 0, 0, "cascaded acts as dynamic without CMF_EN");
  plan(64, 64, 16384, 5, 1, 1);
  check_block(2, 0, 0, 0, 5, 0, 0, "forced soft switching");
  plan(64, 64, 16384, 1, 1, 1);
  check_block(0, 1, 0, 0, 1, 0, 0, "forced average");
  check_block(1, 1, 6, 0, 1, 0, 0, "vector kept under a forced mode");
  plan(64, 64, 16384, 6, 1, 1);
  check_block(1, 1, 0, 0, 1, 0, 0, "linear blend");

  /* covered block shows the motion-compensated A value only */
  fill(frame_a, 64, 64, 1, 0, 1);
  fill(frame_b, 64, 64, 1, 0, 2);
  field_still(forward, 200);
  set_block(forward, 1, 1, record(8, 0, 1, 200));
  plan(64, 64, 16384, 0, 1, 1);
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 24, 24), gray(22), "side A at x - 2");
  set_block(forward, 1, 1, record(8, 0, 2, 200));
  plan(64, 64, 16384, 0, 1, 1);
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 24, 24), gray(60), "side B at x + 6");
}

/* d_A and d_B must both stay within 32 sixteenths for a mode other than the average */
static void test_row_bound(void) {
  static const struct {
    unsigned int alpha;
    int vy;
    int mode;
    const char *what;
  } cases[] = {
      {32768, 4, 3, "d_A -32, d_B 32 keep the median"},
      {32768, -4, 3, "d_A 32, d_B -32 keep the median"},
      {32000, 4, 1, "d_B 33 averages"},
      {32000, -4, 1, "d_B -33 averages"},
      {33792, 4, 1, "d_A -33 averages"},
      {33792, -4, 1, "d_A 33 averages"},
  };
  unsigned int k;
  CHECK_EQ(fst_model_disp_b(4, 32000), 33, "d_B of 4 at 32000");
  CHECK_EQ(fst_model_disp_a(4, 32000), -31, "d_A of 4 at 32000");
  CHECK_EQ(fst_model_disp_a(4, 33792), -33, "d_A of 4 at 33792");
  CHECK_EQ(fst_model_disp_a(-4, 33792), 33, "d_A of -4 at 33792");
  CHECK_EQ(fst_model_disp_b(-4, 32000), -33, "d_B of -4 at 32000");
  for (k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    field_still(forward, 100);
    set_block(forward, 1, 1, record(0, cases[k].vy, 0, 100));
    plan(64, 64, cases[k].alpha, 3, 0, 1);
    check_block(1, 1, 0, cases[k].vy, cases[k].mode, 0, 0, cases[k].what);
  }
  field_still(forward, 100);
  set_block(forward, 1, 1, record(100, 0, 0, 100));
  plan(64, 64, 32768, 2, 0, 1);
  check_block(1, 1, 100, 0, 2, 0, 0, "large horizontal vector keeps the median");
  check_block(3, 1, 0, 0, 2, 0, 0, "still block beside it");
}

/* Overlap around block (1, 1) moving 4 pixels, A a ramp of 10 x, B black, w = 128 */
static void test_overlap_corner(void) {
  int k;
  field_still(forward, 200);
  set_block(forward, 1, 1, record(4, 0, 0, 200));
  fill(frame_a, 64, 64, 1, 0, 10);
  for (k = 0; k < 64 * 64; k++) frame_b[k] = 0;
  plan(64, 64, 32768, 1, 0, 1);
  /* own A(14) 140 gives 70, the still neighbours A(16) 160 give 80, weights 2, 3, 3 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 16, 16), gray(78), "top-left corner");
  /* own 75, neighbours 85, weights 6, 1, 1 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 17, 17), gray(78), "one pixel in");
  /* own 145, neighbours 155, weights 2, 3, 3 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 31, 31), gray(153), "bottom-right corner");
  /* own A(14) 140 gives 70, both still neighbours 80, weights 4, 3, 1 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 16, 17), gray(75), "left edge, second row");
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 0, 0), gray(0), "frame corner");
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 63, 63), gray(315), "far frame corner");
}

/* Vectors of 100 pixels at 1/2 land off the frame, so their blocks are holes and keep them;
 * taps clamp. Frames hold 5 x + 4 y. */
static void test_edges(void) {
  field_still(forward, 200);
  set_block(forward, 0, 0, record(0, -100, 0, 200));
  set_block(forward, 0, 3, record(0, 100, 0, 200));
  set_block(forward, 3, 1, record(100, 0, 0, 200));
  set_block(forward, 0, 2, record(-100, 0, 0, 200));
  fill(frame_a, 64, 64, 5, 4, 1);
  fill(frame_b, 64, 64, 5, 4, 1);
  plan(64, 64, 32768, 0, 0, 1);
  check_block(0, 0, 0, -100, 1, 0, 0, "off the top");
  check_block(0, 3, 0, 100, 1, 0, 0, "off the bottom");
  check_block(3, 1, 100, 0, 1, 0, 0, "off the right");
  check_block(0, 2, -100, 0, 1, 0, 0, "off the left");
  check_block(1, 0, 0, 0, 1, 0, 0, "beside the top one");
  /* A at (8, 58) 272, B clamped to (8, 0) 40 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 8, 8), gray(156), "top");
  /* A at (8, 6) 64, B clamped to (8, 63) 292 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 8, 56), gray(178), "bottom");
  /* A at (10, 24) 146, B clamped to (63, 24) 411 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 60, 24), gray(279), "right");
  /* A at (58, 40) 450, B clamped to (0, 40) 160 */
  CHECK_EQ(fst_model_plan_pixel(frame_a, frame_b, 8, 40), gray(305), "left");
  /* B side wholly above the frame: its rows clamp to row 0 */
  CHECK_EQ(fst_model_plan_row_charge(0, 1), 16, "B rows [0,0] then the still rows [0,15]");
  CHECK_EQ(fst_model_plan_row_charge(0, 0), 64, "A rows [50,63] then still [0,15]");

  /* partial last block row: a landing point at y 40, below the 40-line frame, still counts
   * for block row 2 */
  field_still(forward, 100);
  set_block(forward, 1, 1, record(0, 32, 0, 200));
  plan(64, 40, 32768, 1, 0, 1);
  check_block(1, 2, 0, 32, 1, 0, 0, "lands on the partial row");
  check_block(0, 2, 0, 0, 1, 0, 0, "still block of the partial row");
}

/* Full model: a pair with a field set gives the planned output */
static void test_output_frames(void) {
  const unsigned int slot = 0x40280000u;
  unsigned int seq_a;
  unsigned int seq_b;
  unsigned int phase;
  unsigned int flags;
  unsigned int size;
  int x;
  int y;
  int k;
  int mismatches = 0;

  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_strict_timing(1);
  fst_model_reg_write(0x080, 64u | (64u << 16), 0xF, -1);
  fst_model_reg_write(0x084, 3750, 0xF, -1);
  fill(frame_a, 64, 64, 1, 0, 1);
  fill(frame_b, 64, 64, 1, 0, 2);
  for (y = 0; y < 64; y++)
    for (x = 0; x < 64; x++) {
      fst_model_mem_write_word(0x100000u + 256u * y + 4u * x, frame_a[y * 64 + x]);
      fst_model_mem_write_word(0x200000u + 256u * y + 4u * x, frame_b[y * 64 + x]);
    }
  field_still(forward, 100);
  field_still(backward, 100);
  set_block(forward, 1, 1, record(20, 0, 0, 200));
  for (k = 0; k < 4 * 4; k++) {
    unsigned int offset = 64u * (unsigned int)(k / 4) + 4u * (unsigned int)(k % 4);
    fst_model_mem_write_word(slot + 0x228000u + offset, forward[(k / 4) * PITCH + k % 4]);
    fst_model_mem_write_word(slot + 0x248000u + offset, backward[(k / 4) * PITCH + k % 4]);
  }
  fst_model_queue_level(0);
  fst_model_reg_write(0x040, 0x100000, 0xF, -1);
  fst_model_reg_write(0x044, 256, 0xF, -1);
  fst_model_reg_write(0x048, 0, 0xF, -1);
  fst_model_reg_write(0x050, 0, 0xF, -1);
  fst_model_queue_level(0);
  fst_model_reg_write(0x040, 0x200000, 0xF, -1);
  fst_model_reg_write(0x048, 3750, 0xF, -1);
  fst_model_reg_write(0x050, 0, 0xF, -1);
  /* the two ramps differ enough to be a scene cut, so the fallback is off to see the plan */
  fst_model_reg_write(0x0C8, 0, 0xF, -1);
  fst_model_reg_write(0x008, 1, 0xF, -1);
  fst_model_pair_field(1, slot, 2);

  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(flags & 0x0Cu, 0x04u, "LONE frame has NO_FIELD");
  CHECK_EQ(fst_model_out_block(0, 0, 0, &block_vx, &block_vy, &block_mode, &block_side,
                               &block_substitute),
           FST_UNKNOWN, "LONE frame has no plan");
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(phase, 26214, "phase 0.4");
  CHECK_EQ(flags & 0x0Cu, 0, "field set, no NO_FIELD");
  CHECK_EQ(fst_model_out_block(2, 2, 1, &block_vx, &block_vy, &block_mode, &block_side,
                               &block_substitute),
           FST_OK, "planned frame");
  CHECK(block_vx == 20 && block_vy == 0 && block_mode == 1, "output frame block (2, 1)");
  CHECK_EQ(fst_model_out_pixel(2, 40, 24), gray(61), "moved pixel");
  CHECK_EQ(fst_model_out_pixel(2, 47, 24), gray(69), "right edge blends");

  /* whole frame against the plan library */
  fst_model_plan_memory(slot, 64, 64, 26214, 0, 128, 1, 1);
  for (y = 0; y < 64; y++)
    for (x = 0; x < 64; x++)
      if ((unsigned int)fst_model_out_pixel(2, x, y) !=
          fst_model_plan_pixel(frame_a, frame_b, x, y))
        mismatches++;
  CHECK_EQ(mismatches, 0, "output frame equals the memory plan");

  /* a persistent tile error zeroes the taps that use it */
  fst_model_read_error(1, 0x200000u + 256u * 24u + 192u, 1, -1);
  /* A(32) 32, B(52) in the failed read: (32 * 154 + 128) >> 8 */
  CHECK_EQ(fst_model_out_pixel(2, 40, 24), gray(19), "B tap read as zero");

  /* a bad pair uses zero vectors and sets BAD */
  fst_model_pair_field(1, slot, 3);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(flags & 0x0Cu, 0x0Cu, "bad pair: BAD and NO_FIELD");
  CHECK_EQ(fst_model_out_block(3, 2, 1, &block_vx, &block_vy, &block_mode, &block_side,
                               &block_substitute),
           FST_OK, "zero-vector frame");
  CHECK(block_vx == 0 && block_vy == 0 && block_mode == 1, "zero vector and average");
  /* phase 0.6, w = 154: A(40) 40, B(40) 80 */
  CHECK_EQ(fst_model_out_pixel(3, 40, 20), gray((40u * 102u + 80u * 154u + 128u) >> 8),
           "zero-vector blend");

  /* no field valid */
  fst_model_pair_field(1, slot, 0);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK_EQ(flags & 0x0Cu, 0x04u, "no field set: NO_FIELD only");
}

/* Random fields: the planner's pixels agree with the interpolation library given its blocks */
static unsigned int rand_state = 2026u;

static unsigned int next_rand(unsigned int range) {
  rand_state = rand_state * 1103515245u + 12345u;
  return (rand_state >> 8) % range;
}

static void test_random_against_library(void) {
  fst_block_plan_t blocks[4 * 3];
  int run;
  int k;
  int bad = 0;

  for (run = 0; run < 40 && !bad; run++) {
    unsigned int alpha = next_rand(65536);
    int policy = (int)next_rand(7);
    int bidir_en = (int)next_rand(2);
    int cmf_en = (int)next_rand(2);
    int x;
    int y;
    for (k = 0; k < 64 * 40; k++) {
      frame_a[k] = next_rand(1u << 30);
      frame_b[k] = next_rand(1u << 30);
    }
    for (k = 0; k < MAX_BLOCKS; k++) {
      forward[k] = record((int)next_rand(41) - 20, (int)next_rand(21) - 10, (int)next_rand(4),
                          (int)next_rand(256));
      backward[k] = record((int)next_rand(41) - 20, (int)next_rand(21) - 10, (int)next_rand(4),
                           (int)next_rand(256));
    }
    fst_model_plan_fields(forward, backward, PITCH, 64, 40, alpha, policy, 128, bidir_en, cmf_en);
    for (k = 0; k < 4 * 3; k++) {
      query(k % 4, k / 4);
      blocks[k].vx = block_vx;
      blocks[k].vy = block_vy;
      blocks[k].mode = block_mode;
      blocks[k].side = block_side;
    }
    for (y = 0; y < 40 && !bad; y++)
      for (x = 0; x < 64 && !bad; x++)
        if (fst_model_plan_pixel(frame_a, frame_b, x, y) !=
            fst_interp_pixel(frame_a, frame_b, 64, 40, blocks, alpha, cmf_en, x, y)) {
          printf("run %d pixel (%d, %d) differs\n", run, x, y);
          bad = 1;
        }
  }
  CHECK(!bad, "planner pixels against the interpolation library");
}

int main(void) {
  test_single_block();
  test_conflicts();
  test_tile_cap();
  test_modes();
  test_row_bound();
  test_overlap_corner();
  test_edges();
  test_output_frames();
  test_random_against_library();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
