/* Forestay-FRC reference model, motion estimator */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fst_model_int.h"

#define BLOCK 8
#define NUM_PREDICTORS 7
#define NUM_DIRECTIONS 8
#define STEP_CANDIDATES 24
#define MIN_CANDIDATES 15
#define CAP_PER_BLOCK 48
#define MAX_RANGE_X 96
#define MAX_RANGE_Y 48

typedef struct {
  int x;
  int y;
} offset_t;

static const offset_t direction[NUM_DIRECTIONS] = {{-1, -1}, {0, -1}, {1, -1}, {-1, 0},
                                                   {1, 0},   {-1, 1}, {0, 1},  {1, 1}};

static const offset_t update[8] = {{1, 0},  {0, 1},   {-1, 0}, {0, -1},
                                   {2, 1}, {-2, -1}, {1, -2}, {-1, 2}};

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

/* Arithmetic shift right by one, written out so it does not depend on the compiler */
static int half_down(int value) { return value >= 0 ? value / 2 : -((1 - value) / 2); }

static int magnitude(int value) { return value < 0 ? -value : value; }

/* One field's search state */
typedef struct {
  const fst_me_input_t *input;
  const uint8_t *source;
  const uint8_t *reference;
  int field;
  int plane_w;
  int plane_h;
  int range_x;
  int range_y;
  int half_x;
  int half_y;
  int main_count;
  fst_me_result_t *result;

  /* current block */
  int bx;
  int by;
  offset_t best;
  int best_sad;
  uint32_t used;
} search_t;

static int sample(const search_t *search, const uint8_t *plane, int u, int v) {
  u = clamp(u, 0, search->plane_w - 1);
  v = clamp(v, 0, search->plane_h - 1);
  return plane[(size_t)v * search->input->plane_pitch + (size_t)u];
}

static offset_t clamp_h(const search_t *search, offset_t offset) {
  offset.x = clamp(offset.x, -search->half_x, search->half_x);
  offset.y = clamp(offset.y, -search->half_y, search->half_y);
  return offset;
}

static offset_t clamp_f(const search_t *search, offset_t vector) {
  vector.x = clamp(vector.x, -search->range_x, search->range_x);
  vector.y = clamp(vector.y, -search->range_y, search->range_y);
  return vector;
}

/* Plane offset of a full-resolution vector */
static offset_t to_offset(const search_t *search, int vx, int vy) {
  offset_t offset;
  offset.x = half_down(vx);
  offset.y = half_down(vy);
  return clamp_h(search, offset);
}

static int sad_half(const search_t *search, offset_t h) {
  int sum = 0;
  int i;
  int j;
  for (j = 0; j < BLOCK; j++) {
    for (i = 0; i < BLOCK; i++) {
      int u = BLOCK * search->bx + i;
      int v = BLOCK * search->by + j;
      sum += magnitude(sample(search, search->source, u, v) -
                       sample(search, search->reference, u + h.x, v + h.y));
    }
  }
  return sum;
}

/* Cost at full resolution with bilinear half samples of the reference plane */
static int sad_full(const search_t *search, offset_t vector) {
  int qx = half_down(vector.x);
  int qy = half_down(vector.y);
  int ox = vector.x - 2 * qx;
  int oy = vector.y - 2 * qy;
  int sum = 0;
  int i;
  int j;
  for (j = 0; j < BLOCK; j++) {
    for (i = 0; i < BLOCK; i++) {
      int u = BLOCK * search->bx + i;
      int v = BLOCK * search->by + j;
      int p00 = sample(search, search->reference, u + qx, v + qy);
      int p10 = sample(search, search->reference, u + qx + 1, v + qy);
      int p01 = sample(search, search->reference, u + qx, v + qy + 1);
      int p11 = sample(search, search->reference, u + qx + 1, v + qy + 1);
      int value;
      if (ox && oy)
        value = (p00 + p10 + p01 + p11 + 2) >> 2;
      else if (ox)
        value = (p00 + p10 + 1) >> 1;
      else if (oy)
        value = (p00 + p01 + 1) >> 1;
      else
        value = p00;
      sum += magnitude(sample(search, search->source, u, v) - value);
    }
  }
  return sum;
}

