/* Forestay-FRC reference model, vector post-processor */
#include <stdio.h>
#include <stdlib.h>

#include "fst_model_int.h"

#define WINDOW 9
#define CONSISTENCY_LIMIT 4

typedef struct {
  int x;
  int y;
} vector_t;

static int clamp(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

static int magnitude(int value) { return value < 0 ? -value : value; }

/* floor((value + 8) / 16), the arithmetic shift of the landing rule */
static int block_step(int value) {
  int sum = value + 8;
  return sum >= 0 ? sum / 16 : -((15 - sum) / 16);
}

static vector_t raw_vector(const fst_me_result_t *result, int field, int bx, int by) {
  const fst_me_vec_t *raw;
  vector_t vector;
  bx = clamp(bx, 0, result->cols - 1);
  by = clamp(by, 0, result->rows - 1);
  raw = &result->raw[field][by * result->cols + bx];
  vector.x = raw->vx;
  vector.y = raw->vy;
  return vector;
}

static int is_static(const fst_me_result_t *result, int bx, int by) {
  bx = clamp(bx, 0, result->cols - 1);
  by = clamp(by, 0, result->rows - 1);
  return result->static_block && result->static_block[by * result->cols + bx];
}

/* 3x3 vector median under L1 over the non-static members, center first so it wins ties */
static vector_t median(const fst_me_result_t *result, int field, int bx, int by) {
  static const int window_x[WINDOW] = {0, -1, 0, 1, -1, 1, -1, 0, 1};
  static const int window_y[WINDOW] = {0, -1, -1, -1, 0, 0, 1, 1, 1};
  vector_t member[WINDOW];
  int still[WINDOW];
  int best = 0;
  int best_distance = -1;
  int k;
  int j;

  if (is_static(result, bx, by)) {
    vector_t zero = {0, 0};
    return zero;
  }
  for (k = 0; k < WINDOW; k++) {
    member[k] = raw_vector(result, field, bx + window_x[k], by + window_y[k]);
    still[k] = is_static(result, bx + window_x[k], by + window_y[k]);
  }
  for (k = 0; k < WINDOW; k++) {
    int distance = 0;
    if (still[k]) continue;
    for (j = 0; j < WINDOW; j++)
      if (!still[j])
        distance += magnitude(member[k].x - member[j].x) + magnitude(member[k].y - member[j].y);
    if (best_distance < 0 || distance < best_distance) {
      best = k;
      best_distance = distance;
    }
  }
  return member[best];
}

/* Vector at b against the other field's median at its landing block */
static int consistent(const fst_me_result_t *result, const vector_t *own, const vector_t *other,
                      int bx, int by) {
  int lx = clamp(bx + block_step(own[by * result->cols + bx].x), 0, result->cols - 1);
  int ly = clamp(by + block_step(own[by * result->cols + bx].y), 0, result->rows - 1);
  const vector_t *f = &own[by * result->cols + bx];
  const vector_t *g = &other[ly * result->cols + lx];
  return magnitude(f->x + g->x) + magnitude(f->y + g->y) <= CONSISTENCY_LIMIT;
}

static uint32_t make_record(vector_t vector, int block_class, int is_static, int confidence) {
  return ((uint32_t)vector.x & 0xFFu) | (((uint32_t)vector.y & 0xFFu) << 8) |
         ((uint32_t)block_class << 16) | (is_static ? RECORD_STATIC : 0u) |
         ((uint32_t)confidence << 24);
}

void fst_vpp_run(fst_me_result_t *result) {
  size_t blocks = (size_t)result->cols * (size_t)result->rows;
  int fields = result->bidir_en ? 2 : 1;
  vector_t *filtered[2];
  int field;
  int bx;
  int by;

  for (field = 0; field < 2; field++) {
    filtered[field] = calloc(blocks, sizeof(vector_t));
    if (!filtered[field]) {
      fprintf(stderr, "fst_model: out of memory\n");
      exit(1);
    }
  }
  for (field = 0; field < fields; field++)
    for (by = 0; by < result->rows; by++)
      for (bx = 0; bx < result->cols; bx++)
        filtered[field][by * result->cols + bx] = median(result, field, bx, by);

  result->unreliable = 0;
  result->confidence_sum = 0;
  for (by = 0; by < result->rows; by++) {
    for (bx = 0; bx < result->cols; bx++) {
      int at = by * result->cols + bx;
      int block_class = CLASS_NORMAL;
      int is_static = result->static_block && result->static_block[at];

      /* class table */
      if (result->bidir_en) {
        int forward_ok = consistent(result, filtered[0], filtered[1], bx, by);
        int backward_ok = consistent(result, filtered[1], filtered[0], bx, by);
        if (forward_ok && backward_ok)
          block_class = CLASS_NORMAL;
        else if (backward_ok)
          block_class = CLASS_COVERED;
        else if (forward_ok)
          block_class = CLASS_UNCOVERED;
        else
          block_class = CLASS_UNRELIABLE;
      }
      if (block_class == CLASS_UNRELIABLE) result->unreliable++;

      /* records */
      for (field = 0; field < fields; field++) {
        int sad = result->raw[field][at].sad >> 4;
        int confidence = 255 - (sad < 255 ? sad : 255);
        if (block_class == CLASS_UNRELIABLE) confidence >>= 1;
        result->record[field][at] = make_record(filtered[field][at], block_class, is_static, confidence);
        if (field == 0) result->confidence_sum += (uint32_t)confidence;
      }
    }
  }
  free(filtered[0]);
  free(filtered[1]);
}
