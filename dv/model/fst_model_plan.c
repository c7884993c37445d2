/* Forestay-FRC reference model, projection planner */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fst_model_int.h"

#define TILE_PIXELS 64
#define ROWS_PER_TILE_COLUMN 17

/* Last plan built through the library calls, and the settings for the next one */
static fst_plan_t *last_plan;
static int api_fade = FADE_FULL;
static int api_skip_static;

static void *allocate(size_t count, size_t size) {
  void *memory = calloc(count ? count : 1, size);
  if (!memory) {
    fprintf(stderr, "fst_model: out of memory\n");
    exit(1);
  }
  return memory;
}

static int clamp(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

static int magnitude(int value) { return value < 0 ? -value : value; }

/* Field record fields */
static int record_vx(uint32_t record) { return (int)(int8_t)(record & 0xFFu); }
static int record_vy(uint32_t record) { return (int)(int8_t)((record >> 8) & 0xFFu); }
static int record_class(uint32_t record) { return (int)((record >> 16) & 3u); }
static int record_confidence(uint32_t record) { return (int)(record >> 24); }
static int record_static(uint32_t record) { return (record & RECORD_STATIC) != 0; }

/* r(alpha, v), arithmetic shift so negative products round down */
static int project(uint32_t alpha, int v) {
  return (int)(((int64_t)alpha * v + 32768) >> 16);
}

void fst_plan_free(fst_plan_t *plan) {
  if (!plan) return;
  free(plan->block);
  free(plan->substitute);
  free(plan->copy);
  free(plan->charge);
  free(plan);
}

static fst_plan_t *plan_alloc(int width, int height, uint32_t alpha, int fade, int policy,
                              int cmf_en) {
  fst_plan_t *plan = allocate(1, sizeof *plan);
  uint32_t level = (uint32_t)clamp(fade, 0, FADE_FULL);
  plan->width = width;
  plan->height = height;
  plan->cols = width / 16;
  plan->rows = (height + 15) / 16;
  plan->alpha = alpha & 0xFFFFu;
  plan->fade = (int)level;
  plan->weight_a = (plan->alpha * level + 128u) >> 8;
  plan->weight_b = ((65536u - plan->alpha) * level + 128u) >> 8;
  plan->policy = policy;
  plan->cmf_en = cmf_en;
  plan->block = allocate((size_t)plan->cols * plan->rows, sizeof *plan->block);
  plan->substitute = allocate((size_t)plan->cols * plan->rows, 1);
  plan->copy = allocate((size_t)plan->cols * plan->rows, 1);
  plan->charge = allocate(2 * (size_t)plan->rows, sizeof *plan->charge);
  return plan;
}

/* Tile rows charged so far in one block row, per side and tile column */
typedef struct {
  int *lo;
  int *hi;
  uint32_t total;
} charge_side_t;

/* Rows and tile columns one block needs on one side for displacement (dx, dy) */
typedef struct {
  int top;
  int bottom;
  int first_tile;
  int last_tile;
} need_t;

static need_t block_need(const fst_plan_t *plan, int bx, int by, int dx, int dy) {
  need_t need;
  int first_line = 16 * by;
  int last_line = 16 * by + 15 < plan->height - 1 ? 16 * by + 15 : plan->height - 1;
  int left = (16 * (16 * bx) + dx) >> 4;
  int right = ((16 * (16 * bx + 15) + dx) >> 4) + ((dx & 15) ? 1 : 0);

  need.top = clamp((16 * first_line + dy) >> 4, 0, plan->height - 1);
  need.bottom = ((16 * last_line + dy) >> 4) + ((dy & 15) ? 1 : 0);
  need.bottom = clamp(need.bottom, 0, plan->height - 1);
  need.first_tile = clamp(left, 0, plan->width - 1) / TILE_PIXELS;
  need.last_tile = clamp(right, 0, plan->width - 1) / TILE_PIXELS;
  return need;
}

static uint32_t need_charge(const charge_side_t *side, const need_t *need) {
  uint32_t charge = 0;
  int c;
  for (c = need->first_tile; c <= need->last_tile; c++) {
    if (side->lo[c] < 0) {
      charge += (uint32_t)(need->bottom - need->top + 1);
    } else {
      int lo = need->top < side->lo[c] ? need->top : side->lo[c];
      int hi = need->bottom > side->hi[c] ? need->bottom : side->hi[c];
      charge += (uint32_t)((hi - lo) - (side->hi[c] - side->lo[c]));
    }
  }
  return charge;
}

static void need_take(charge_side_t *side, const need_t *need, uint32_t charge) {
  int c;
  for (c = need->first_tile; c <= need->last_tile; c++) {
    if (side->lo[c] < 0) {
      side->lo[c] = need->top;
      side->hi[c] = need->bottom;
    } else {
      if (need->top < side->lo[c]) side->lo[c] = need->top;
      if (need->bottom > side->hi[c]) side->hi[c] = need->bottom;
    }
  }
  side->total += charge;
}

/* Charges vector (vx, vy) to block (bx, by) if both sides stay within the cap. The zero
 * vector is always accepted, even past the cap. */
static int try_charge(const fst_plan_t *plan, charge_side_t *sides, int bx, int by, int vx, int vy,
                      uint32_t cap) {
  int always = vx == 0 && vy == 0;
  need_t need_a = block_need(plan, bx, by, -fst_disp_weighted(vx, plan->weight_a),
                             -fst_disp_weighted(vy, plan->weight_a));
  need_t need_b = block_need(plan, bx, by, fst_disp_weighted(vx, plan->weight_b),
                             fst_disp_weighted(vy, plan->weight_b));
  uint32_t charge_a = need_charge(&sides[0], &need_a);
  uint32_t charge_b = need_charge(&sides[1], &need_b);
  if (!always && (sides[0].total + charge_a > cap || sides[1].total + charge_b > cap)) return 0;
  need_take(&sides[0], &need_a, charge_a);
  need_take(&sides[1], &need_b, charge_b);
  return 1;
}

/* Tile cap, row by row and left to right */
static void tile_cap(fst_plan_t *plan) {
  charge_side_t sides[2];
  int tile_cols = (plan->width + TILE_PIXELS - 1) / TILE_PIXELS;
  uint32_t cap = 2u * ROWS_PER_TILE_COLUMN * (uint32_t)tile_cols;
  int side;
  int bx;
  int by;

  for (side = 0; side < 2; side++) {
    sides[side].lo = allocate((size_t)tile_cols, sizeof(int));
    sides[side].hi = allocate((size_t)tile_cols, sizeof(int));
  }
  for (by = 0; by < plan->rows; by++) {
    for (side = 0; side < 2; side++) {
      int c;
      for (c = 0; c < tile_cols; c++) sides[side].lo[c] = sides[side].hi[c] = -1;
      sides[side].total = 0;
    }
    for (bx = 0; bx < plan->cols; bx++) {
      fst_block_plan_t *block = &plan->block[by * plan->cols + bx];
      const fst_block_plan_t *left = bx > 0 ? block - 1 : NULL;
      if (try_charge(plan, sides, bx, by, block->vx, block->vy, cap)) continue;
      if (left && try_charge(plan, sides, bx, by, left->vx, left->vy, cap)) {
        block->vx = left->vx;
        block->vy = left->vy;
        plan->substitute[by * plan->cols + bx] = FST_SUBST_LEFT;
        continue;
      }
      try_charge(plan, sides, bx, by, 0, 0, cap);
      block->vx = 0;
      block->vy = 0;
      plan->substitute[by * plan->cols + bx] = FST_SUBST_ZERO;
    }
    plan->charge[2 * by] = sides[0].total;
    plan->charge[2 * by + 1] = sides[1].total;
  }
  for (side = 0; side < 2; side++) {
    free(sides[side].lo);
    free(sides[side].hi);
  }
}

/* Blocks copied from A: static at their own position in the field used, zero final vector */
static void static_copies(fst_plan_t *plan, const uint32_t *field, size_t pitch_words) {
  int bx;
  int by;
  for (by = 0; by < plan->rows; by++)
    for (bx = 0; bx < plan->cols; bx++) {
      const fst_block_plan_t *block = &plan->block[by * plan->cols + bx];
      uint32_t record = field[(size_t)by * pitch_words + (size_t)bx];
      if (record_static(record) && block->vx == 0 && block->vy == 0)
        plan->copy[by * plan->cols + bx] = 1;
    }
}

fst_plan_t *fst_plan_build(const uint32_t *forward, const uint32_t *backward, size_t pitch_words,
                           int width, int height, uint32_t alpha, int fade, int policy,
                           int threshold, int skip_static, int bidir_en, int cmf_en) {
  fst_plan_t *plan = plan_alloc(width, height, alpha, fade, policy, cmf_en);
  int count = plan->cols * plan->rows;
  int use_backward = bidir_en && backward && plan->alpha >= 0x8000u;
  const uint32_t *field = use_backward ? backward : forward;
  uint32_t scale = use_backward ? 65536u - plan->alpha : plan->alpha;
  int sign = use_backward ? -1 : 1;
  int *winner;
  int bx;
  int by;
  int k;

  /* linear blend and repeat use zero vectors */
  if (policy == MODE_BLEND || policy == MODE_REPEAT || !field) {
    for (k = 0; k < count; k++) fst_block_choice(MODE_BLEND, CLASS_NORMAL, 0, 0, &plan->block[k]);
    tile_cap(plan);
    if (skip_static && field && policy == MODE_BLEND) static_copies(plan, field, pitch_words);
    return plan;
  }

  /* projection onto the output grid, the stored vector gives the landing point */
  winner = allocate((size_t)count, sizeof(int));
  for (k = 0; k < count; k++) winner[k] = -1;
  for (by = 0; by < plan->rows; by++)
    for (bx = 0; bx < plan->cols; bx++) {
      uint32_t record = field[(size_t)by * pitch_words + (size_t)bx];
      int x = 16 * bx + 8 + project(scale, record_vx(record));
      int y = 16 * by + 8 + project(scale, record_vy(record));
      int target;
      if (x < 0 || y < 0 || (x >> 4) >= plan->cols || (y >> 4) >= plan->rows) continue;
      target = (y >> 4) * plan->cols + (x >> 4);
      if (winner[target] >= 0) {
        uint32_t best = field[(size_t)(winner[target] / plan->cols) * pitch_words +
                              (size_t)(winner[target] % plan->cols)];
        int size = magnitude(record_vx(record)) + magnitude(record_vy(record));
        int best_size = magnitude(record_vx(best)) + magnitude(record_vy(best));
        if (record_confidence(record) < record_confidence(best)) continue;
        if (record_confidence(record) == record_confidence(best) && size >= best_size) continue;
      }
      winner[target] = by * plan->cols + bx;
    }

  /* vector, mode and side; a hole takes the block at its own position */
  for (k = 0; k < count; k++) {
    int source = winner[k] >= 0 ? winner[k] : k;
    uint32_t record =
        field[(size_t)(source / plan->cols) * pitch_words + (size_t)(source % plan->cols)];
    int block_class = bidir_en ? record_class(record) : CLASS_NORMAL;
    fst_block_choice(policy, block_class, record_confidence(record), threshold, &plan->block[k]);
    plan->block[k].vx = sign * record_vx(record);
    plan->block[k].vy = sign * record_vy(record);
  }
  free(winner);

  tile_cap(plan);
  if (skip_static) static_copies(plan, field, pitch_words);
  return plan;
}

fst_plan_t *fst_plan_build_memory(uint32_t slot_base, int width, int height, uint32_t alpha,
                                  int fade, int policy, int threshold, int skip_static,
                                  int bidir_en, int cmf_en) {
  int cols = width / 16;
  int rows = (height + 15) / 16;
  size_t pitch_words = (size_t)((4u * (uint32_t)cols + 63u) & ~63u) / 4u;
  uint32_t *forward = allocate(pitch_words * (size_t)rows, sizeof(uint32_t));
  uint32_t *backward = allocate(pitch_words * (size_t)rows, sizeof(uint32_t));
  fst_plan_t *plan;
  size_t k;

  for (k = 0; k < pitch_words * (size_t)rows; k++) {
    forward[k] = fst_mem_word(slot_base + WS_FWD_OFS + 4u * (uint32_t)k);
    backward[k] = fst_mem_word(slot_base + WS_BWD_OFS + 4u * (uint32_t)k);
  }
  plan = fst_plan_build(forward, backward, pitch_words, width, height, alpha, fade, policy,
                        threshold, skip_static, bidir_en, cmf_en);
  free(forward);
  free(backward);
  return plan;
}

/* Plan of an output frame that shows a pair with a good field set. Policy 6 is planned too,
 * because its static blocks are copies under POWER_CTRL bit 1. */
void fst_plan_out_start(fst_out_rec_t *rec) {
  int policy = (int)(rec->mode_ctrl & 7u);
  const fst_frame_t *frame_b = &fst_m.frames[rec->b];
  rec->plan = NULL;
  if (rec->flags & (OFLAG_LONE | OFLAG_NO_FIELD)) return;
  if (rec->copy != FST_COPY_NONE || policy == MODE_REPEAT) return;
  if (policy == MODE_BLEND && !(rec->power_ctrl & POWER_SKIP_STATIC)) return;
  rec->plan = fst_plan_build_memory(
      frame_b->field_base, (int)rec->width, (int)rec->height, rec->phase, rec->fade, policy,
      (int)((rec->mode_ctrl >> 8) & 0xFFu), (rec->power_ctrl & POWER_SKIP_STATIC) != 0,
      fst_m.bidir_en, fst_m.cmf_en);
}

/* Pixel source: an output record through the tile cache, or two frame arrays */
typedef struct {
  const fst_out_rec_t *rec;
  const unsigned int *frame[2];
  int width;
  int height;
  int undefined;
} fetch_t;

static uint32_t fetch(fetch_t *from, int side, int x, int y) {
  x = clamp(x, 0, from->width - 1);
  y = clamp(y, 0, from->height - 1);
  if (from->rec)
    return fst_out_source(from->rec, side ? from->rec->b : from->rec->a, x, y, &from->undefined);
  return from->frame[side][(size_t)y * from->width + x];
}

static uint32_t channel(uint32_t pix, int c) { return (pix >> (10 * c)) & 0x3FFu; }

static uint32_t bilinear(fetch_t *from, int side, int sx, int sy) {
  int x0 = sx >> 4;
  int y0 = sy >> 4;
  uint32_t fx = (uint32_t)sx & 15u;
  uint32_t fy = (uint32_t)sy & 15u;
  uint32_t p00 = fetch(from, side, x0, y0);
  uint32_t p10 = fetch(from, side, x0 + 1, y0);
  uint32_t p01 = fetch(from, side, x0, y0 + 1);
  uint32_t p11 = fetch(from, side, x0 + 1, y0 + 1);
  uint32_t out = 0;
  int c;
  for (c = 0; c < 3; c++)
    out |= ((channel(p00, c) * (16u - fx) * (16u - fy) + channel(p10, c) * fx * (16u - fy) +
             channel(p01, c) * (16u - fx) * fy + channel(p11, c) * fx * fy + 128u) >>
            8)
           << (10 * c);
  return out;
}

static uint32_t vector_value(const fst_plan_t *plan, fetch_t *from, const fst_block_plan_t *vector,
                             int mode, int side, int x, int y) {
  int w = (int)((plan->alpha + 128u) >> 8);
  uint32_t a = bilinear(from, 0, 16 * x - fst_disp_weighted(vector->vx, plan->weight_a),
                        16 * y - fst_disp_weighted(vector->vy, plan->weight_a));
  uint32_t b = bilinear(from, 1, 16 * x + fst_disp_weighted(vector->vx, plan->weight_b),
                        16 * y + fst_disp_weighted(vector->vy, plan->weight_b));
  uint32_t a0 = 0;
  uint32_t b0 = 0;
  if (side == FST_SIDE_A) return a;
  if (side == FST_SIDE_B) return b;
  if (mode != MODE_AVERAGE) {
    a0 = fetch(from, 0, x, y);
    b0 = fetch(from, 1, x, y);
  }
  return fst_model_mode_pixel(mode, a, b, a0, b0, w);
}

/* Own value blended with the neighbours' vectors near block edges */
static uint32_t plan_pixel(const fst_plan_t *plan, fetch_t *from, int x, int y) {
  static const int zone_weight[16] = {3, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 3};
  int bx = x / 16;
  int by = y / 16;
  int ix = x % 16;
  int iy = y % 16;
  int nbx = ix < 8 ? bx - 1 : bx + 1;
  int nby = iy < 8 ? by - 1 : by + 1;
  const fst_block_plan_t *own = &plan->block[by * plan->cols + bx];
  int mode = fst_block_mode_weighted(own, plan->weight_a, plan->weight_b, plan->cmf_en);
  uint32_t own_value;
  uint32_t horiz;
  uint32_t vert;
  int nh = 0;
  int nv = 0;

  if (plan->policy == MODE_REPEAT) return fetch(from, plan->alpha < 0x8000u ? 0 : 1, x, y);
  if (plan->copy[by * plan->cols + bx]) return fetch(from, 0, x, y);
  own_value = vector_value(plan, from, own, mode, own->side, x, y);
  horiz = own_value;
  vert = own_value;

  if (zone_weight[ix] && nbx >= 0 && nbx < plan->cols) {
    nh = zone_weight[ix];
    horiz = vector_value(plan, from, &plan->block[by * plan->cols + nbx], mode, own->side, x, y);
  }
  if (zone_weight[iy] && nby >= 0 && nby < plan->rows) {
    nv = zone_weight[iy];
    vert = vector_value(plan, from, &plan->block[nby * plan->cols + bx], mode, own->side, x, y);
  }
  return fst_model_overlap(own_value, horiz, nh, vert, nv);
}

uint32_t fst_plan_out_pixel(const fst_out_rec_t *rec, int x, int y, int *undefined) {
  fetch_t from;
  uint32_t pix;
  memset(&from, 0, sizeof from);
  from.rec = rec;
  from.width = (int)rec->width;
  from.height = (int)rec->height;
  pix = plan_pixel(rec->plan, &from, x, y);
  if (from.undefined) *undefined = 1;
  return pix;
}

/* Library calls */

void fst_model_pair_field(int index, unsigned int slot_base, unsigned int pair_flags) {
  if (index < 0 || index >= fst_m.frame_count) return;
  fst_m.frames[index].pair_flags = pair_flags & (PAIR_BAD | PAIR_FIELD_VALID);
  fst_m.frames[index].field_base = slot_base;
}

static int plan_args_ok(int width, int height, int policy) {
  return width >= 16 && width % 16 == 0 && height >= 1 && policy >= 0 && policy <= 7;
}

void fst_model_plan_options(int fade, int skip_static) {
  api_fade = clamp(fade, 0, FADE_FULL);
  api_skip_static = skip_static != 0;
}

int fst_model_plan_fields(const unsigned int *forward, const unsigned int *backward,
                          int pitch_words, int width, int height, unsigned int alpha, int policy,
                          int threshold, int bidir_en, int cmf_en) {
  fst_plan_free(last_plan);
  last_plan = NULL;
  if (!plan_args_ok(width, height, policy) || pitch_words < width / 16) return FST_UNKNOWN;
  last_plan = fst_plan_build(forward, backward, (size_t)pitch_words, width, height, alpha,
                             api_fade, policy, threshold, api_skip_static, bidir_en != 0,
                             cmf_en != 0);
  return FST_OK;
}

int fst_model_plan_memory(unsigned int slot_base, int width, int height, unsigned int alpha,
                          int policy, int threshold, int bidir_en, int cmf_en) {
  fst_plan_free(last_plan);
  last_plan = NULL;
  if (!plan_args_ok(width, height, policy)) return FST_UNKNOWN;
  last_plan = fst_plan_build_memory(slot_base, width, height, alpha, api_fade, policy, threshold,
                                    api_skip_static, bidir_en != 0, cmf_en != 0);
  return FST_OK;
}

static int block_query(const fst_plan_t *plan, int bx, int by, int *vx, int *vy, int *mode,
                       int *side, int *substitute) {
  const fst_block_plan_t *block;
  if (!plan || bx < 0 || by < 0 || bx >= plan->cols || by >= plan->rows) return FST_UNKNOWN;
  block = &plan->block[by * plan->cols + bx];
  *vx = block->vx;
  *vy = block->vy;
  *mode = fst_block_mode_weighted(block, plan->weight_a, plan->weight_b, plan->cmf_en);
  *side = block->side;
  *substitute = plan->substitute[by * plan->cols + bx];
  return FST_OK;
}

int fst_model_plan_block(int bx, int by, int *vx, int *vy, int *mode, int *side,
                         int *substitute) {
  return block_query(last_plan, bx, by, vx, vy, mode, side, substitute);
}

int fst_model_plan_row_charge(int by, int side) {
  if (!last_plan || by < 0 || by >= last_plan->rows || side < 0 || side > 1) return -1;
  return (int)last_plan->charge[2 * by + side];
}

unsigned int fst_model_plan_pixel(const unsigned int *frame_a, const unsigned int *frame_b, int x,
                                  int y) {
  fetch_t from;
  memset(&from, 0, sizeof from);
  if (!last_plan) return 0;
  from.frame[0] = frame_a;
  from.frame[1] = frame_b;
  from.width = last_plan->width;
  from.height = last_plan->height;
  return plan_pixel(last_plan, &from, clamp(x, 0, from.width - 1), clamp(y, 0, from.height - 1));
}

int fst_model_out_block(unsigned int number, int bx, int by, int *vx, int *vy, int *mode,
                        int *side, int *substitute) {
  const fst_out_rec_t *rec = fst_out_rec(number);
  if (!rec || (rec->flags & OFLAG_LONE) || rec->copy != FST_COPY_NONE ||
      (rec->mode_ctrl & 7u) == MODE_REPEAT)
    return FST_UNKNOWN;
  if (rec->plan) return block_query(rec->plan, bx, by, vx, vy, mode, side, substitute);
  if (bx < 0 || by < 0 || (uint32_t)bx >= rec->width / 16u ||
      (uint32_t)by >= (rec->height + 15u) / 16u)
    return FST_UNKNOWN;
  *vx = 0;
  *vy = 0;
  *mode = MODE_AVERAGE;
  *side = FST_SIDE_BOTH;
  *substitute = FST_SUBST_NONE;
  return FST_OK;
}

int fst_model_plan_block_copy(int bx, int by) {
  if (!last_plan || bx < 0 || by < 0 || bx >= last_plan->cols || by >= last_plan->rows) return -1;
  return last_plan->copy[by * last_plan->cols + bx];
}

int fst_model_out_block_copy(unsigned int number, int bx, int by) {
  const fst_out_rec_t *rec = fst_out_rec(number);
  if (!rec || bx < 0 || by < 0 || (uint32_t)bx >= rec->width / 16u ||
      (uint32_t)by >= (rec->height + 15u) / 16u)
    return -1;
  if ((rec->flags & OFLAG_LONE) || rec->copy != FST_COPY_NONE ||
      (rec->mode_ctrl & 7u) == MODE_REPEAT)
    return 1;
  if (!rec->plan) return 0;
  return rec->plan->copy[by * rec->plan->cols + bx];
}