/* Strictly smaller replaces, so the earliest of equal costs stays */
static void try_offset(search_t *search, offset_t h, int first) {
  int sad = sad_half(search, h);
  search->used++;
  if (first || sad < search->best_sad) {
    search->best = h;
    search->best_sad = sad;
  }
}

static const fst_me_vec_t *raw_at(const search_t *search, int bx, int by) {
  if (bx < 0 || by < 0 || bx >= search->result->cols || by >= search->result->rows) return NULL;
  return &search->result->raw[search->field][by * search->result->cols + bx];
}

/* Predictor offset from a neighbour's raw vector, zero outside the grid */
static offset_t neighbour_offset(const search_t *search, int bx, int by) {
  const fst_me_vec_t *raw = raw_at(search, bx, by);
  offset_t zero = {0, 0};
  return raw ? to_offset(search, raw->vx, raw->vy) : zero;
}

static int threshold(const search_t *search) {
  static const offset_t neighbours[4] = {{-1, 0}, {-1, -1}, {0, -1}, {1, -1}};
  int smallest = -1;
  int k;
  for (k = 0; k < 4; k++) {
    const fst_me_vec_t *raw = raw_at(search, search->bx + neighbours[k].x,
                                     search->by + neighbours[k].y);
    if (raw && (smallest < 0 || raw->sad < smallest)) smallest = raw->sad;
  }
  return smallest > search->input->me_thresh ? smallest : search->input->me_thresh;
}

static void search_block(search_t *search, fst_me_vec_t *out) {
  const fst_me_input_t *input = search->input;
  int cols = search->result->cols;
  int bx = search->bx;
  int by = search->by;
  uint32_t cap = CAP_PER_BLOCK * (uint32_t)cols;
  uint32_t after = MIN_CANDIDATES * (uint32_t)(cols - 1 - bx);
  uint32_t before = search->used;
  int main_ok = before + NUM_PREDICTORS + search->main_count + STEP_CANDIDATES + NUM_DIRECTIONS +
                    after <=
                cap;
  int step_ok = before + NUM_PREDICTORS + STEP_CANDIDATES + NUM_DIRECTIONS + after <= cap;
  int limit = threshold(search);
  offset_t zero = {0, 0};
  offset_t candidate;
  offset_t base;
  offset_t vector;
  offset_t best_vector;
  int best_sad;
  int size;
  int d;

  /* predictors */
  try_offset(search, zero, 1);
  candidate = zero;
  if (input->prev[search->field]) {
    uint32_t record = input->prev[search->field][(size_t)by * input->prev_pitch + (size_t)bx];
    candidate = to_offset(search, (int8_t)(record & 0xFFu), (int8_t)((record >> 8) & 0xFFu));
  }
  try_offset(search, candidate, 0);
  try_offset(search, neighbour_offset(search, bx - 1, by), 0);
  try_offset(search, neighbour_offset(search, bx, by - 1), 0);
  try_offset(search, neighbour_offset(search, bx + 1, by - 1), 0);
  try_offset(search, neighbour_offset(search, bx - 1, by - 1), 0);
  base = bx > 0 ? neighbour_offset(search, bx - 1, by)
                : by > 0 ? neighbour_offset(search, bx, by - 1) : zero;
  candidate.x = base.x + update[(bx + 2 * by) % 8].x;
  candidate.y = base.y + update[(bx + 2 * by) % 8].y;
  try_offset(search, clamp_h(search, candidate), 0);

  /* main path and step search */
  out->path = FST_PATH_PREDICTORS;
  if (search->best_sad > 2 * limit && main_ok) {
    int i;
    int j;
    for (j = -(search->half_y >> 3); j <= search->half_y >> 3; j++) {
      for (i = -(search->half_x >> 3); i <= search->half_x >> 3; i++) {
        candidate.x = 8 * i;
        candidate.y = 8 * j;
        try_offset(search, candidate, 0);
      }
    }
    out->path = FST_PATH_MAIN;
  } else if (search->best_sad > limit && step_ok) {
    out->path = FST_PATH_STEP;
  }
  if (out->path != FST_PATH_PREDICTORS) {
    for (size = 4; size >= 1; size /= 2) {
      offset_t center = search->best;
      for (d = 0; d < NUM_DIRECTIONS; d++) {
        candidate.x = center.x + size * direction[d].x;
        candidate.y = center.y + size * direction[d].y;
        try_offset(search, clamp_h(search, candidate), 0);
      }
    }
  }

  /* refinement at full resolution */
  best_vector.x = 2 * search->best.x;
  best_vector.y = 2 * search->best.y;
  best_sad = search->best_sad;
  vector = best_vector;
  for (d = 0; d < NUM_DIRECTIONS; d++) {
    int sad;
    candidate.x = vector.x + direction[d].x;
    candidate.y = vector.y + direction[d].y;
    candidate = clamp_f(search, candidate);
    sad = sad_full(search, candidate);
    search->used++;
    if (sad < best_sad) {
      best_vector = candidate;
      best_sad = sad;
    }
  }
  out->vx = best_vector.x;
  out->vy = best_vector.y;
  out->sad = best_sad;
}

