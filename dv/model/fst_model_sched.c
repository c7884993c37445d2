/* Forestay-FRC reference model, input scheduler and output timeline */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fst_model_int.h"

static int64_t signed33(uint64_t value) {
  value &= PTS_MASK;
  return (value >> 32) ? (int64_t)value - (INT64_C(1) << 33) : (int64_t)value;
}

static int64_t signed49(uint64_t value) {
  value &= TIME_MASK;
  return (value >> 48) ? (int64_t)value - (INT64_C(1) << 49) : (int64_t)value;
}

/* t >= p, with t in 33.16 and p in ticks */
static int time_reached(uint64_t time, uint64_t pts) { return signed49(time - (pts << 16)) >= 0; }

static void free_frame(fst_frame_t *frame) {
  free(frame->pix);
  fst_addr_free(&frame->ingest_err);
  fst_addr_free(&frame->prev_err);
  fst_decim_free(&frame->decim);
  memset(frame, 0, sizeof *frame);
}

void fst_sched_reset(void) {
  int index;
  for (index = 0; index < fst_m.frame_count; index++) free_frame(&fst_m.frames[index]);
  fst_m.frame_count = 0;
  fst_m.offset = 0;
  for (index = 0; index < OUT_RING; index++) {
    fst_addr_free(&fst_m.out[index].tile_err);
    fst_plan_free(fst_m.out[index].plan);
    memset(&fst_m.out[index], 0, sizeof fst_m.out[index]);
  }
  fst_m.started = 0;
  fst_m.a = -1;
  fst_m.time = 0;
  fst_m.known_ingested = -1;
  fst_m.known_ready = -1;
  fst_m.out_count = 0;
  fst_m.fade = FADE_FULL;
  fst_m.writes_seen = 0;
}

/* Ingest done means the frame record was written, once the testbench shows writes */
static int record_missing(int index) {
  return fst_m.writes_seen && index >= 0 && index < fst_m.frame_count &&
         !fst_m.frames[index].ingest_done;
}

/* Accepted post: snapshot the frame and give it its used timestamp */
int fst_sched_accept(uint32_t seq) {
  fst_frame_t *frame;
  uint32_t x;
  uint32_t y;
  int index = fst_m.frame_count;

  if (fst_m.frame_count == fst_m.frame_cap) {
    int cap = fst_m.frame_cap ? 2 * fst_m.frame_cap : 64;
    fst_frame_t *grown = realloc(fst_m.frames, (size_t)cap * sizeof *grown);
    if (!grown) {
      fprintf(stderr, "fst_model: out of memory\n");
      exit(1);
    }
    memset(grown + fst_m.frame_cap, 0, (size_t)(cap - fst_m.frame_cap) * sizeof *grown);
    fst_m.frames = grown;
    fst_m.frame_cap = cap;
  }
  frame = &fst_m.frames[index];
  memset(frame, 0, sizeof *frame);
  frame->seq = seq;
  frame->base = fst_m.desc_base;
  frame->stride = fst_m.desc_stride;
  frame->pts = ((uint64_t)fst_m.desc_pts_hi << 32) | fst_m.desc_pts_lo;
  frame->cfg = fst_m.cfg;
  frame->slot = -1;
  frame->decim_dirty = 1;

  frame->pix = malloc((size_t)frame->cfg.width * frame->cfg.height * sizeof(uint32_t));
  if (!frame->pix) {
    fprintf(stderr, "fst_model: out of memory\n");
    exit(1);
  }
  for (y = 0; y < frame->cfg.height; y++)
    for (x = 0; x < frame->cfg.width; x++)
      frame->pix[(size_t)y * frame->cfg.width + x] =
          fst_mem_word(frame->base + y * frame->stride + 4u * x) & 0x3FFFFFFFu;

  /* timestamp normalization */
  if (index == 0) {
    frame->used_pts = frame->pts;
    fst_m.offset = 0;
  } else {
    uint64_t prev = fst_m.frames[index - 1].used_pts;
    uint64_t q = (frame->pts + fst_m.offset) & PTS_MASK;
    int64_t d = signed33(q - prev);
    if (d <= 0) {
      frame->pts_error = 1;
      frame->used_pts = (prev + frame->cfg.in_period) & PTS_MASK;
    } else if (frame->cfg.pts_gap != 0 && (uint64_t)d > frame->cfg.pts_gap) {
      frame->discont = 1;
      frame->used_pts = (prev + frame->cfg.in_period) & PTS_MASK;
    } else {
      frame->used_pts = q;
    }
    if (frame->pts_error || frame->discont)
      fst_m.offset = (frame->used_pts - frame->pts) & PTS_MASK;
  }

  fst_m.frame_count++;
  fst_regs_frame_accepted(index);
  return index;
}

int fst_model_frame_count(void) { return fst_m.frame_count; }

int fst_model_frame_pts(int index, unsigned int *lo, unsigned int *hi) {
  if (index < 0 || index >= fst_m.frame_count) return FST_UNKNOWN;
  *lo = (unsigned int)(fst_m.frames[index].used_pts & 0xFFFFFFFFu);
  *hi = (unsigned int)(fst_m.frames[index].used_pts >> 32);
  return FST_OK;
}

