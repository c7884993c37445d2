/* Forestay-FRC reference model, interpolation arithmetic and output frames */
#include <stdlib.h>

#include "fst_model_int.h"

static uint32_t chan(uint32_t pix, int c) { return (pix >> (10 * c)) & 0x3FFu; }

static uint32_t pack(const uint32_t *value) { return value[0] | (value[1] << 10) | (value[2] << 20); }

static int clamp(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

static uint32_t median3(uint32_t a, uint32_t b, uint32_t c) {
  if (a > b) {
    uint32_t t = a;
    a = b;
    b = t;
  }
  if (b > c) b = c;
  return a > b ? a : b;
}

unsigned int fst_model_bilinear(const unsigned int *frame, int width, int height, int sx,
                                int sy) {
  int x0 = sx >> 4;
  int y0 = sy >> 4;
  uint32_t fx = (uint32_t)sx & 15u;
  uint32_t fy = (uint32_t)sy & 15u;
  int xa = clamp(x0, 0, width - 1);
  int xb = clamp(x0 + 1, 0, width - 1);
  int ya = clamp(y0, 0, height - 1);
  int yb = clamp(y0 + 1, 0, height - 1);
  uint32_t p00 = frame[(size_t)ya * width + xa];
  uint32_t p10 = frame[(size_t)ya * width + xb];
  uint32_t p01 = frame[(size_t)yb * width + xa];
  uint32_t p11 = frame[(size_t)yb * width + xb];
  uint32_t out[3];
  int c;
  for (c = 0; c < 3; c++)
    out[c] = (chan(p00, c) * (16u - fx) * (16u - fy) + chan(p10, c) * fx * (16u - fy) +
              chan(p01, c) * (16u - fx) * fy + chan(p11, c) * fx * fy + 128u) >>
             8;
  return pack(out);
}

static uint32_t average(uint32_t a, uint32_t b, uint32_t w) {
  return (a * (256u - w) + b * w + 128u) >> 8;
}

unsigned int fst_model_mode_pixel(int mode, unsigned int a, unsigned int b, unsigned int a0,
                                  unsigned int b0, int w) {
  uint32_t out[3];
  int c;
  for (c = 0; c < 3; c++) {
    uint32_t va = chan(a, c);
    uint32_t vb = chan(b, c);
    uint32_t va0 = chan(a0, c);
    uint32_t vb0 = chan(b0, c);
    uint32_t m = average(va, vb, (uint32_t)w);
    uint32_t stat = median3(va0, vb0, m);
    uint32_t dyn = median3(va, vb, (va0 + vb0 + 1u) >> 1);
    switch (mode) {
      case MODE_STATIC_MED:
        out[c] = stat;
        break;
      case MODE_DYN_MED:
        out[c] = dyn;
        break;
      case MODE_CASC_MED:
        out[c] = median3(stat, dyn, m);
        break;
      case MODE_SOFT: {
        uint32_t diff = va > vb ? va - vb : vb - va;
        uint32_t k = 256u - (2u * diff < 256u ? 2u * diff : 256u);
        uint32_t l = average(va0, vb0, (uint32_t)w);
        out[c] = (m * k + l * (256u - k) + 128u) >> 8;
        break;
      }
      case MODE_SIDE_A:
        out[c] = va;
        break;
      case MODE_SIDE_B:
        out[c] = vb;
        break;
      default:
        out[c] = m;
        break;
    }
  }
  return pack(out);
}

unsigned int fst_model_overlap(unsigned int own, unsigned int horiz, int nh, unsigned int vert,
                               int nv) {
  uint32_t out[3];
  int c;
  for (c = 0; c < 3; c++)
    out[c] = (chan(own, c) * (uint32_t)(8 - nh - nv) + chan(horiz, c) * (uint32_t)nh +
              chan(vert, c) * (uint32_t)nv + 4u) >>
             3;
  return pack(out);
}

/* Arithmetic shifts on purpose: negative vectors round toward minus infinity */
int fst_model_disp_a(int v, unsigned int alpha) {
  int64_t product = (int64_t)v * (int64_t)(alpha & 0xFFFFu) + 2048;
  return (int)-(product >> 12);
}

int fst_model_disp_b(int v, unsigned int alpha) {
  int64_t product = (int64_t)v * (int64_t)(65536u - (alpha & 0xFFFFu)) + 2048;
  return (int)(product >> 12);
}

unsigned int fst_model_fade_weight(unsigned int alpha, int fade, int side) {
  uint32_t level = fade < 0 ? 0u : fade > FADE_FULL ? (uint32_t)FADE_FULL : (uint32_t)fade;
  uint32_t weight = side ? 65536u - (alpha & 0xFFFFu) : alpha & 0xFFFFu;
  return (weight * level + 128u) >> 8;
}

/* Source pixel as the tile cache delivers it */
static uint32_t source(const fst_out_rec_t *rec, int index, int x, int y, int *undefined) {
  const fst_frame_t *frame = &fst_m.frames[index];
  uint32_t line;
  x = clamp(x, 0, (int)frame->cfg.width - 1);
  y = clamp(y, 0, (int)frame->cfg.height - 1);
  line = (frame->base + (uint32_t)y * frame->stride + 4u * (uint32_t)x) & ~63u;
  if (fst_addr_has(&fst_m.tile_bad, line)) return 0;
  if (fst_addr_has(&rec->tile_err, line) || !frame->pix) {
    *undefined = 1;
    return 0;
  }
  return frame->pix[(size_t)y * frame->cfg.width + (uint32_t)x];
}

uint32_t fst_out_source(const fst_out_rec_t *rec, int index, int x, int y, int *undefined) {
  return source(rec, index, x, y, undefined);
}

uint32_t fst_out_pixel_of(const fst_out_rec_t *rec, int x, int y, int *undefined) {
  uint32_t policy = rec->mode_ctrl & 7u;
  uint32_t a;
  uint32_t b;

  if (rec->flags & OFLAG_LONE) return source(rec, rec->a, x, y, undefined);
  if (rec->copy == FST_COPY_A) return source(rec, rec->a, x, y, undefined);
  if (rec->copy == FST_COPY_B) return source(rec, rec->b, x, y, undefined);
  if (policy == MODE_REPEAT)
    return source(rec, rec->phase < 0x8000u ? rec->a : rec->b, x, y, undefined);

  if (rec->plan) return fst_plan_out_pixel(rec, x, y, undefined);

  /* zero vectors, every block averages */
  a = source(rec, rec->a, x, y, undefined);
  b = source(rec, rec->b, x, y, undefined);
  return fst_model_mode_pixel(MODE_AVERAGE, a, b, a, b, (int)((rec->phase + 128u) >> 8));
}

/* Value of one pixel with one vector, for the planner's blocks */
static uint32_t vector_value(const unsigned int *frame_a, const unsigned int *frame_b, int width,
                             int height, int vx, int vy, int mode, int side, uint32_t alpha,
                             int x, int y) {
  int w = (int)((alpha + 128u) >> 8);
  uint32_t a = fst_model_bilinear(frame_a, width, height, 16 * x + fst_model_disp_a(vx, alpha),
                                  16 * y + fst_model_disp_a(vy, alpha));
  uint32_t b = fst_model_bilinear(frame_b, width, height, 16 * x + fst_model_disp_b(vx, alpha),
                                  16 * y + fst_model_disp_b(vy, alpha));
  uint32_t a0 = frame_a[(size_t)y * width + x];
  uint32_t b0 = frame_b[(size_t)y * width + x];
  if (side == FST_SIDE_A) return fst_model_mode_pixel(MODE_SIDE_A, a, b, a0, b0, w);
  if (side == FST_SIDE_B) return fst_model_mode_pixel(MODE_SIDE_B, a, b, a0, b0, w);
  return fst_model_mode_pixel(mode, a, b, a0, b0, w);
}

/* Displacement in 1/16 pixel toward B for weight (2^16 - alpha, or a faded weight).
 * Toward A it is the negation of the same rounding with the A weight. */
int fst_disp_weighted(int v, uint32_t weight) {
  int64_t product = (int64_t)v * (int64_t)weight + 2048;
  return (int)(product >> 12);
}

/* Mode a block can use: co-located rows are cached only within two rows of the vector */
int fst_block_mode_weighted(const fst_block_plan_t *block, uint32_t weight_a, uint32_t weight_b,
                            int cmf_en) {
  int mode = block->mode;
  int dy_a = -fst_disp_weighted(block->vy, weight_a);
  int dy_b = fst_disp_weighted(block->vy, weight_b);
  if (mode == MODE_CASC_MED && !cmf_en) mode = MODE_DYN_MED;
  if (mode < MODE_AVERAGE || mode > MODE_SOFT) mode = MODE_AVERAGE;
  if (mode != MODE_AVERAGE && (dy_a < -32 || dy_a > 32 || dy_b < -32 || dy_b > 32))
    mode = MODE_AVERAGE;
  return mode;
}

int fst_block_mode(const fst_block_plan_t *block, uint32_t alpha, int cmf_en) {
  alpha &= 0xFFFFu;
  return fst_block_mode_weighted(block, alpha, 65536u - alpha, cmf_en);
}

uint32_t fst_interp_pixel(const unsigned int *frame_a, const unsigned int *frame_b, int width,
                          int height, const fst_block_plan_t *plan, uint32_t alpha, int cmf_en,
                          int x, int y) {
  static const int zone_weight[16] = {3, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 3};
  int cols = width / 16;
  int rows = (height + 15) / 16;
  int bx = x / 16;
  int by = y / 16;
  int ix = x % 16;
  int iy = y % 16;
  const fst_block_plan_t *own = &plan[by * cols + bx];
  int mode = fst_block_mode(own, alpha, cmf_en);
  uint32_t own_value = vector_value(frame_a, frame_b, width, height, own->vx, own->vy, mode,
                                    own->side, alpha, x, y);
  uint32_t horiz = own_value;
  uint32_t vert = own_value;
  int nh = 0;
  int nv = 0;
  int nbx = ix < 8 ? bx - 1 : bx + 1;
  int nby = iy < 8 ? by - 1 : by + 1;

  if (zone_weight[ix] && nbx >= 0 && nbx < cols) {
    const fst_block_plan_t *nbr = &plan[by * cols + nbx];
    nh = zone_weight[ix];
    horiz = vector_value(frame_a, frame_b, width, height, nbr->vx, nbr->vy, mode, own->side,
                         alpha, x, y);
  }
  if (zone_weight[iy] && nby >= 0 && nby < rows) {
    const fst_block_plan_t *nbr = &plan[nby * cols + bx];
    nv = zone_weight[iy];
    vert = vector_value(frame_a, frame_b, width, height, nbr->vx, nbr->vy, mode, own->side,
                        alpha, x, y);
  }
  return fst_model_overlap(own_value, horiz, nh, vert, nv);
}

/* Mode and side of a block from its class and confidence under the mode policy */
void fst_block_choice(int policy, int block_class, int confidence, int conf_thresh,
                      fst_block_plan_t *block) {
  block->side = FST_SIDE_BOTH;
  if (policy >= MODE_AVERAGE && policy <= MODE_SOFT) {
    block->mode = policy;
    return;
  }
  block->mode = MODE_AVERAGE;
  if (policy != MODE_AUTO) return;
  if (block_class == CLASS_COVERED) {
    block->side = FST_SIDE_A;
  } else if (block_class == CLASS_UNCOVERED) {
    block->side = FST_SIDE_B;
  } else if (block_class == CLASS_UNRELIABLE) {
    block->mode = MODE_DYN_MED;
  } else if (confidence < conf_thresh) {
    block->mode = MODE_SOFT;
  }
}
