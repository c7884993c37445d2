/* Forestay-FRC reference model, luma decimator, statistics and workspace writes */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fst_model_int.h"

static uint32_t round_up64(uint32_t bytes) { return (bytes + 63u) & ~63u; }

void fst_decim_free(fst_decim_t *decim) {
  free(decim->plane);
  free(decim->bstat);
  memset(decim, 0, sizeof *decim);
}

unsigned int fst_model_luma10(unsigned int pix) {
  uint32_t b = pix & 0x3FFu;
  uint32_t g = (pix >> 10) & 0x3FFu;
  uint32_t r = (pix >> 20) & 0x3FFu;
  return (77u * r + 150u * g + 29u * b + 128u) >> 8;
}

/* Even rows only, with failed ingest beats read as zero */
static void build_plane(const fst_frame_t *frame, fst_decim_t *decim) {
  uint32_t width = frame->cfg.width;
  uint32_t u;
  uint32_t v;
  size_t i;
  uint32_t *row = malloc(width * sizeof(uint32_t));
  if (!row) {
    fprintf(stderr, "fst_model: out of memory\n");
    exit(1);
  }

  for (v = 0; v < decim->plane_h; v++) {
    uint32_t y = 2u * v;
    memcpy(row, frame->pix + (size_t)y * width, width * sizeof(uint32_t));
    for (i = 0; i < frame->ingest_err.count; i++) {
      uint64_t rel = (uint64_t)(uint32_t)(frame->ingest_err.addr[i] - frame->base);
      uint32_t x0;
      uint32_t x;
      if (frame->stride == 0 || rel / frame->stride != y) continue;
      x0 = (uint32_t)(rel % frame->stride) / 4u;
      for (x = x0; x < x0 + 8u && x < width; x++) row[x] = 0;
    }
    for (u = 0; u < decim->plane_w; u++) {
      uint32_t y0 = fst_model_luma10(row[2u * u]);
      uint32_t y1 = fst_model_luma10(row[2u * u + 1u]);
      decim->plane[(size_t)v * decim->plane_w + u] = (uint8_t)((y0 + y1) >> 3);
    }
  }
  free(row);
}

static void compute(int index) {
  fst_frame_t *frame = &fst_m.frames[index];
  fst_decim_t *decim = &frame->decim;
  const fst_frame_t *prev = index > 0 ? &fst_m.frames[index - 1] : NULL;
  const fst_decim_t *prev_decim = NULL;
  uint8_t *prev_plane = NULL;
  uint32_t hist_prev[16];
  uint32_t n;
  uint32_t bx;
  uint32_t by;
  uint32_t u;
  uint32_t v;
  size_t i;
  int prev_valid;

  if (prev && prev->cfg.width == frame->cfg.width && prev->cfg.height == frame->cfg.height &&
      !prev->bus_bad && !prev->record_bad)
    prev_decim = fst_decim_get(index - 1);
  prev_valid = prev_decim != NULL;

  fst_decim_free(decim);
  decim->plane_w = frame->cfg.width / 2u;
  decim->plane_h = frame->cfg.height / 2u;
  decim->luma_pitch = round_up64(decim->plane_w);
  decim->block_cols = frame->cfg.width / 16u;
  decim->block_rows = (frame->cfg.height + 15u) / 16u;
  decim->bstat_pitch = round_up64(2u * decim->block_cols);
  n = decim->plane_w * decim->plane_h;
  decim->plane = calloc(n, 1);
  decim->bstat = calloc((size_t)decim->block_cols * decim->block_rows, sizeof(uint16_t));
  if (!decim->plane || !decim->bstat) {
    fprintf(stderr, "fst_model: out of memory\n");
    exit(1);
  }
  build_plane(frame, decim);

  /* previous plane as read, failed beats as zero */
  if (prev_valid) {
    prev_plane = malloc(n);
    if (!prev_plane) {
      fprintf(stderr, "fst_model: out of memory\n");
      exit(1);
    }
    memcpy(prev_plane, prev_decim->plane, n);
    for (i = 0; i < frame->prev_err.count; i++) {
      uint32_t offset = frame->prev_err.addr[i];
      uint32_t row = offset / decim->luma_pitch;
      uint32_t col = offset % decim->luma_pitch;
      if (offset >= WS_BSTAT_OFS || row >= decim->plane_h) continue;
      for (u = col; u < col + 32u && u < decim->plane_w; u++)
        prev_plane[(size_t)row * decim->plane_w + u] = 0;
    }
    /* previous histogram as read back from its record, failed beats as zero */
    memcpy(hist_prev, prev_decim->hist, sizeof hist_prev);
    for (i = 0; i < frame->prev_err.count; i++) {
      uint32_t offset = frame->prev_err.addr[i];
      if (offset >= WS_FREC_OFS + 64u && offset < WS_FREC_OFS + 128u)
        memset(hist_prev + (offset - WS_FREC_OFS - 64u) / 4u, 0, 32);
    }
  }

  /* histogram */
  for (i = 0; i < n; i++) decim->hist[decim->plane[i] >> 4]++;

  /* block statistics */
  for (by = 0; by < decim->block_rows; by++) {
    for (bx = 0; bx < decim->block_cols; bx++) {
      uint32_t sad = 0;
      uint16_t word;
      if (prev_valid) {
        for (v = 8u * by; v < 8u * by + 8u && v < decim->plane_h; v++) {
          for (u = 8u * bx; u < 8u * bx + 8u; u++) {
            size_t at = (size_t)v * decim->plane_w + u;
            int diff = (int)decim->plane[at] - (int)prev_plane[at];
            sad += (uint32_t)(diff < 0 ? -diff : diff);
          }
        }
      }
      word = (uint16_t)(sad & 0x3FFFu);
      if (prev_valid && sad <= frame->cfg.static_thresh) {
        word |= 0x8000u;
        decim->static_count++;
      }
      decim->bstat[(size_t)by * decim->block_cols + bx] = word;
      decim->frame_sad += sad;
    }
  }

  /* frame flags */
  if (prev_valid) {
    uint64_t threshold = (frame->cfg.cadence_ctrl >> 16) & 0xFFu;
    for (i = 0; i < 16; i++)
      decim->hist_diff += hist_prev[i] > decim->hist[i] ? hist_prev[i] - decim->hist[i]
                                                         : decim->hist[i] - hist_prev[i];
    decim->flags |= FREC_PREV;
    if (!frame->bus_bad) {
      if (256u * (uint64_t)decim->hist_diff > (uint64_t)frame->cfg.scene_thresh * n)
        decim->flags |= FREC_SCENE_CUT;
      if (16u * (uint64_t)decim->frame_sad <= threshold * n) decim->flags |= FREC_REPEAT;
    }
  }
  if (frame->bus_bad) decim->flags |= FREC_BAD;

  free(prev_plane);
  decim->valid = 1;
  frame->decim_dirty = 0;
}