static void estimate_field(const fst_me_input_t *input, fst_me_result_t *result, int field) {
  search_t search;
  int bx;
  int by;

  memset(&search, 0, sizeof search);
  search.input = input;
  search.result = result;
  search.field = field;
  search.source = input->plane[field];
  search.reference = input->plane[1 - field];
  search.plane_w = input->width / 2;
  search.plane_h = input->height / 2;
  search.range_x = clamp(input->range_x, 0, MAX_RANGE_X);
  search.range_y = clamp(input->range_y, 0, MAX_RANGE_Y);
  search.half_x = search.range_x >> 1;
  search.half_y = search.range_y >> 1;
  search.main_count = (2 * (search.half_x >> 3) + 1) * (2 * (search.half_y >> 3) + 1);

  for (by = 0; by < result->rows; by++) {
    search.used = 0;
    for (bx = 0; bx < result->cols; bx++) {
      fst_me_vec_t *out = &result->raw[field][by * result->cols + bx];
      uint16_t stat = input->bstat[(size_t)by * input->bstat_pitch + (size_t)bx];
      search.bx = bx;
      search.by = by;
      if (stat & 0x8000u) {
        out->vx = 0;
        out->vy = 0;
        out->sad = stat & 0x3FFF;
        out->path = FST_PATH_STATIC;
        continue;
      }
      search_block(&search, out);
    }
    result->row_candidates[field][by] = search.used;
  }
}

void fst_me_free(fst_me_result_t *result) {
  int field;
  if (!result) return;
  for (field = 0; field < 2; field++) {
    free(result->raw[field]);
    free(result->row_candidates[field]);
    free(result->record[field]);
  }
  free(result->static_block);
  free(result);
}

fst_me_result_t *fst_me_estimate(const fst_me_input_t *input) {
  fst_me_result_t *result = allocate(1, sizeof *result);
  int fields = input->bidir_en ? 2 : 1;
  int field;
  int bx;
  int by;

  result->width = input->width;
  result->height = input->height;
  result->cols = input->width / 16;
  result->rows = (input->height + 15) / 16;
  result->bidir_en = input->bidir_en != 0;
  for (field = 0; field < 2; field++) {
    size_t blocks = (size_t)result->cols * (size_t)result->rows;
    result->raw[field] = allocate(blocks, sizeof(fst_me_vec_t));
    result->row_candidates[field] = allocate((size_t)result->rows, sizeof(uint32_t));
    result->record[field] = allocate(blocks, sizeof(uint32_t));
  }
  result->static_block = allocate((size_t)result->cols * (size_t)result->rows, 1);
  for (by = 0; by < result->rows; by++)
    for (bx = 0; bx < result->cols; bx++)
      result->static_block[by * result->cols + bx] =
          (input->bstat[(size_t)by * input->bstat_pitch + (size_t)bx] & 0x8000u) != 0;
  for (field = 0; field < fields; field++) estimate_field(input, result, field);
  fst_vpp_run(result);
  return result;
}

/* Library calls on the memory image */

static fst_me_result_t *api_result;
static int api_pair_bad;

static uint8_t image_byte(uint32_t addr) {
  return (uint8_t)(fst_mem_word(addr & ~3u) >> (8u * (addr & 3u)));
}

