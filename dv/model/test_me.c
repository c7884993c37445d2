/* Unit tests of the motion estimator and post-processor against hand-worked cases */
#include <stdio.h>
#include <stdlib.h>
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

/* Memory image layout of the test pair */
#define A_PLANE 0x10000000u
#define B_PLANE 0x10100000u
#define BSTAT 0x10200000u
#define PREV_FWD 0x10300000u
#define PREV_BWD 0x10400000u
#define PLANE_PITCH 256
#define BSTAT_PITCH 64
#define FIELD_PITCH 128
#define STATIC_BIT 0x40000u

#define MAX_W2 192
#define MAX_H2 64
#define MAX_COLS 24
#define MAX_ROWS 8

static unsigned char plane_a[MAX_H2][MAX_W2];
static unsigned char plane_b[MAX_H2][MAX_W2];
static unsigned int stats[MAX_ROWS][MAX_COLS];
static unsigned int prev_fwd[MAX_ROWS][MAX_COLS];
static unsigned int prev_bwd[MAX_ROWS][MAX_COLS];

static unsigned int seed = 12345u;

static unsigned int noise(void) {
  seed = seed * 1103515245u + 12345u;
  return (seed >> 16) & 0xFFu;
}

static int clampi(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

static unsigned int record(int vx, int vy, int block_class, int confidence) {
  return ((unsigned int)vx & 0xFFu) | (((unsigned int)vy & 0xFFu) << 8) |
         ((unsigned int)block_class << 16) | ((unsigned int)confidence << 24);
}

static void clear_inputs(void) {
  memset(plane_a, 0, sizeof plane_a);
  memset(plane_b, 0, sizeof plane_b);
  memset(stats, 0, sizeof stats);
  memset(prev_fwd, 0, sizeof prev_fwd);
  memset(prev_bwd, 0, sizeof prev_bwd);
}

static void fill_noise(unsigned char plane[MAX_H2][MAX_W2]) {
  int u;
  int v;
  for (v = 0; v < MAX_H2; v++)
    for (u = 0; u < MAX_W2; u++) plane[v][u] = (unsigned char)noise();
}

/* Copies the test arrays into the memory image and estimates the pair */
static int run_pair(int width, int height, int range_x, int range_y, int tau, int bidir,
                    int prev_valid) {
  int u;
  int v;
  for (v = 0; v < MAX_H2; v++)
    for (u = 0; u < PLANE_PITCH; u += 4) {
      unsigned int a = 0;
      unsigned int b = 0;
      int k;
      for (k = 0; k < 4; k++) {
        if (u + k < MAX_W2) {
          a |= (unsigned int)plane_a[v][u + k] << (8 * k);
          b |= (unsigned int)plane_b[v][u + k] << (8 * k);
        }
      }
      fst_model_mem_write_word(A_PLANE + (unsigned int)(v * PLANE_PITCH + u), a);
      fst_model_mem_write_word(B_PLANE + (unsigned int)(v * PLANE_PITCH + u), b);
    }
  for (v = 0; v < MAX_ROWS; v++) {
    for (u = 0; u < MAX_COLS; u += 2)
      fst_model_mem_write_word(BSTAT + (unsigned int)(v * BSTAT_PITCH + 2 * u),
                               stats[v][u] | (stats[v][u + 1] << 16));
    for (u = 0; u < MAX_COLS; u++) {
      fst_model_mem_write_word(PREV_FWD + (unsigned int)(v * FIELD_PITCH + 4 * u), prev_fwd[v][u]);
      fst_model_mem_write_word(PREV_BWD + (unsigned int)(v * FIELD_PITCH + 4 * u), prev_bwd[v][u]);
    }
  }
  return fst_model_me_pair(A_PLANE, B_PLANE, PLANE_PITCH, BSTAT, BSTAT_PITCH, prev_valid, PREV_FWD,
                           PREV_BWD, FIELD_PITCH, width, height, range_x, range_y, tau, bidir, 0);
}

static int raw_vx;
static int raw_vy;
static int raw_sad;

static int raw(int field, int bx, int by) {
  return fst_model_me_raw(field, bx, by, &raw_vx, &raw_vy, &raw_sad);
}

static void check_raw(int field, int bx, int by, int vx, int vy, int sad, const char *what) {
  int status = raw(field, bx, by);
  CHECK(status == FST_OK && raw_vx == vx && raw_vy == vy && (sad < 0 || raw_sad == sad),
        "%s: field %d block (%d, %d) gave status %d vector (%d, %d) SAD %d, want (%d, %d) SAD %d",
        what, field, bx, by, status, raw_vx, raw_vy, raw_sad, vx, vy, sad);
}

/* Plain SAD of one block at an integer plane offset, clamped at the plane edges */
static int block_sad(int bx, int by, int hx, int hy, int w2, int h2) {
  int sum = 0;
  int i;
  int j;
  for (j = 0; j < 8; j++)
    for (i = 0; i < 8; i++) {
      int u = 8 * bx + i;
      int v = 8 * by + j;
      int a = plane_a[clampi(v, 0, h2 - 1)][clampi(u, 0, w2 - 1)];
      int b = plane_b[clampi(v + hy, 0, h2 - 1)][clampi(u + hx, 0, w2 - 1)];
      sum += a > b ? a - b : b - a;
    }
  return sum;
}

/* B is A moved right by 8 plane pixels. Block (0, 0) finds it on the main-path grid (8, 0),
 * every other block but the last column takes it from a neighbour at zero cost, and the last
 * column, whose reference is clamped at the right edge, runs the main path again. */
static void test_integer_shift(void) {
  int u;
  int v;
  int bx;
  int by;
  int hx;
  int hy;
  int zeros = 0;

  clear_inputs();
  fill_noise(plane_a);
  for (v = 0; v < 32; v++)
    for (u = 0; u < 64; u++) plane_b[v][u] = plane_a[v][clampi(u - 8, 0, 63)];

  /* the true offset is the only zero-cost offset of block (1, 1) in the whole range */
  for (hy = -24; hy <= 24; hy++)
    for (hx = -48; hx <= 48; hx++)
      if (block_sad(1, 1, hx, hy, 64, 32) == 0) zeros++;
  CHECK_EQ(zeros, 1, "integer shift: zero-cost offsets of block (1, 1)");
  CHECK_EQ(block_sad(1, 1, 8, 0, 64, 32), 0, "integer shift: cost at the true offset");

  CHECK_EQ(run_pair(128, 64, 96, 48, 0, 1, 0), FST_OK, "integer shift: pair");
  for (by = 0; by < 4; by++)
    for (bx = 0; bx < 7; bx++) check_raw(0, bx, by, 16, 0, 0, "integer shift");
  CHECK_EQ(fst_model_me_path(0, 0, 0), FST_PATH_MAIN, "integer shift: path of block (0, 0)");
  CHECK_EQ(fst_model_me_path(0, 1, 0), FST_PATH_PREDICTORS, "integer shift: path of (1, 0)");
  CHECK_EQ(fst_model_me_path(0, 0, 1), FST_PATH_PREDICTORS, "integer shift: path of (0, 1)");
  CHECK_EQ(fst_model_me_path(0, 7, 2), FST_PATH_MAIN, "integer shift: path of (7, 2)");

  /* 130 for a main-path block (7 + 91 + 24 + 8) and 15 for the others */
  CHECK_EQ(fst_model_me_row_candidates(0, 0), 130 + 6 * 15 + 130, "integer shift: row 0 count");
  CHECK_EQ(fst_model_me_row_candidates(0, 1), 7 * 15 + 130, "integer shift: row 1 count");

  /* the backward field points the other way */
  for (by = 0; by < 4; by++)
    for (bx = 1; bx < 8; bx++) check_raw(1, bx, by, -16, 0, 0, "integer shift, backward");
}

/* A is the horizontal half sample of B at plane offset 3, so the temporal predictor (6, 0)
 * finds offset 3 and refinement lands on the vector (7, 0) at zero cost. A large threshold
 * keeps every block on the predictors. */
static void test_half_pixel(void) {
  int u;
  int v;
  int bx;
  int by;

  clear_inputs();
  fill_noise(plane_b);
  for (v = 0; v < 32; v++)
    for (u = 0; u < 64; u++)
      plane_a[v][u] =
          (unsigned char)((plane_b[v][clampi(u + 3, 0, 63)] + plane_b[v][clampi(u + 4, 0, 63)] + 1) >>
                          1);
  for (by = 0; by < 4; by++)
    for (bx = 0; bx < 8; bx++) prev_fwd[by][bx] = record(6, 0, 0, 200);

  CHECK_EQ(run_pair(128, 64, 96, 48, 65535, 0, 1), FST_OK, "half pixel: pair");
  for (by = 0; by < 4; by++)
    for (bx = 0; bx < 8; bx++) {
      check_raw(0, bx, by, 7, 0, 0, "half pixel");
      CHECK_EQ(fst_model_me_path(0, bx, by), FST_PATH_PREDICTORS, "half pixel: path");
    }
  CHECK_EQ(fst_model_me_row_candidates(0, 2), 8 * 15, "half pixel: row count");

  /* without BIDIR_EN there is no backward field */
  CHECK(raw(1, 0, 0) != FST_OK, "half pixel: backward field present without BIDIR_EN");
  CHECK_EQ(fst_model_me_row_candidates(1, 0), -1, "half pixel: backward row count");
  CHECK_EQ(fst_model_me_pair_word(1), 0, "half pixel: unreliable blocks without BIDIR_EN");
}

/* B repeats every 8 plane pixels and A is B moved by 2, so every offset 2 + 8k costs zero.
 * Equal costs keep the earliest candidate: the temporal predictor beats the left one. */
static void test_ties(void) {
  unsigned char pattern[32][8];
  int u;
  int v;

  clear_inputs();
  for (v = 0; v < 32; v++)
    for (u = 0; u < 8; u++) pattern[v][u] = (unsigned char)noise();
  for (v = 0; v < 32; v++)
    for (u = 0; u < 64; u++) {
      plane_b[v][u] = pattern[v][u % 8];
      plane_a[v][u] = pattern[v][(u + 2) % 8];
    }
  prev_fwd[0][0] = record(20, 0, 0, 200);
  prev_fwd[0][1] = record(-12, 0, 0, 200);

  CHECK_EQ(run_pair(128, 64, 96, 48, 65535, 0, 1), FST_OK, "ties: pair");
  check_raw(0, 0, 0, 20, 0, 0, "ties: temporal predictor");
  check_raw(0, 1, 0, -12, 0, 0, "ties: temporal before left at equal cost");
  check_raw(0, 2, 0, -12, 0, 0, "ties: left predictor");
}

/* Constant planes: every candidate costs zero and block (0, 0) stays at the zero vector */
static void test_flat(void) {
  clear_inputs();
  memset(plane_a, 77, sizeof plane_a);
  memset(plane_b, 77, sizeof plane_b);
  prev_fwd[0][0] = record(30, -10, 0, 200);
  CHECK_EQ(run_pair(128, 64, 96, 48, 0, 1, 1), FST_OK, "flat: pair");
  check_raw(0, 0, 0, 0, 0, 0, "flat: zero predictor first");
  check_raw(1, 5, 3, 0, 0, 0, "flat: backward");
  CHECK_EQ(fst_model_me_path(0, 0, 0), FST_PATH_PREDICTORS, "flat: path");
}

/* Static blocks take the statistics SAD, count no candidates, and feed the threshold */
static void test_static(void) {
  int u;
  int v;
  int k;

  clear_inputs();
  fill_noise(plane_b);
  memcpy(plane_a, plane_b, sizeof plane_a);
  /* ten pixels of block (1, 0) differ by one, so its zero-vector SAD is 10 */
  for (k = 0; k < 10; k++) {
    u = 8 + k % 8;
    v = k / 8;
    plane_a[v][u] = (unsigned char)(plane_b[v][u] ^ 1u);
  }
  stats[0][0] = 0x8000u | 1000u;

  CHECK_EQ(run_pair(128, 64, 96, 48, 0, 1, 0), FST_OK, "static: pair");
  check_raw(0, 0, 0, 0, 0, 1000, "static: forward");
  check_raw(1, 0, 0, 0, 0, 1000, "static: backward");
  CHECK_EQ(fst_model_me_path(0, 0, 0), FST_PATH_STATIC, "static: path");
  /* T = max(0, 1000) from the static left neighbour, and 10 <= T */
  check_raw(0, 1, 0, 0, 0, 10, "static: neighbour of a static block");
  CHECK_EQ(fst_model_me_path(0, 1, 0), FST_PATH_PREDICTORS, "static: neighbour path");
  CHECK_EQ(fst_model_me_row_candidates(0, 0), 7 * 15, "static: row count");

  /* with a statistics SAD of 0 the same block exceeds 2T = 0 and runs the main path */
  stats[0][0] = 0x8000u;
  CHECK_EQ(run_pair(128, 64, 96, 48, 0, 1, 0), FST_OK, "static: second pair");
  CHECK_EQ(fst_model_me_path(0, 1, 0), FST_PATH_MAIN, "static: neighbour path with SAD 0");
  check_raw(0, 1, 0, 0, 0, 10, "static: neighbour after the main path");

  /* SAD 6 gives T = 6 and 6 < 10 <= 12, so the step search runs without the main path; SAD 4
   * gives 10 > 8 and the main path */
  stats[0][0] = 0x8000u | 6u;
  CHECK_EQ(run_pair(128, 64, 96, 48, 0, 1, 0), FST_OK, "static: third pair");
  CHECK_EQ(fst_model_me_path(0, 1, 0), FST_PATH_STEP, "static: 10 within 2T");
  CHECK_EQ(fst_model_me_row_candidates(0, 0), 39 + 6 * 15, "static: step row count");
  stats[0][0] = 0x8000u | 4u;
  CHECK_EQ(run_pair(128, 64, 96, 48, 0, 1, 0), FST_OK, "static: fourth pair");
  CHECK_EQ(fst_model_me_path(0, 1, 0), FST_PATH_MAIN, "static: 10 above 2T");
}

/* With a static left neighbour the update predictor is U[(bx + 2 by) mod 8] itself. Block
 * (1, 3) gets U[7] = (-1, 2), which is where B holds A's content. */
static void test_update(void) {
  int u;
  int v;
  int by;

  clear_inputs();
  fill_noise(plane_a);
  for (v = 0; v < 40; v++)
    for (u = 0; u < 64; u++) plane_b[v][u] = plane_a[clampi(v - 2, 0, 39)][clampi(u + 1, 0, 63)];
  for (by = 0; by < 5; by++) stats[by][0] = 0x8000u;
  CHECK_EQ(block_sad(1, 3, -1, 2, 64, 40), 0, "update: construction");
  CHECK_EQ(run_pair(128, 80, 96, 48, 65535, 0, 0), FST_OK, "update: pair");
  check_raw(0, 1, 3, -2, 4, 0, "update: predictor U[7]");
  CHECK_EQ(fst_model_me_path(0, 1, 3), FST_PATH_PREDICTORS, "update: path");
}

/* Noise against a constant plane makes every candidate cost the same, so every searched
 * block wants the main path. Odd columns are static with SAD 0, which keeps T at 0. With
 * 16 columns the cap is 768, and the paths follow the budget rule column by column. */
static void test_budget(void) {
  static const int paths[8] = {3, 3, 3, 3, 3, 2, 1, 2};
  int bx;
  int by;
  int k;

  clear_inputs();
  fill_noise(plane_a);
  memset(plane_b, 50, sizeof plane_b);
  for (by = 0; by < 4; by++)
    for (bx = 1; bx < 16; bx += 2) stats[by][bx] = 0x8000u;

  CHECK_EQ(run_pair(256, 64, 96, 48, 0, 0, 0), FST_OK, "budget: pair");
  for (by = 0; by < 4; by++) {
    for (k = 0; k < 8; k++) {
      char what[64];
      snprintf(what, sizeof what, "budget: path of block (%d, %d)", 2 * k, by);
      CHECK_EQ(fst_model_me_path(0, 2 * k, by), paths[k], what);
    }
    /* 5 x 130 + 39 + 15 + 39 */
    CHECK_EQ(fst_model_me_row_candidates(0, by), 743, "budget: row count");
    check_raw(0, 14, by, 0, 0, -1, "budget: equal costs keep the zero vector");
  }

  /* range 64 by 48 gives M = 9 x 7 = 63: seven main paths reach 714, and the last block's
   * step search fits exactly, 714 + 7 + 24 + 8 + 15 = 768 */
  CHECK_EQ(run_pair(256, 64, 64, 48, 0, 0, 0), FST_OK, "budget: exact pair");
  CHECK_EQ(fst_model_me_path(0, 12, 1), FST_PATH_MAIN, "budget: exact, block 12");
  CHECK_EQ(fst_model_me_path(0, 14, 1), FST_PATH_STEP, "budget: exact, block 14");
  CHECK_EQ(fst_model_me_row_candidates(0, 1), 753, "budget: exact row count");
}

/* Each plane edge: the reference is clamped to its edge line, so a block whose rows or
 * columns repeat that line costs zero at a vector pointing off the plane */
static void test_edges(void) {
  int u;
  int v;

  /* left and right edges, temporal vectors (-20, 0) and (20, 0) */
  clear_inputs();
  fill_noise(plane_b);
  fill_noise(plane_a);
  for (v = 0; v < 32; v++)
    for (u = 0; u < 8; u++) {
      plane_a[v][u] = plane_b[v][0];
      plane_a[v][56 + u] = plane_b[v][63];
    }
  prev_fwd[1][0] = record(-20, 0, 0, 200);
  prev_fwd[1][7] = record(20, 0, 0, 200);
  CHECK_EQ(run_pair(128, 64, 96, 48, 65535, 0, 1), FST_OK, "edges: left and right pair");
  check_raw(0, 0, 1, -20, 0, 0, "edges: left");
  check_raw(0, 7, 1, 20, 0, 0, "edges: right");

  /* top and bottom edges, with a partial last block row (height 72, plane rows 0 to 35) */
  clear_inputs();
  fill_noise(plane_b);
  fill_noise(plane_a);
  for (v = 0; v < 8; v++)
    for (u = 0; u < 64; u++) plane_a[v][u] = plane_b[0][u];
  for (v = 32; v < 36; v++)
    for (u = 0; u < 64; u++) plane_a[v][u] = plane_b[35][u];
  prev_fwd[0][3] = record(0, -20, 0, 200);
  prev_fwd[4][3] = record(0, 20, 0, 200);
  CHECK_EQ(run_pair(128, 72, 96, 48, 65535, 0, 1), FST_OK, "edges: top and bottom pair");
  check_raw(0, 3, 0, 0, -20, 0, "edges: top");
  check_raw(0, 3, 4, 0, 20, 0, "edges: bottom of a partial block row");

  /* predictors are clamped to the range: the temporal (96, -48) acts as (20, -10) */
  clear_inputs();
  fill_noise(plane_a);
  for (v = 0; v < 32; v++)
    for (u = 0; u < 64; u++) plane_b[v][u] = plane_a[clampi(v + 5, 0, 31)][clampi(u - 10, 0, 63)];
  prev_fwd[2][2] = record(96, -48, 0, 200);
  CHECK_EQ(block_sad(2, 2, 10, -5, 64, 32), 0, "edges: clamped predictor construction");
  CHECK_EQ(run_pair(128, 64, 20, 10, 65535, 0, 1), FST_OK, "edges: range pair");
  check_raw(0, 2, 2, 20, -10, 0, "edges: predictor clamped to the range");
}

/* Every vector stays inside the range, including odd ranges and range 0 */
static void test_ranges(void) {
  static const int ranges[][2] = {{0, 0}, {1, 1}, {7, 3}, {17, 9}, {96, 48}, {127, 63}};
  int r;
  int bx;
  int by;
  int field;

  clear_inputs();
  fill_noise(plane_a);
  fill_noise(plane_b);
  for (r = 0; r < (int)(sizeof ranges / sizeof ranges[0]); r++) {
    int limit_x = ranges[r][0] > 96 ? 96 : ranges[r][0];
    int limit_y = ranges[r][1] > 48 ? 48 : ranges[r][1];
    int inside = 1;
    CHECK_EQ(run_pair(128, 64, ranges[r][0], ranges[r][1], 0, 1, 0), FST_OK, "ranges: pair");
    for (field = 0; field < 2; field++)
      for (by = 0; by < 4; by++)
        for (bx = 0; bx < 8; bx++) {
          raw(field, bx, by);
          if (raw_vx < -limit_x || raw_vx > limit_x || raw_vy < -limit_y || raw_vy > limit_y)
            inside = 0;
        }
    CHECK(inside, "ranges: a vector left +-%d by +-%d", limit_x, limit_y);
  }

  /* range 0: the main path is the single offset (0, 0), 7 + 1 + 24 + 8 per block */
  CHECK_EQ(run_pair(128, 64, 0, 0, 0, 1, 0), FST_OK, "range 0: pair");
  check_raw(0, 3, 2, 0, 0, block_sad(3, 2, 0, 0, 64, 32), "range 0");
  CHECK_EQ(fst_model_me_path(0, 0, 0), FST_PATH_MAIN, "range 0: path of block (0, 0)");
}

/* Post-processor cases on hand-made raw fields */

static fst_me_result_t *make_fields(int cols, int rows, int bidir) {
  fst_me_result_t *result = calloc(1, sizeof *result);
  int field;
  result->width = 16 * cols;
  result->height = 16 * rows;
  result->cols = cols;
  result->rows = rows;
  result->bidir_en = bidir;
  for (field = 0; field < 2; field++) {
    result->raw[field] = calloc((size_t)(cols * rows), sizeof(fst_me_vec_t));
    result->row_candidates[field] = calloc((size_t)rows, sizeof(uint32_t));
    result->record[field] = calloc((size_t)(cols * rows), sizeof(uint32_t));
  }
  return result;
}

static void set_raw(fst_me_result_t *result, int field, int bx, int by, int vx, int vy, int sad) {
  fst_me_vec_t *raw_vec = &result->raw[field][by * result->cols + bx];
  raw_vec->vx = vx;
  raw_vec->vy = vy;
  raw_vec->sad = sad;
}

static void set_uniform(fst_me_result_t *result, int field, int vx, int vy, int sad) {
  int bx;
  int by;
  for (by = 0; by < result->rows; by++)
    for (bx = 0; bx < result->cols; bx++) set_raw(result, field, bx, by, vx, vy, sad);
}

static unsigned int final_record(const fst_me_result_t *result, int field, int bx, int by) {
  return result->record[field][by * result->cols + bx];
}

/* Window order: center, then the row above, the sides and the row below */
static void test_median(void) {
  static const int order[9][2] = {{1, 1}, {0, 0}, {1, 0}, {2, 0}, {0, 1},
                                  {2, 1}, {0, 2}, {1, 2}, {2, 2}};
  /* D = 10 for (-1, 0) at the center and for (1, 0), 16 for (0, 1): the center wins */
  static const int center_tie[9][2] = {{-1, 0}, {-1, 0}, {1, 0}, {0, 1}, {1, 0},
                                       {-1, 0}, {-1, 0}, {1, 0}, {1, 0}};
  /* D = 18 for (1, 1), 15 for (-1, 0) and (0, -1): the first in window order wins */
  static const int order_tie[9][2] = {{1, 1}, {-1, 0}, {-1, 0}, {1, 1}, {0, -1},
                                      {0, -1}, {-1, 0}, {0, -1}, {1, 1}};
  fst_me_result_t *result;
  int k;

  result = make_fields(3, 3, 0);
  for (k = 0; k < 9; k++)
    set_raw(result, 0, order[k][0], order[k][1], center_tie[k][0], center_tie[k][1], 0);
  fst_vpp_run(result);
  CHECK_EQ(final_record(result, 0, 1, 1), record(-1, 0, 0, 255), "median: center wins a tie");
  for (k = 0; k < 9; k++)
    set_raw(result, 0, order[k][0], order[k][1], order_tie[k][0], order_tie[k][1], 0);
  fst_vpp_run(result);
  CHECK_EQ(final_record(result, 0, 1, 1), record(-1, 0, 0, 255),
           "median: first of equal distances in window order");

  /* a lone outlier is replaced */
  set_uniform(result, 0, 4, -2, 0);
  set_raw(result, 0, 1, 1, 40, 40, 0);
  fst_vpp_run(result);
  CHECK_EQ(final_record(result, 0, 1, 1), record(4, -2, 0, 255), "median: outlier removed");

  /* the corner window repeats (0, 0) four times: D = 35 for (9, 0) and 28 for (4, -2) */
  set_uniform(result, 0, 4, -2, 0);
  set_raw(result, 0, 0, 0, 9, 0, 0);
  fst_vpp_run(result);
  CHECK_EQ(final_record(result, 0, 0, 0), record(4, -2, 0, 255), "median: corner window");
  fst_me_free(result);

  /* a moving column one block wide between static columns keeps its vector */
  result = make_fields(3, 3, 0);
  result->static_block = calloc(9, 1);
  for (k = 0; k < 3; k++) {
    result->static_block[3 * k] = 1;
    result->static_block[3 * k + 2] = 1;
    set_raw(result, 0, 1, k, 6, 0, 0);
  }
  set_raw(result, 0, 0, 1, 9, 9, 0);
  fst_vpp_run(result);
  CHECK_EQ(final_record(result, 0, 1, 1), record(6, 0, 0, 255), "median: static members left out");
  CHECK_EQ(final_record(result, 0, 0, 1), record(0, 0, 0, 255) | STATIC_BIT,
           "median: a static block keeps (0, 0)");
  fst_me_free(result);
}

/* Forward (16, 0) everywhere lands one block to the right. The backward field is (-16, 0)
 * in columns 0 to 3 and 6 to 7 and (0, 0) in columns 4 and 5, bands that the median keeps.
 * Column 3 lands on a zero backward vector (covered), column 4 has neither check (unreliable)
 * and column 5 lands on column 6 but fails the backward check (uncovered). */
static void test_classes(void) {
  static const int expected[8] = {CLASS_NORMAL,     CLASS_NORMAL, CLASS_NORMAL,
                                  CLASS_COVERED,    CLASS_UNRELIABLE, CLASS_UNCOVERED,
                                  CLASS_NORMAL,     CLASS_NORMAL};
  fst_me_result_t *result = make_fields(8, 3, 1);
  unsigned int sum = 0;
  int bx;
  int by;

  set_uniform(result, 0, 16, 0, 800);
  set_uniform(result, 1, -16, 0, 5000);
  for (by = 0; by < 3; by++) {
    set_raw(result, 1, 4, by, 0, 0, 5000);
    set_raw(result, 1, 5, by, 0, 0, 5000);
  }
  fst_vpp_run(result);
  for (by = 0; by < 3; by++)
    for (bx = 0; bx < 8; bx++) {
      /* 255 - (800 >> 4) = 205, halved to 102 when unreliable; 5000 >> 4 saturates */
      int confidence = expected[bx] == CLASS_UNRELIABLE ? 102 : 205;
      int backward_x = bx == 4 || bx == 5 ? 0 : -16;
      char what[64];
      snprintf(what, sizeof what, "classes: forward record of block (%d, %d)", bx, by);
      CHECK_EQ(final_record(result, 0, bx, by), record(16, 0, expected[bx], confidence), what);
      snprintf(what, sizeof what, "classes: backward record of block (%d, %d)", bx, by);
      CHECK_EQ(final_record(result, 1, bx, by), record(backward_x, 0, expected[bx], 0), what);
      sum += (unsigned int)confidence;
    }
  CHECK_EQ(result->unreliable, 3, "classes: unreliable blocks");
  CHECK_EQ(result->confidence_sum, sum, "classes: forward confidence sum");

  /* |f + g| = 4 is consistent, 5 is not */
  set_uniform(result, 0, 0, 0, 0);
  set_uniform(result, 1, 3, 1, 0);
  fst_vpp_run(result);
  CHECK_EQ(final_record(result, 0, 2, 1), record(0, 0, CLASS_NORMAL, 255), "classes: at the limit");
  set_uniform(result, 1, 3, -2, 0);
  fst_vpp_run(result);
  CHECK_EQ(final_record(result, 0, 2, 1), record(0, 0, CLASS_UNRELIABLE, 127),
           "classes: past the limit");

  /* landing: (f + 8) >> 4 keeps 7 on its own block and moves 8 to the next. The backward
   * field is (20, 0) from column 3 on, so only a forward vector landing on column 3 fails. */
  set_uniform(result, 0, 7, 0, 0);
  set_uniform(result, 1, -7, 0, 0);
  for (by = 0; by < 3; by++)
    for (bx = 3; bx < 8; bx++) set_raw(result, 1, bx, by, 20, 0, 0);
  fst_vpp_run(result);
  CHECK_EQ((final_record(result, 0, 2, 1) >> 16) & 3u, CLASS_NORMAL, "classes: 7 stays");
  set_uniform(result, 0, 8, 0, 0);
  set_uniform(result, 1, -8, 0, 0);
  for (by = 0; by < 3; by++) {
    set_raw(result, 1, 3, by, 20, 0, 0);
    set_raw(result, 1, 4, by, 20, 0, 0);
  }
  fst_vpp_run(result);
  CHECK_EQ((final_record(result, 0, 2, 1) >> 16) & 3u, CLASS_COVERED, "classes: 8 moves");
  fst_me_free(result);

  /* without BIDIR_EN every class is normal and nothing is halved */
  result = make_fields(8, 3, 0);
  set_uniform(result, 0, 16, 0, 800);
  fst_vpp_run(result);
  CHECK_EQ(final_record(result, 0, 7, 2), record(16, 0, CLASS_NORMAL, 205), "no BIDIR_EN");
  CHECK_EQ(result->unreliable, 0, "no BIDIR_EN: unreliable blocks");
  CHECK_EQ(result->confidence_sum, 24 * 205, "no BIDIR_EN: confidence sum");
  fst_me_free(result);
}

/* Pair words through the library call */
static void test_pair_words(void) {
  int k;
  clear_inputs();
  memset(plane_a, 10, sizeof plane_a);
  memset(plane_b, 10, sizeof plane_b);
  run_pair(128, 64, 96, 48, 0, 1, 0);
  CHECK_EQ(fst_model_me_pair(A_PLANE, B_PLANE, PLANE_PITCH, BSTAT, BSTAT_PITCH, 0, 0, 0, 0, 128,
                             64, 96, 48, 0, 1, 1),
           FST_OK, "pair words: pair");
  CHECK_EQ(fst_model_me_pair_word(0), 3, "pair words: bad and field valid");
  CHECK_EQ(fst_model_me_pair_word(1), 0, "pair words: unreliable");
  CHECK_EQ(fst_model_me_pair_word(2), 32 * 255, "pair words: confidence sum");
  for (k = 3; k < 16; k++) CHECK_EQ(fst_model_me_pair_word(k), 0, "pair words: zero words");
  CHECK_EQ(fst_model_me_record(1, 7, 3), record(0, 0, 0, 255), "pair words: record");
}

/* Top-level flow: four identical 64x64 frames posted, ingested and estimated through the
 * write checks. Every block is static, so every record is the zero vector, class normal,
 * confidence 255, and a pair record holds 16 x 255 = 4080 as its confidence sum. */
#define WS 0x40000000u
#define FRAME_BASE 0x20000000u
#define FRAME_STRIDE 256u
#define SLOT_BYTES 0x280000u

static unsigned int write_line(unsigned int addr, const unsigned int *line16) {
  return (unsigned int)fst_model_check_write(addr, line16, NULL);
}

static void ingest(int index) {
  static const unsigned int regions[4][2] = {
      {0x000000u, 32}, {0x200000u, 4}, {0x220000u, 4}, {0x224000u, 2}};
  unsigned int line[16];
  int region;
  int k;
  int ok = 1;
  for (region = 0; region < 4; region++)
    for (k = 0; k < (int)regions[region][1]; k++) {
      unsigned int offset = regions[region][0] + 64u * (unsigned int)k;
      if (fst_model_expected_line(index, offset, line) != FST_OK ||
          write_line(WS + (unsigned int)index * SLOT_BYTES + offset, line) != FST_OK)
        ok = 0;
    }
  CHECK(ok, "flow: ingest of frame %d", index);
}

/* Field lines of the pair that ends with frame index, then its pair record. error 1 fails the
 * first field write, error 2 stands for an earlier read error, and both leave the lines and
 * counts open. */
static void estimate_writes(int index, int bad_line, unsigned int pair_word0, int error) {
  unsigned int slot = WS + (unsigned int)index * SLOT_BYTES;
  unsigned int line[16];
  unsigned int pair[16];
  int field;
  int row;
  int k;
  for (field = 0; field < 2; field++)
    for (row = 0; row < 4; row++) {
      unsigned int addr = slot + (field ? 0x248000u : 0x228000u) + 64u * (unsigned int)row;
      unsigned int want = FST_OK;
      memset(line, 0, sizeof line);
      for (k = 0; k < 4; k++) line[k] = record(0, 0, 0, 255) | STATIC_BIT;
      if (field == 0 && row == 1 && bad_line) {
        line[2] = record(2, 0, 0, 255) | STATIC_BIT;
        want = FST_MISMATCH;
      }
      if (error == 2 || (error && !(field == 0 && row == 0))) want = FST_UNKNOWN;
      CHECK_EQ(write_line(addr, line), want, "flow: field line");
      if (error == 1 && field == 0 && row == 0) fst_model_write_error(addr);
    }
  memset(pair, 0, sizeof pair);
  pair[0] = pair_word0;
  pair[1] = error ? 99u : 0u;
  pair[2] = error ? 7u : 4080u;
  CHECK_EQ(write_line(slot + 0x268000u, pair), FST_OK, "flow: pair record");
}

static void test_flow(void) {
  unsigned int data;
  unsigned int mask;
  unsigned int seq_a;
  unsigned int seq_b;
  unsigned int phase;
  unsigned int flags;
  unsigned int size;
  unsigned int line[16];
  int index;
  int x;
  int y;
  int vx;
  int vy;
  int mode;
  int side;
  int substitute;

  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_reg_write(0x024, WS, 0xF, -1);
  fst_model_reg_write(0x080, 64u | (64u << 16), 0xF, -1);
  for (index = 0; index < 4; index++) {
    unsigned int base = FRAME_BASE + (unsigned int)index * 0x10000u;
    for (y = 0; y < 64; y++)
      for (x = 0; x < 64; x++)
        fst_model_mem_write_word(base + (unsigned int)y * FRAME_STRIDE + 4u * (unsigned int)x,
                                 (unsigned int)((x * 7 + y * 3) & 0x3FF) * 0x100401u);
    fst_model_reg_write(0x040, base, 0xF, -1);
    fst_model_reg_write(0x044, FRAME_STRIDE, 0xF, -1);
    fst_model_reg_write(0x048, 1500u * (unsigned int)index, 0xF, -1);
    fst_model_reg_write(0x050, 0, 0xF, -1);
  }

  /* a field write before B is ingested belongs to no pair */
  ingest(0);
  memset(line, 0, sizeof line);
  CHECK_EQ(write_line(WS + 0x228000u, line), FST_MISMATCH, "flow: field write of frame 0");
  ingest(1);
  ingest(2);
  ingest(3);

  estimate_writes(1, 0, PAIR_FIELD_VALID, 0);
  estimate_writes(2, 1, PAIR_FIELD_VALID, 0);
  estimate_writes(3, 0, PAIR_FIELD_VALID | PAIR_BAD, 1);

  /* frame 0 ends no pair */
  memset(line, 0, sizeof line);
  CHECK_EQ(write_line(WS + 0x268000u, line), FST_MISMATCH, "flow: pair record of frame 0");

  /* traffic: 3 pairs of 2 x 32 x 64 window bytes, and 4 x 2688 + 3 x 576 written */
  fst_model_settle();
  fst_model_reg_read(0x158, &data, &mask);
  CHECK(data == 3u * 4096u && mask == 0xFFFFFFFFu, "flow: RD_BYTES_SWIN %u mask %08x", data,
        mask);
  fst_model_reg_read(0x160, &data, &mask);
  CHECK(data == 4u * 2688u + 3u * 576u && mask == 0xFFFFFFFFu, "flow: WR_BYTES %u mask %08x",
        data, mask);
  /* B's statistics row on each of 4 block rows, and A's two field rows where pair 1 and 2
   * give a valid previous field: 4 x 64 + 2 x 4 x (64 + 2 x 64) */
  fst_model_reg_read(0x15C, &data, &mask);
  CHECK(data == 1792u && mask == 0xFFFFFFFFu, "flow: RD_BYTES_FIELD %u mask %08x", data, mask);
  fst_model_reg_read(0x164, &data, &mask);
  CHECK_EQ(mask, 0, "flow: RD_BYTES_PLAN mask");

  /* the second output frame shows pair (0, 1) at one half, planned from its fields */
  fst_model_strict_timing(1);
  fst_model_reg_write(0x008, 1, 0xF, -1);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK(seq_a == 0 && seq_b == 1 && phase == 0x8000u && (flags & 0x0Fu) == 0,
        "flow: output 1 shows %u-%u at %u with flags %02x", seq_a, seq_b, phase, flags);
  CHECK(fst_model_out_block(1, 2, 2, &vx, &vy, &mode, &side, &substitute) == FST_OK && vx == 0 &&
            vy == 0 && mode == 1,
        "flow: output 1 block (2, 2)");
}

/* Top-level flow with a pan: the write checks must follow the library call on the same
 * memory image, which needs the slot of each frame, the previous records as written and the
 * settings of B. Frames 128x64 move 6 pixels right per frame over a hashed texture. */
static unsigned int texture(int x, int y) {
  unsigned int h = (unsigned int)(x * 374761393 + y * 668265263);
  h = (h ^ (h >> 13)) * 1274126177u;
  return ((h >> 8) & 0x3FFu) * 0x100401u;
}

static void test_flow_pan(void) {
  static const unsigned int regions[4][2] = {
      {0x000000u, 32}, {0x200000u, 4}, {0x220000u, 4}, {0x224000u, 2}};
  unsigned int line[16];
  int index;
  int region;
  int k;
  int x;
  int y;

  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_reg_write(0x024, WS, 0xF, -1);
  fst_model_reg_write(0x080, 128u | (64u << 16), 0xF, -1);
  fst_model_reg_write(0x088, 40u | (20u << 16), 0xF, -1);
  fst_model_reg_write(0x08C, 100u, 0xF, -1);
  for (index = 0; index < 4; index++) {
    unsigned int base = FRAME_BASE + (unsigned int)index * 0x10000u;
    for (y = 0; y < 64; y++)
      for (x = 0; x < 128; x++)
        fst_model_mem_write_word(base + (unsigned int)y * 512u + 4u * (unsigned int)x,
                                 texture(x / 3 - 2 * index, y / 3));
    fst_model_reg_write(0x040, base, 0xF, -1);
    fst_model_reg_write(0x044, 512u, 0xF, -1);
    fst_model_reg_write(0x048, 1500u * (unsigned int)index, 0xF, -1);
    fst_model_reg_write(0x050, 0, 0xF, -1);
  }

  for (index = 0; index < 4; index++) {
    unsigned int slot = WS + (unsigned int)index * SLOT_BYTES;
    int ok = 1;
    for (region = 0; region < 4; region++)
      for (k = 0; k < (int)regions[region][1]; k++) {
        unsigned int offset = regions[region][0] + 64u * (unsigned int)k;
        if (fst_model_expected_line(index, offset, line) != FST_OK) ok = 0;
        fst_model_mem_write_line(slot + offset, line);
        if (write_line(slot + offset, line) != FST_OK) ok = 0;
      }
    CHECK(ok, "flow pan: ingest of frame %d", index);
    if (index == 0) continue;

    /* the library call on the same image gives the lines the block must write */
    {
      unsigned int before = slot - SLOT_BYTES;
      int field;
      int row;
      int moving = 0;
      ok = fst_model_me_pair(before, slot, 64, slot + 0x200000u, 64, index > 1,
                             before + 0x228000u, before + 0x248000u, 64, 128, 64, 40, 20, 100, 1,
                             0) == FST_OK;
      for (field = 0; field < 2; field++)
        for (row = 0; row < 4; row++) {
          memset(line, 0, sizeof line);
          for (k = 0; k < 8; k++) {
            line[k] = fst_model_me_record(field, k, row);
            if (line[k] & 0xFFFFu) moving++;
          }
          if (write_line(slot + (field ? 0x248000u : 0x228000u) + 64u * (unsigned int)row,
                         line) != FST_OK)
            ok = 0;
        }
      memset(line, 0, sizeof line);
      for (k = 0; k < 16; k++) line[k] = fst_model_me_pair_word(k);
      if (write_line(slot + 0x268000u, line) != FST_OK) ok = 0;
      CHECK(ok && moving > 0, "flow pan: pair %d (%d moving records), %s", index, moving,
            fst_model_last_error());
    }
  }
}

/* Estimation read errors: a window read of pair 1 makes it bad, while a static-map read on
 * ID 7 is the planner's and leaves pair 2 good */
static void test_flow_errors(void) {
  unsigned int seq_a;
  unsigned int seq_b;
  unsigned int phase;
  unsigned int flags;
  unsigned int size;
  int index;
  int x;
  int y;

  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_reg_write(0x024, WS, 0xF, -1);
  fst_model_reg_write(0x080, 64u | (64u << 16), 0xF, -1);
  for (index = 0; index < 3; index++) {
    unsigned int base = FRAME_BASE + (unsigned int)index * 0x10000u;
    for (y = 0; y < 64; y++)
      for (x = 0; x < 64; x++)
        fst_model_mem_write_word(base + (unsigned int)y * FRAME_STRIDE + 4u * (unsigned int)x,
                                 (unsigned int)((x * 5 + y * 9) & 0x3FF) * 0x100401u);
    fst_model_reg_write(0x040, base, 0xF, -1);
    fst_model_reg_write(0x044, FRAME_STRIDE, 0xF, -1);
    fst_model_reg_write(0x048, 1500u * (unsigned int)index, 0xF, -1);
    fst_model_reg_write(0x050, 0, 0xF, -1);
    ingest(index);
  }

  fst_model_read_error(6, WS + SLOT_BYTES + 0x40u, 0, -1);
  estimate_writes(1, 0, PAIR_FIELD_VALID | PAIR_BAD, 2);
  fst_model_read_error(7, WS + 2u * SLOT_BYTES + 0x220000u, 0, -1);
  estimate_writes(2, 0, PAIR_FIELD_VALID, 0);

  /* pair (0, 1) is shown bad with zero vectors, pair (1, 2) with its fields */
  fst_model_strict_timing(1);
  fst_model_reg_write(0x008, 1, 0xF, -1);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK(seq_b == 1 && (flags & 0x0Fu) == 0x0Cu, "flow errors: output 1 flags %02x", flags);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
  CHECK(seq_b == 2 && (flags & 0x0Fu) == 0, "flow errors: output 3 shows %u-%u, flags %02x",
        seq_a, seq_b, flags);
}

int main(void) {
  fst_model_init(1, 1, 1, 3840, 2160);
  test_integer_shift();
  test_half_pixel();
  test_ties();
  test_flat();
  test_static();
  test_update();
  test_budget();
  test_edges();
  test_ranges();
  test_median();
  test_classes();
  test_pair_words();
  test_flow();
  test_flow_pan();
  test_flow_errors();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