const fst_decim_t *fst_decim_get(int index) {
  fst_frame_t *frame;
  if (index < 0 || index >= fst_m.frame_count) return NULL;
  frame = &fst_m.frames[index];
  if (frame->decim.valid && !frame->decim_dirty) return &frame->decim;
  if (!frame->pix) {
    fst_msg("frame %d: pixels no longer held", index);
    return frame->decim.valid ? &frame->decim : NULL;
  }
  compute(index);
  return &frame->decim;
}

int fst_model_frame_stat(int index, unsigned int *flags, unsigned int *frame_sad) {
  const fst_decim_t *decim = fst_decim_get(index);
  if (!decim) return FST_UNKNOWN;
  *flags = decim->flags | (fst_m.frames[index].record_bad ? FREC_BAD : 0u);
  *frame_sad = decim->frame_sad;
  return FST_OK;
}

static void put32(uint8_t *bytes, uint32_t value) {
  bytes[0] = (uint8_t)value;
  bytes[1] = (uint8_t)(value >> 8);
  bytes[2] = (uint8_t)(value >> 16);
  bytes[3] = (uint8_t)(value >> 24);
}

/* Expected 64-byte line at offset inside the frame's slot */
int fst_decim_line(int index, uint32_t offset, uint32_t *line16) {
  const fst_decim_t *decim = fst_decim_get(index);
  uint8_t bytes[64];
  uint32_t k;

  if (!decim || (offset & 63u)) return FST_UNKNOWN;
  memset(bytes, 0, sizeof bytes);

  if (offset < WS_BSTAT_OFS) {
    uint32_t row = offset / decim->luma_pitch;
    uint32_t col = offset % decim->luma_pitch;
    if (row >= decim->plane_h) return FST_UNKNOWN;
    for (k = 0; k < 64; k++)
      if (col + k < decim->plane_w)
        bytes[k] = decim->plane[(size_t)row * decim->plane_w + col + k];
  } else if (offset < WS_SMAP_OFS) {
    uint32_t rel = offset - WS_BSTAT_OFS;
    uint32_t row = rel / decim->bstat_pitch;
    uint32_t col = rel % decim->bstat_pitch;
    if (row >= decim->block_rows) return FST_UNKNOWN;
    for (k = 0; k < 64; k += 2) {
      uint32_t bx = (col + k) / 2u;
      if (bx < decim->block_cols) {
        uint16_t word = decim->bstat[(size_t)row * decim->block_cols + bx];
        bytes[k] = (uint8_t)word;
        bytes[k + 1] = (uint8_t)(word >> 8);
      }
    }
  } else if (offset < WS_FREC_OFS) {
    uint32_t row = (offset - WS_SMAP_OFS) / 64u;
    uint32_t bx;
    if (row >= decim->block_rows) return FST_UNKNOWN;
    for (bx = 0; bx < decim->block_cols; bx++)
      if (decim->bstat[(size_t)row * decim->block_cols + bx] & 0x8000u)
        bytes[bx / 8u] |= (uint8_t)(1u << (bx % 8u));
  } else if (offset == WS_FREC_OFS) {
    put32(bytes + 0, decim->flags);
    put32(bytes + 4, decim->frame_sad);
    put32(bytes + 8, decim->static_count);
    put32(bytes + 12, decim->hist_diff);
  } else if (offset == WS_FREC_OFS + 64u) {
    for (k = 0; k < 16; k++) put32(bytes + 4u * k, decim->hist[k]);
  } else {
    return FST_UNKNOWN;
  }

  for (k = 0; k < 16; k++)
    line16[k] = (uint32_t)bytes[4 * k] | ((uint32_t)bytes[4 * k + 1] << 8) |
                ((uint32_t)bytes[4 * k + 2] << 16) | ((uint32_t)bytes[4 * k + 3] << 24);
  return FST_OK;
}

