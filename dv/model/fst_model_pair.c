/* Forestay-FRC reference model, estimation writes of the block checked per pair */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fst_model_int.h"

#define LINE_BYTES 64u
#define PAIR_WORDS 16

/* What the model has seen of the pair that ends with one frame */
typedef struct {
  int est_bad;
  int record_seen;
  int record_bad;
  uint32_t lines_seen;
  uint8_t *line_seen;
  size_t line_count;
} pair_state_t;

static pair_state_t *pairs;
static int pair_cap;

/* Estimation of the pair whose writes are being checked */
static fst_me_result_t *current;
static int current_index = -1;

static uint32_t round_up64(uint32_t bytes) { return (bytes + 63u) & ~63u; }

void fst_me_reset(void) {
  int index;
  for (index = 0; index < pair_cap; index++) free(pairs[index].line_seen);
  free(pairs);
  pairs = NULL;
  pair_cap = 0;
  fst_me_free(current);
  current = NULL;
  current_index = -1;
}

static pair_state_t *pair_state(int index) {
  if (index >= pair_cap) {
    int cap = pair_cap ? 2 * pair_cap : 64;
    pair_state_t *grown;
    while (cap <= index) cap *= 2;
    grown = realloc(pairs, (size_t)cap * sizeof *grown);
    if (!grown) {
      fprintf(stderr, "fst_model: out of memory\n");
      exit(1);
    }
    memset(grown + pair_cap, 0, (size_t)(cap - pair_cap) * sizeof *grown);
    pairs = grown;
    pair_cap = cap;
  }
  return &pairs[index];
}

static uint32_t slot_base(int slot) { return fst_m.ws_base + (uint32_t)slot * WS_SLOT_SIZE; }

static int frame_bad(int index) {
  return fst_m.frames[index].bus_bad || fst_m.frames[index].record_bad;
}

/* The pair (index - 1, index) is estimated when both frames have one size */
static int estimated(int index) {
  const fst_frame_cfg_t *a;
  const fst_frame_cfg_t *b;
  if (index < 1 || index >= fst_m.frame_count) return 0;
  a = &fst_m.frames[index - 1].cfg;
  b = &fst_m.frames[index].cfg;
  return a->width == b->width && a->height == b->height;
}

static int pair_bad(int index) {
  const pair_state_t *pair = pair_state(index);
  return frame_bad(index - 1) || frame_bad(index) || pair->est_bad || pair->record_bad;
}

/* Temporal predictors come from a previous pair that was estimated and not bad */
static int previous_valid(int index) {
  return estimated(index - 1) && pair_state(index - 1)->record_seen && !pair_bad(index - 1);
}

/* The newest frame given this slot, which owns the fields written there */
static int slot_frame(int slot) {
  int index;
  for (index = fst_m.frame_count - 1; index >= 0; index--)
    if (fst_m.frames[index].slot == slot) return index;
  return -1;
}

static int field_count(void) { return fst_m.bidir_en ? 2 : 1; }

static uint32_t field_pitch(const fst_frame_t *frame) {
  return round_up64(4u * (frame->cfg.width / 16u));
}

static uint32_t block_rows(const fst_frame_t *frame) { return (frame->cfg.height + 15u) / 16u; }

static const fst_me_result_t *estimate(int index) {
  const fst_frame_t *frame = &fst_m.frames[index];
  const fst_decim_t *decim_a;
  const fst_decim_t *decim_b;
  fst_me_input_t input;
  uint32_t *previous[2] = {NULL, NULL};
  uint32_t cols = frame->cfg.width / 16u;
  uint32_t rows = block_rows(frame);
  int field;

  if (current && current_index == index) return current;
  fst_me_free(current);
  current = NULL;
  current_index = -1;
  decim_a = fst_decim_get(index - 1);
  decim_b = fst_decim_get(index);
  if (!decim_a || !decim_b) return NULL;

  /* previous records as the block wrote them into A's slot */
  if (previous_valid(index)) {
    uint32_t base = slot_base(fst_m.frames[index - 1].slot);
    uint32_t pitch = field_pitch(frame);
    for (field = 0; field < field_count(); field++) {
      uint32_t region = base + (field ? WS_BWD_OFS : WS_FWD_OFS);
      uint32_t bx;
      uint32_t by;
      previous[field] = malloc((size_t)cols * rows * sizeof(uint32_t));
      if (!previous[field]) {
        fprintf(stderr, "fst_model: out of memory\n");
        exit(1);
      }
      for (by = 0; by < rows; by++)
        for (bx = 0; bx < cols; bx++)
          previous[field][by * cols + bx] = fst_mem_word(region + by * pitch + 4u * bx);
    }
  }

  memset(&input, 0, sizeof input);
  input.plane[0] = decim_a->plane;
  input.plane[1] = decim_b->plane;
  input.plane_pitch = decim_b->plane_w;
  input.bstat = decim_b->bstat;
  input.bstat_pitch = decim_b->block_cols;
  input.prev[0] = previous[0];
  input.prev[1] = previous[1];
  input.prev_pitch = cols;
  input.width = (int)frame->cfg.width;
  input.height = (int)frame->cfg.height;
  input.range_x = (int)(frame->cfg.search_range & 0x7Fu);
  input.range_y = (int)((frame->cfg.search_range >> 16) & 0x3Fu);
  input.me_thresh = (int)(frame->cfg.me_thresh & 0xFFFFu);
  input.bidir_en = fst_m.bidir_en;
  current = fst_me_estimate(&input);
  current_index = index;
  free(previous[0]);
  free(previous[1]);
  return current;
}

