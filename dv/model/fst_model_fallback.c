/* Forestay-FRC reference model, reliability fallback and whole-frame copies */
#include "fst_model_int.h"

#define PAIR_UNRELIABLE_WORD 1
#define PAIR_CONFIDENCE_WORD 2

static int frame_cut(int index) {
  unsigned int flags;
  unsigned int sad;
  if (fst_model_frame_stat(index, &flags, &sad) != FST_OK) return 0;
  return (flags & FREC_SCENE_CUT) && !(flags & FREC_BAD);
}

/* Rule 2 on the pair record as the block wrote it */
static int step_fade(int fade, const fst_out_rec_t *rec) {
  const fst_frame_t *frame_b = &fst_m.frames[rec->b];
  uint32_t record = frame_b->field_base + WS_PREC_OFS;
  uint64_t unreliable = fst_mem_word(record + 4u * PAIR_UNRELIABLE_WORD);
  uint64_t confidence = fst_mem_word(record + 4u * PAIR_CONFIDENCE_WORD);
  uint64_t blocks = (uint64_t)(rec->width / 16u) * ((rec->height + 15u) / 16u);
  uint64_t low = (rec->fallback_ctrl >> 16) & 0xFFu;
  uint64_t high = rec->fallback_ctrl >> 24;
  int step = (int)((rec->fallback_ctrl >> 8) & 0xFFu);

  if (4u * unreliable > blocks || confidence < low * blocks) return fade > step ? fade - step : 0;
  if (confidence >= high * blocks) return fade + step < FADE_FULL ? fade + step : FADE_FULL;
  return fade;
}

void fst_fallback_out_start(fst_out_rec_t *rec) {
  int lone = (rec->flags & OFLAG_LONE) != 0;

  rec->copy = FST_COPY_NONE;
  if (!(rec->fallback_ctrl & FALLBACK_ENABLE)) {
    fst_m.fade = FADE_FULL;
  } else if (!lone && frame_cut(rec->b)) {
    fst_m.fade = 0;
    rec->flags |= OFLAG_CUT;
    rec->copy = rec->phase < 0x8000u ? FST_COPY_A : FST_COPY_B;
  } else if (!lone && !(rec->flags & OFLAG_NO_FIELD)) {
    fst_m.fade = step_fade(fst_m.fade, rec);
  }

  rec->fade = fst_m.fade;
  rec->flags |= (uint32_t)rec->fade << OFLAG_FADE_SHIFT;
  if (!lone && rec->copy == FST_COPY_NONE && rec->phase == 0 &&
      (rec->power_ctrl & POWER_SKIP_REPEAT))
    rec->copy = FST_COPY_A;
}