/* Oldest frame whose ingest is not done */
static int ingest_frame(void) {
  int index;
  for (index = 0; index < fst_m.frame_count; index++)
    if (!fst_m.frames[index].ingest_done) return index;
  return -1;
}

static int split_ws(uint32_t addr, int *slot, uint32_t *offset) {
  uint32_t rel = addr - fst_m.ws_base;
  if (rel >= NUM_SLOTS * WS_SLOT_SIZE) return 0;
  *slot = (int)(rel / WS_SLOT_SIZE);
  *offset = rel % WS_SLOT_SIZE;
  return 1;
}

int fst_model_check_write(unsigned int addr, const unsigned int *line16, unsigned int *expect16) {
  uint32_t expect[16];
  uint32_t offset;
  int slot;
  int index;
  int k;
  fst_frame_t *frame;

  fst_m.msg[0] = '\0';
  if (expect16) memset(expect16, 0, 16 * sizeof *expect16);
  if (!split_ws(addr, &slot, &offset)) {
    fst_msg("write at 0x%08x lies outside the workspace", addr);
    return FST_MISMATCH;
  }
  if (offset >= WS_FWD_OFS) return fst_me_check_write(addr, slot, offset, line16, expect16);

  fst_m.writes_seen = 1;
  index = ingest_frame();
  if (index < 0) {
    fst_msg("decimator write at 0x%08x with no frame being ingested", addr);
    return FST_MISMATCH;
  }
  frame = &fst_m.frames[index];
  if (frame->slot < 0) {
    /* frames from the current A on are unretired, so their slots are held */
    int other = fst_m.started && fst_m.a < index ? fst_m.a : 0;
    for (; other < index; other++)
      if (fst_m.frames[other].slot == slot) break;
    frame->slot = slot;
    if (other < index) {
      fst_msg("frame %d ingested into slot %d, which still holds frame %d", index, slot, other);
      return FST_MISMATCH;
    }
  } else if (frame->slot != slot) {
    fst_msg("frame %d (seq %u) is in slot %d but wrote slot %d at 0x%08x", index, frame->seq,
            frame->slot, slot, addr);
    return FST_MISMATCH;
  }

  if (fst_decim_line(index, offset, expect) != FST_OK) {
    fst_msg("frame %d wrote 0x%08x, offset 0x%06x, outside its plane and statistics", index,
            addr, offset);
    return FST_MISMATCH;
  }
  if (expect16) memcpy(expect16, expect, sizeof expect);
  if (offset == WS_FREC_OFS) frame->frec_seen |= 1u;
  if (offset == WS_FREC_OFS + 64u) frame->frec_seen |= 2u;
  if (frame->frec_seen == 3u) frame->ingest_done = 1;

  for (k = 0; k < 16; k++) {
    if (line16[k] != expect[k]) {
      fst_msg("frame %d (seq %u) offset 0x%06x word %d: 0x%08x, expected 0x%08x", index,
              frame->seq, offset, k, line16[k], expect[k]);
      return FST_MISMATCH;
    }
  }
  return FST_OK;
}