int fst_model_me_pair(unsigned int a_plane, unsigned int b_plane, int pitch, unsigned int bstat,
                      int bstat_pitch, int prev_valid, unsigned int prev_fwd,
                      unsigned int prev_bwd, int field_pitch, int width, int height, int range_x,
                      int range_y, int me_thresh, int bidir_en, int pair_bad) {
  fst_me_input_t input;
  uint8_t *plane[2];
  uint16_t *stat;
  uint32_t *prev[2] = {NULL, NULL};
  int plane_w = width / 2;
  int plane_h = height / 2;
  int cols = width / 16;
  int rows = (height + 15) / 16;
  int field_words = field_pitch / 4;
  int side;
  int u;
  int v;

  fst_me_free(api_result);
  api_result = NULL;
  if (width < 16 || width % 16 || height < 2 || pitch < plane_w || bstat_pitch < 2 * cols ||
      (prev_valid && field_words < cols) || range_x < 0 || range_y < 0 || me_thresh < 0)
    return FST_UNKNOWN;

  for (side = 0; side < 2; side++) {
    uint32_t base = side ? b_plane : a_plane;
    plane[side] = allocate((size_t)plane_w * (size_t)plane_h, 1);
    for (v = 0; v < plane_h; v++)
      for (u = 0; u < plane_w; u++)
        plane[side][(size_t)v * plane_w + u] =
            image_byte(base + (uint32_t)v * (uint32_t)pitch + (uint32_t)u);
  }
  stat = allocate((size_t)cols * (size_t)rows, sizeof(uint16_t));
  for (v = 0; v < rows; v++)
    for (u = 0; u < cols; u++) {
      uint32_t addr = bstat + (uint32_t)v * (uint32_t)bstat_pitch + 2u * (uint32_t)u;
      stat[v * cols + u] = (uint16_t)(image_byte(addr) | (image_byte(addr + 1u) << 8));
    }
  if (prev_valid) {
    for (side = 0; side < (bidir_en ? 2 : 1); side++) {
      uint32_t base = side ? prev_bwd : prev_fwd;
      prev[side] = allocate((size_t)cols * (size_t)rows, sizeof(uint32_t));
      for (v = 0; v < rows; v++)
        for (u = 0; u < cols; u++)
          prev[side][v * cols + u] =
              fst_mem_word(base + (uint32_t)v * (uint32_t)field_pitch + 4u * (uint32_t)u);
    }
  }

  memset(&input, 0, sizeof input);
  input.plane[0] = plane[0];
  input.plane[1] = plane[1];
  input.plane_pitch = (size_t)plane_w;
  input.bstat = stat;
  input.bstat_pitch = (size_t)cols;
  input.prev[0] = prev[0];
  input.prev[1] = prev[1];
  input.prev_pitch = (size_t)cols;
  input.width = width;
  input.height = height;
  input.range_x = range_x;
  input.range_y = range_y;
  input.me_thresh = me_thresh;
  input.bidir_en = bidir_en != 0;
  api_result = fst_me_estimate(&input);
  api_pair_bad = pair_bad != 0;

  free(plane[0]);
  free(plane[1]);
  free(stat);
  free(prev[0]);
  free(prev[1]);
  return FST_OK;
}

static int block_ok(int field, int bx, int by) {
  return api_result && field >= 0 && field <= api_result->bidir_en && bx >= 0 && by >= 0 &&
         bx < api_result->cols && by < api_result->rows;
}

int fst_model_me_raw(int field, int bx, int by, int *vx, int *vy, int *sad) {
  const fst_me_vec_t *raw;
  if (!block_ok(field, bx, by)) return FST_UNKNOWN;
  raw = &api_result->raw[field][by * api_result->cols + bx];
  *vx = raw->vx;
  *vy = raw->vy;
  *sad = raw->sad;
  return FST_OK;
}

unsigned int fst_model_me_record(int field, int bx, int by) {
  if (!block_ok(field, bx, by)) return 0;
  return api_result->record[field][by * api_result->cols + bx];
}

unsigned int fst_model_me_pair_word(int k) {
  if (!api_result) return 0;
  if (k == 0) return PAIR_FIELD_VALID | (api_pair_bad ? PAIR_BAD : 0u);
  if (k == 1) return api_result->unreliable;
  if (k == 2) return api_result->confidence_sum;
  return 0;
}

int fst_model_me_row_candidates(int field, int by) {
  if (!block_ok(field, 0, by)) return -1;
  return (int)api_result->row_candidates[field][by];
}

int fst_model_me_path(int field, int bx, int by) {
  if (!block_ok(field, bx, by)) return -1;
  return api_result->raw[field][by * api_result->cols + bx].path;
}