static int compare(const uint32_t *line16, const uint32_t *expect, uint32_t addr, int index) {
  int k;
  for (k = 0; k < 16; k++) {
    if (line16[k] != expect[k]) {
      fst_msg("pair of frame %d (seq %u) at 0x%08x word %d: 0x%08x, expected 0x%08x", index,
              fst_m.frames[index].seq, addr, k, line16[k], expect[k]);
      return FST_MISMATCH;
    }
  }
  return FST_OK;
}

static int check_pair_record(int index, uint32_t addr, const uint32_t *line16, uint32_t *expect) {
  fst_frame_t *frame = &fst_m.frames[index];
  pair_state_t *pair = pair_state(index);
  uint32_t lines = (uint32_t)field_count() * block_rows(frame) * (field_pitch(frame) / LINE_BYTES);
  const fst_me_result_t *result = estimate(index);
  int bad = pair_bad(index);
  int status;

  if (pair->lines_seen != lines) {
    fst_msg("pair record of frame %d (seq %u) written after %u of its %u field lines", index,
            frame->seq, pair->lines_seen, lines);
    return FST_MISMATCH;
  }
  if (!result) {
    fst_msg("pair of frame %d: luma planes no longer known", index);
    return FST_UNKNOWN;
  }
  expect[0] = PAIR_FIELD_VALID | (bad ? PAIR_BAD : 0u);
  expect[1] = result->unreliable;
  expect[2] = result->confidence_sum;

  /* words 1 and 2 of a bad pair are open */
  if (bad) {
    uint32_t masked[PAIR_WORDS];
    memcpy(masked, line16, sizeof masked);
    masked[1] = expect[1];
    masked[2] = expect[2];
    status = compare(masked, expect, addr, index);
  } else {
    status = compare(line16, expect, addr, index);
  }

  pair->record_seen = 1;
  frame->pair_flags = expect[0];
  frame->field_base = slot_base(frame->slot);
  return status;
}

int fst_me_check_write(uint32_t addr, int slot, uint32_t offset, const uint32_t *line16,
                       uint32_t *expect16) {
  uint32_t expect[16];
  int index = slot_frame(slot);
  fst_frame_t *frame;
  pair_state_t *pair;
  const fst_me_result_t *result;
  uint32_t pitch;
  uint32_t rel;
  uint32_t row;
  uint32_t line;
  int field;
  int k;
  int status;

  fst_model_mem_write_line(addr, line16);
  memset(expect, 0, sizeof expect);
  if (index < 0) {
    fst_msg("estimation write at 0x%08x into slot %d, which holds no frame", addr, slot);
    return FST_MISMATCH;
  }
  frame = &fst_m.frames[index];
  pair = pair_state(index);
  if (!estimated(index) || !frame->ingest_done) {
    fst_msg("estimation write at 0x%08x for frame %d (seq %u), whose pair %s", addr, index,
            frame->seq, estimated(index) ? "is not ingested yet" : "is never estimated");
    return FST_MISMATCH;
  }
  if (pair->record_seen) {
    fst_msg("estimation write at 0x%08x after the pair record of frame %d (seq %u)", addr, index,
            frame->seq);
    return FST_MISMATCH;
  }

  if (offset >= WS_PREC_OFS) {
    if (offset != WS_PREC_OFS) {
      fst_msg("write at 0x%08x lies past the pair record", addr);
      return FST_MISMATCH;
    }
    status = check_pair_record(index, addr, line16, expect);
    if (expect16) memcpy(expect16, expect, sizeof expect);
    return status;
  }

  /* one line of a field */
  field = offset >= WS_BWD_OFS;
  pitch = field_pitch(frame);
  rel = offset - (field ? WS_BWD_OFS : WS_FWD_OFS);
  row = rel / pitch;
  if (field && !fst_m.bidir_en) {
    fst_msg("backward field write at 0x%08x without BIDIR_EN", addr);
    return FST_MISMATCH;
  }
  if ((offset & (LINE_BYTES - 1u)) || row >= block_rows(frame)) {
    fst_msg("field write at 0x%08x lies outside the field of frame %d", addr, index);
    return FST_MISMATCH;
  }
  if (!pair->line_seen) {
    pair->line_count = 2u * block_rows(frame) * (pitch / LINE_BYTES);
    pair->line_seen = calloc(pair->line_count, 1);
    if (!pair->line_seen) {
      fprintf(stderr, "fst_model: out of memory\n");
      exit(1);
    }
  }
  line = (uint32_t)field * block_rows(frame) * (pitch / LINE_BYTES) + rel / LINE_BYTES;
  if (!pair->line_seen[line]) pair->lines_seen++;
  pair->line_seen[line] = 1;

  result = estimate(index);
  if (!result) {
    fst_msg("pair of frame %d: luma planes no longer known", index);
    return FST_UNKNOWN;
  }
  for (k = 0; k < 16; k++) {
    uint32_t bx = (rel % pitch) / 4u + (uint32_t)k;
    if (bx < (uint32_t)result->cols) expect[k] = result->record[field][row * result->cols + bx];
  }
  if (expect16) memcpy(expect16, expect, sizeof expect);
  if (pair_bad(index)) {
    fst_msg("field write at 0x%08x of a bad pair, contents open", addr);
    return FST_UNKNOWN;
  }
  return compare(line16, expect, addr, index);
}