/* Bus errors */
void fst_model_read_error(int id, unsigned int addr, int persistent, int out_number) {
  uint32_t line = addr & ~63u;

  if (id >= 0 && id <= 3) {
    if (persistent) {
      fst_addr_add(&fst_m.tile_bad, line);
    } else if (fst_m.out_count > 0) {
      unsigned int number = out_number < 0 ? fst_m.out_count - 1u : (unsigned int)out_number;
      fst_out_rec_t *rec = &fst_m.out[number % OUT_RING];
      if (rec->valid && rec->number == number) fst_addr_add(&rec->tile_err, line);
    }
    fst_err_event(ERR_TILE_READ, line, id, 0, 1);
    return;
  }

  if (id == 4) {
    int index;
    for (index = 0; index < fst_m.frame_count; index++) {
      fst_frame_t *frame = &fst_m.frames[index];
      uint64_t rel = (uint64_t)(uint32_t)(addr - frame->base);
      if (frame->ingest_done) continue;
      if (rel < (uint64_t)frame->stride * frame->cfg.height) {
        fst_addr_add(&frame->ingest_err, addr & ~31u);
        frame->bus_bad = 1;
        frame->decim_dirty = 1;
        break;
      }
    }
    if (index == fst_m.frame_count)
      fst_msg("ingest read error at 0x%08x matches no frame being ingested", addr);
    fst_err_event(ERR_INGEST, line, id, 0, 1);
    return;
  }

  if (id == 5) {
    int index = ingest_frame();
    int slot;
    uint32_t offset;
    if (index >= 0 && split_ws(addr, &slot, &offset)) {
      fst_frame_t *frame = &fst_m.frames[index];
      fst_addr_add(&frame->prev_err, offset & ~31u);
      frame->bus_bad = 1;
      frame->decim_dirty = 1;
    } else {
      fst_msg("previous-plane read error at 0x%08x matches no frame being ingested", addr);
    }
    fst_err_event(ERR_INGEST, line, id, 0, 1);
    return;
  }

  /* search window and field reads: the pair being estimated, unless the planner read it */
  {
    int slot;
    uint32_t offset;
    if (split_ws(addr, &slot, &offset)) fst_me_read_error(id, slot, offset);
  }
  fst_err_event(ERR_EST, line, id, 0, 1);
}

void fst_model_write_error(unsigned int addr) {
  int slot;
  uint32_t offset;
  int index;
  if (!split_ws(addr, &slot, &offset)) {
    fst_err_event(ERR_INGEST, addr, 0, 1, 1);
    return;
  }
  if (offset >= WS_FWD_OFS) {
    fst_me_write_error(slot, offset);
    fst_err_event(ERR_EST, addr, 0, 1, 1);
    return;
  }
  /* an error on the record itself cannot reach the record */
  for (index = fst_m.frame_count - 1; index >= 0; index--) {
    fst_frame_t *frame = &fst_m.frames[index];
    if (frame->slot == slot) {
      if (offset >= WS_FREC_OFS) {
        frame->record_bad = 1;
      } else {
        frame->bus_bad = 1;
        frame->decim_dirty = 1;
      }
      break;
    }
  }
  fst_err_event(ERR_INGEST, addr, 0, 1, 1);
}

int fst_model_expected_line(int index, unsigned int offset, unsigned int *line16) {
  return fst_decim_line(index, offset, line16);
}

int fst_model_frame_slot(int index) {
  if (index < 0 || index >= fst_m.frame_count) return -1;
  return fst_m.frames[index].slot;
}

/* Bytes one frame's ingest reads on IDs 4 and 5 and writes */
void fst_decim_traffic(int index, uint32_t *ingest, uint32_t *prev, uint32_t *writes) {
  const fst_frame_t *frame = &fst_m.frames[index];
  const fst_frame_t *before = index > 0 ? &fst_m.frames[index - 1] : NULL;
  uint32_t width = frame->cfg.width;
  uint32_t height = frame->cfg.height;
  uint32_t luma_pitch = round_up64(width / 2u);
  uint32_t block_rows = (height + 15u) / 16u;
  uint32_t luma_bytes = height / 2u * luma_pitch;

  *ingest = 2u * width * height;
  *prev = 0;
  if (before && before->cfg.width == width && before->cfg.height == height && !before->bus_bad &&
      !before->record_bad)
    *prev = 64u + luma_bytes;
  *writes = luma_bytes + block_rows * round_up64(2u * (width / 16u)) + block_rows * 64u + 128u;
}