int fst_model_frame_seq(int index) {
  if (index < 0 || index >= fst_m.frame_count) return -1;
  return (int)fst_m.frames[index].seq;
}

void fst_model_strict_timing(int on) { fst_m.strict = on != 0; }

static int same_size(int i, int j) {
  return fst_m.frames[i].cfg.width == fst_m.frames[j].cfg.width &&
         fst_m.frames[i].cfg.height == fst_m.frames[j].cfg.height;
}

static int frame_bad(int index) {
  return fst_m.frames[index].bus_bad || fst_m.frames[index].record_bad;
}

/* Drop pixel snapshots that no kept output record can reach */
static void trim_frames(void) {
  int oldest = fst_m.a;
  int slot;
  int index;
  for (slot = 0; slot < OUT_RING; slot++)
    if (fst_m.out[slot].valid && fst_m.out[slot].a < oldest) oldest = fst_m.out[slot].a;
  for (index = 0; index < oldest - 2; index++) {
    fst_frame_t *frame = &fst_m.frames[index];
    if (!frame->pix) continue;
    if (!frame->ingest_done || !fst_decim_get(index)) continue;
    free(frame->pix);
    frame->pix = NULL;
  }
}

int fst_model_out_start(unsigned int obs_flags, unsigned int *seq_a, unsigned int *seq_b,
                        unsigned int *phase, unsigned int *flags, unsigned int *size) {
  fst_out_rec_t *rec = &fst_m.out[fst_m.out_count % OUT_RING];
  int status = FST_OK;
  int obs_advance = (obs_flags & OFLAG_ADVANCE) != 0;
  int obs_next = (obs_flags & OFLAG_NEXT_INGESTED) != 0;
  int obs_ready = (obs_flags & OFLAG_PAIR_READY) != 0;
  int advance = 0;
  int next_ingested;
  int pair_ready;
  int next;
  int lone = 1;
  int first = !fst_m.started;
  uint32_t out_flags = 0;
  uint32_t alpha = 0;
  uint64_t t_next;

  fst_m.msg[0] = '\0';
  *seq_a = *seq_b = *phase = *flags = *size = 0;
  if (fst_m.frame_count == 0) {
    fst_msg("output frame %u started with no frame posted", fst_m.out_count);
    return FST_INCONSISTENT;
  }

  if (first) {
    fst_m.started = 1;
    fst_m.a = 0;
    fst_m.time = (fst_m.frames[0].used_pts << 16) & TIME_MASK;
    fst_m.known_ingested = 0;
    if (obs_advance && !fst_m.strict) {
      fst_msg("first output frame has ADVANCE set");
      status = FST_INCONSISTENT;
    }
    out_flags = OFLAG_LONE | OFLAG_HOLD;
    t_next = fst_m.time;
  } else {
    t_next = (fst_m.time + fst_m.out_period) & TIME_MASK;
    next = fst_m.a + 1;
    {
      int possible = next < fst_m.frame_count && time_reached(t_next, fst_m.frames[next].used_pts);
      if (fst_m.strict) {
        advance = possible;
      } else if (obs_advance && !possible) {
        fst_msg("ADVANCE set at output %u but frame %d %s", fst_m.out_count, next,
                next < fst_m.frame_count ? "is not due yet" : "was never posted");
        status = FST_INCONSISTENT;
      } else if (!obs_advance && possible && next <= fst_m.known_ingested) {
        fst_msg("ADVANCE clear at output %u though frame %d was ingested and due",
                fst_m.out_count, next);
        status = FST_INCONSISTENT;
        advance = 1;
      } else {
        advance = obs_advance;
      }
    }
    if (advance) {
      fst_m.a = next;
      if (next > fst_m.known_ingested) fst_m.known_ingested = next;
      out_flags |= OFLAG_ADVANCE;
    }
  }

  /* progress after step 1 */
  next = fst_m.a + 1;
  if (fst_m.strict) {
    next_ingested = next < fst_m.frame_count;
  } else if (obs_next && next >= fst_m.frame_count) {
    fst_msg("NEXT_INGESTED set at output %u but frame %d was never posted", fst_m.out_count,
            next);
    status = FST_INCONSISTENT;
    next_ingested = 0;
  } else if (!obs_next && next <= fst_m.known_ingested) {
    fst_msg("NEXT_INGESTED clear at output %u though frame %d was ingested before",
            fst_m.out_count, next);
    status = FST_INCONSISTENT;
    next_ingested = 1;
  } else {
    next_ingested = obs_next;
  }
  if (next_ingested && next > fst_m.known_ingested) fst_m.known_ingested = next;

  {
    int same = next < fst_m.frame_count && same_size(fst_m.a, next);
    if (fst_m.strict) {
      pair_ready = next_ingested && same;
    } else if (obs_ready && !(next_ingested && same)) {
      fst_msg("PAIR_READY set at output %u for frames %d and %d that %s", fst_m.out_count,
              fst_m.a, next, next_ingested ? "differ in size" : "are not both ingested");
      status = FST_INCONSISTENT;
      pair_ready = 0;
    } else if (!obs_ready && same && next_ingested && fst_m.a <= fst_m.known_ready) {
      fst_msg("PAIR_READY clear at output %u though pair %d was ready before", fst_m.out_count,
              fst_m.a);
      status = FST_INCONSISTENT;
      pair_ready = 1;
    } else {
      pair_ready = obs_ready;
    }
  }
  if (pair_ready && fst_m.a > fst_m.known_ready) fst_m.known_ready = fst_m.a;
  if (status == FST_OK && (record_missing(fst_m.a) || (next_ingested && record_missing(next)))) {
    fst_msg("output %u: frame %d counts as ingested before its frame record was written",
            fst_m.out_count, record_missing(fst_m.a) ? fst_m.a : next);
    status = FST_INCONSISTENT;
  }
  if (next_ingested) out_flags |= OFLAG_NEXT_INGESTED;
  if (pair_ready) out_flags |= OFLAG_PAIR_READY;

  /* rules 2 to 4 */
  if (!first) {
    const fst_frame_t *frame_a = &fst_m.frames[fst_m.a];
    if (pair_ready && !time_reached(t_next, fst_m.frames[next].used_pts)) {
      const fst_frame_t *frame_b = &fst_m.frames[next];
      int64_t num = signed49(t_next - (frame_a->used_pts << 16));
      int64_t den = signed33(frame_b->used_pts - frame_a->used_pts);
      if (num < 0 || den <= 0) {
        fst_msg("output %u: time before A or timestamps not increasing", fst_m.out_count);
        status = FST_INCONSISTENT;
      } else {
        alpha = (uint32_t)((uint64_t)num / (uint64_t)den);
      }
      lone = 0;
      fst_m.time = t_next;
    } else if (next_ingested && next < fst_m.frame_count && !same_size(fst_m.a, next)) {
      out_flags |= OFLAG_LONE | OFLAG_SIZE_BOUNDARY;
      fst_m.time = t_next;
    } else {
      out_flags |= OFLAG_LONE | OFLAG_HOLD;
      fst_m.time = (frame_a->used_pts << 16) & TIME_MASK;
    }
  }

  /* zero vectors unless the pair has a good field set */
  if (frame_bad(fst_m.a) ||
      (!lone && (frame_bad(fst_m.a + 1) || (fst_m.frames[fst_m.a + 1].pair_flags & PAIR_BAD))))
    out_flags |= OFLAG_BAD;
  if (lone || (out_flags & OFLAG_BAD) || !(fst_m.frames[fst_m.a + 1].pair_flags & PAIR_FIELD_VALID))
    out_flags |= OFLAG_NO_FIELD;

  if (fst_m.strict && (obs_flags & 0xE0u) != (out_flags & 0xE0u)) {
    fst_msg("output %u: progress flags 0x%02x, expected 0x%02x with no late frame",
            fst_m.out_count, obs_flags & 0xE0u, out_flags & 0xE0u);
    status = FST_MISMATCH;
  }

  fst_addr_free(&rec->tile_err);
  fst_plan_free(rec->plan);
  memset(rec, 0, sizeof *rec);
  rec->valid = 1;
  rec->number = fst_m.out_count;
  rec->a = fst_m.a;
  rec->b = lone ? fst_m.a : fst_m.a + 1;
  rec->seq_a = fst_m.frames[rec->a].seq;
  rec->seq_b = fst_m.frames[rec->b].seq;
  rec->phase = alpha;
  rec->flags = out_flags;
  rec->width = fst_m.frames[rec->a].cfg.width;
  rec->height = fst_m.frames[rec->a].cfg.height;
  rec->out_period = fst_m.out_period;
  rec->mode_ctrl = fst_m.mode_ctrl;
  rec->fallback_ctrl = fst_m.fallback_ctrl;
  rec->power_ctrl = fst_m.power_ctrl;
  fst_fallback_out_start(rec);
  fst_plan_out_start(rec);

  *seq_a = rec->seq_a;
  *seq_b = rec->seq_b;
  *phase = rec->phase;
  *flags = rec->flags;
  *size = rec->width | (rec->height << 16);

  fst_m.out_count++;
  fst_regs_out_started(advance);
  trim_frames();
  return status;
}

unsigned int fst_model_out_count(void) { return fst_m.out_count; }

int fst_model_out_a_index(void) { return fst_m.started ? fst_m.a : -1; }

unsigned int fst_model_retire_max(void) { return fst_m.started ? (unsigned int)fst_m.a : 0u; }

const fst_out_rec_t *fst_out_rec(unsigned int number) {
  const fst_out_rec_t *rec = &fst_m.out[number % OUT_RING];
  if (!rec->valid || rec->number != number) return NULL;
  return rec;
}

int fst_model_out_pixel(unsigned int number, int x, int y) {
  const fst_out_rec_t *rec = fst_out_rec(number);
  int undefined = 0;
  uint32_t pix;
  if (!rec || x < 0 || y < 0 || (uint32_t)x >= rec->width || (uint32_t)y >= rec->height)
    return -1;
  pix = fst_out_pixel_of(rec, x, y, &undefined);
  return undefined ? -1 : (int)pix;
}