/* The oldest pair still being estimated that reads the slot as A (side 0) or B (side 1) */
static int reading_pair(int slot, int side_a, int side_b) {
  int index;
  for (index = 1; index < fst_m.frame_count; index++) {
    const pair_state_t *pair;
    if (!estimated(index)) continue;
    pair = pair_state(index);
    if (pair->record_seen) continue;
    if (side_a && fst_m.frames[index - 1].slot == slot) return index;
    if (side_b && fst_m.frames[index].slot == slot) return index;
  }
  return -1;
}

/* Search-window reads of either plane, statistics reads of B and temporal reads of A's
 * fields belong to the estimation. Other reads on ID 7 are the planner's. */
int fst_me_read_error(int id, int slot, uint32_t offset) {
  int index = -1;
  if (id == 6 && offset < WS_BSTAT_OFS) {
    index = reading_pair(slot, 1, 1);
  } else if (id == 7 && offset >= WS_BSTAT_OFS && offset < WS_SMAP_OFS) {
    index = reading_pair(slot, 0, 1);
  } else if (id == 7 && offset >= WS_FWD_OFS && offset < WS_PREC_OFS) {
    index = reading_pair(slot, 1, 0);
    if (index >= 0 && !previous_valid(index)) index = -1;
  }
  if (index < 0) return 0;
  pair_state(index)->est_bad = 1;
  return 1;
}

void fst_me_write_error(int slot, uint32_t offset) {
  int index = slot_frame(slot);
  pair_state_t *pair;
  if (index < 0) return;
  pair = pair_state(index);
  if (offset >= WS_PREC_OFS) {
    pair->record_bad = 1;
    fst_m.frames[index].pair_flags |= PAIR_BAD;
  } else {
    pair->est_bad = 1;
  }
}

/* Bytes a finished estimation read on IDs 6 and 7 and wrote, or 0 before its pair record.
 * ID 7 carries B's statistics row and, with a valid previous field, A's field rows, once per
 * block row and in whole lines up to the row pitch. */
int fst_me_traffic(int index, uint32_t *swin, uint32_t *field, uint32_t *writes) {
  const fst_frame_t *frame;
  uint32_t row_bytes;
  *swin = 0;
  *field = 0;
  *writes = 0;
  if (index < 1 || index >= pair_cap || !pairs[index].record_seen) return 0;
  frame = &fst_m.frames[index];
  *swin = 2u * (frame->cfg.height / 2u) * round_up64(frame->cfg.width / 2u);
  row_bytes = round_up64(2u * (frame->cfg.width / 16u));
  if (previous_valid(index)) row_bytes += (uint32_t)field_count() * field_pitch(frame);
  *field = block_rows(frame) * row_bytes;
  *writes = (uint32_t)field_count() * block_rows(frame) * field_pitch(frame) + LINE_BYTES;
  return 1;
}

/* A pair has field writes but no pair record yet */
int fst_me_open(void) {
  int index;
  for (index = 0; index < pair_cap && index < fst_m.frame_count; index++)
    if (pairs[index].lines_seen && !pairs[index].record_seen) return 1;
  return 0;
}
