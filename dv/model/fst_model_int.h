/* Forestay-FRC reference model, state shared between its parts */
#ifndef FST_MODEL_INT_H
#define FST_MODEL_INT_H

#include <stdint.h>
#include <stddef.h>

#include "fst_model.h"

/* Register map */
#define REG_ID 0x000u
#define REG_BUILD 0x004u
#define REG_CTRL 0x008u
#define REG_STATUS 0x00Cu
#define REG_IRQ_STATUS 0x010u
#define REG_IRQ_ENABLE 0x014u
#define REG_ERR_STATUS 0x018u
#define REG_ERR_FIRST 0x01Cu
#define REG_ERR_ADDR 0x020u
#define REG_WS_BASE 0x024u
#define REG_DESC_BASE 0x040u
#define REG_DESC_STRIDE 0x044u
#define REG_DESC_PTS_LO 0x048u
#define REG_DESC_PTS_HI 0x04Cu
#define REG_DESC_POST 0x050u
#define REG_QUEUE_STATUS 0x054u
#define REG_RETIRE_COUNT 0x058u
#define REG_FRAME_SIZE 0x080u
#define REG_IN_PERIOD 0x084u
#define REG_SEARCH_RANGE 0x088u
#define REG_ME_THRESH 0x08Cu
#define REG_STATIC_THRESH 0x090u
#define REG_SCENE_THRESH 0x094u
#define REG_CADENCE_CTRL 0x098u
#define REG_PTS_GAP 0x09Cu
#define REG_OUT_PERIOD 0x0C0u
#define REG_MODE_CTRL 0x0C4u
#define REG_FALLBACK_CTRL 0x0C8u
#define REG_POWER_CTRL 0x0CCu
#define REG_OUT_COUNT 0x100u
#define REG_OUT_SEQ 0x104u
#define REG_OUT_PHASE 0x108u
#define REG_OUT_FLAGS 0x10Cu
#define REG_OUT_SIZE 0x110u
#define REG_CYCLE_COUNT 0x140u
#define REG_RD_BYTES_TILE 0x14Cu
#define REG_RD_BYTES_INGEST 0x150u
#define REG_RD_BYTES_PREV 0x154u
#define REG_RD_BYTES_SWIN 0x158u
#define REG_RD_BYTES_FIELD 0x15Cu
#define REG_WR_BYTES 0x160u
#define REG_RD_BYTES_PLAN 0x164u
#define REG_FRAME_STAT 0x180u
#define REG_FRAME_SAD 0x184u

#define ID_VALUE 0x46535401u

/* Interrupt and error bits */
#define IRQ_OUT_FRAME 0
#define IRQ_RETIRE 1
#define IRQ_ERROR 2
#define IRQ_DISCONT 3
#define IRQ_SCENE_CUT 4
#define IRQ_CADENCE 5
#define NUM_IRQ 6

#define ERR_QUEUE_FULL 0
#define ERR_MISALIGNED 1
#define ERR_UNDERSIZED 2
#define ERR_BAD_SIZE 3
#define ERR_PTS 4
#define ERR_TILE_READ 5
#define ERR_INGEST 6
#define ERR_EST 7
#define NUM_ERR 8

/* Output record flags */
#define OFLAG_LONE 0x01u
#define OFLAG_HOLD 0x02u
#define OFLAG_NO_FIELD 0x04u
#define OFLAG_BAD 0x08u
#define OFLAG_SIZE_BOUNDARY 0x10u
#define OFLAG_ADVANCE 0x20u
#define OFLAG_NEXT_INGESTED 0x40u
#define OFLAG_PAIR_READY 0x80u
#define OFLAG_CUT 0x100u
#define OFLAG_FADE_SHIFT 16

/* Frame record flags */
#define FREC_BAD 0x1u
#define FREC_PREV 0x2u
#define FREC_SCENE_CUT 0x4u
#define FREC_REPEAT 0x8u

/* Workspace layout */
#define NUM_SLOTS 5
#define WS_LUMA_OFS 0x000000u
#define WS_BSTAT_OFS 0x200000u
#define WS_SMAP_OFS 0x220000u
#define WS_FREC_OFS 0x224000u
#define WS_FWD_OFS 0x228000u
#define WS_BWD_OFS 0x248000u
#define WS_PREC_OFS 0x268000u
#define WS_SLOT_SIZE 0x280000u

#define QUEUE_DEPTH 4
#define PTS_MASK ((UINT64_C(1) << 33) - 1)
#define TIME_MASK ((UINT64_C(1) << 49) - 1)
#define OUT_RING 16

/* Interpolation modes */
#define MODE_AUTO 0
#define MODE_AVERAGE 1
#define MODE_STATIC_MED 2
#define MODE_DYN_MED 3
#define MODE_CASC_MED 4
#define MODE_SOFT 5
#define MODE_BLEND 6
#define MODE_REPEAT 7
#define MODE_SIDE_A 8
#define MODE_SIDE_B 9

/* Field record classes */
#define CLASS_NORMAL 0
#define CLASS_COVERED 1
#define CLASS_UNCOVERED 2
#define CLASS_UNRELIABLE 3

/* Planner output for one output block */
typedef struct {
  int vx;
  int vy;
  int mode;
  int side;
} fst_block_plan_t;

/* Fallback and power settings */
#define FADE_FULL 256
#define FALLBACK_ENABLE 0x1u
#define POWER_SKIP_STATIC 0x2u
#define POWER_SKIP_REPEAT 0x4u

/* Whole output frames copied from one side */
#define FST_COPY_NONE 0
#define FST_COPY_A 1
#define FST_COPY_B 2

/* Field record static bit */
#define RECORD_STATIC 0x40000u

/* Pair record bits */
#define PAIR_BAD 0x1u
#define PAIR_FIELD_VALID 0x2u

/* Estimator and post-processor output of one block of one field */
typedef struct {
  int vx;
  int vy;
  int sad;
  int path;
} fst_me_vec_t;

/* Inputs of one pair estimation. prev is NULL without a valid previous field set, and
 * prev[1] may be NULL without BIDIR_EN. */
typedef struct {
  const uint8_t *plane[2];
  size_t plane_pitch;
  const uint16_t *bstat;
  size_t bstat_pitch;
  const uint32_t *prev[2];
  size_t prev_pitch;
  int width;
  int height;
  int range_x;
  int range_y;
  int me_thresh;
  int bidir_en;
} fst_me_input_t;

/* Raw and final fields of one pair, field 0 forward and 1 backward */
typedef struct {
  int width;
  int height;
  int cols;
  int rows;
  int bidir_en;
  fst_me_vec_t *raw[2];
  uint32_t *row_candidates[2];
  uint32_t *record[2];
  uint8_t *static_block;
  uint32_t unreliable;
  uint32_t confidence_sum;
} fst_me_result_t;

/* Projection plan of one pair at one phase */
typedef struct {
  int width;
  int height;
  int cols;
  int rows;
  uint32_t alpha;
  int fade;
  uint32_t weight_a;
  uint32_t weight_b;
  int policy;
  int cmf_en;
  fst_block_plan_t *block;
  uint8_t *substitute;
  uint8_t *copy;
  uint32_t *charge;
} fst_plan_t;

/* Frame settings copied at post */
typedef struct {
  uint32_t width;
  uint32_t height;
  uint32_t in_period;
  uint32_t search_range;
  uint32_t me_thresh;
  uint32_t static_thresh;
  uint32_t scene_thresh;
  uint32_t cadence_ctrl;
  uint32_t pts_gap;
} fst_frame_cfg_t;

/* Decimator results of one frame */
typedef struct {
  int valid;
  uint32_t plane_w;
  uint32_t plane_h;
  uint32_t luma_pitch;
  uint32_t block_cols;
  uint32_t block_rows;
  uint32_t bstat_pitch;
  uint8_t *plane;
  uint16_t *bstat;
  uint32_t flags;
  uint32_t frame_sad;
  uint32_t static_count;
  uint32_t hist_diff;
  uint32_t hist[16];
} fst_decim_t;

/* Growable list of addresses */
typedef struct {
  uint32_t *addr;
  size_t count;
  size_t cap;
} fst_addr_list_t;

/* One accepted descriptor */
typedef struct {
  uint32_t seq;
  uint32_t base;
  uint32_t stride;
  uint64_t pts;
  uint64_t used_pts;
  int pts_error;
  int discont;
  fst_frame_cfg_t cfg;
  uint32_t *pix;

  int slot;
  int ingest_done;
  unsigned frec_seen;
  int bus_bad;
  int record_bad;
  fst_addr_list_t ingest_err;
  fst_addr_list_t prev_err;
  int decim_dirty;
  fst_decim_t decim;

  /* pair that ends with this frame */
  uint32_t pair_flags;
  uint32_t field_base;
} fst_frame_t;

/* One output frame start */
typedef struct {
  int valid;
  uint32_t number;
  int a;
  int b;
  uint32_t seq_a;
  uint32_t seq_b;
  uint32_t phase;
  uint32_t flags;
  uint32_t width;
  uint32_t height;
  uint32_t out_period;
  uint32_t mode_ctrl;
  uint32_t fallback_ctrl;
  uint32_t power_ctrl;
  int fade;
  int copy;
  fst_addr_list_t tile_err;
  fst_plan_t *plan;
} fst_out_rec_t;

typedef struct {
  /* build */
  int cadence_en;
  int bidir_en;
  int cmf_en;
  int max_width;
  int max_height;

  /* registers */
  uint32_t ctrl;
  uint32_t irq_enable;
  uint32_t ws_base;
  uint32_t desc_base;
  uint32_t desc_stride;
  uint32_t desc_pts_lo;
  uint32_t desc_pts_hi;
  fst_frame_cfg_t cfg;
  uint32_t out_period;
  uint32_t mode_ctrl;
  uint32_t fallback_ctrl;
  uint32_t power_ctrl;

  uint32_t err_first;
  uint32_t err_addr;

  /* queue */
  int level;
  uint32_t next_seq;

  /* frames */
  fst_frame_t *frames;
  int frame_count;
  int frame_cap;
  uint64_t offset;

  /* timeline */
  int strict;
  int started;
  int a;
  uint64_t time;
  int known_ingested;
  int known_ready;
  uint32_t out_count;
  fst_out_rec_t out[OUT_RING];

  /* fallback fade level F, 0 to 256 */
  int fade;

  /* decimator writes seen since reset, so ingest completion is visible */
  int writes_seen;

  /* errors without a frame */
  fst_addr_list_t tile_bad;

  char msg[512];
} fst_model_t;

extern fst_model_t fst_m;

/* shared helpers */
void fst_msg(const char *fmt, ...);
void fst_addr_add(fst_addr_list_t *list, uint32_t addr);
int fst_addr_has(const fst_addr_list_t *list, uint32_t addr);
void fst_addr_free(fst_addr_list_t *list);

/* memory image */
void fst_mem_clear(void);
uint32_t fst_mem_word(uint32_t addr);

/* registers */
void fst_regs_reset(void);
void fst_err_event(int cause, uint32_t addr, int id, int write, int pending);
void fst_irq_event(int bit, int pending);
void fst_regs_out_started(int advanced);
void fst_regs_frame_accepted(int index);

/* fallback */
void fst_fallback_out_start(fst_out_rec_t *rec);

/* scheduler */
void fst_sched_reset(void);
int fst_sched_accept(uint32_t seq);
int fst_sched_ingested_hint(int index);

/* decimator */
void fst_decim_free(fst_decim_t *decim);
const fst_decim_t *fst_decim_get(int index);
int fst_decim_line(int index, uint32_t offset, uint32_t *line16);
void fst_decim_traffic(int index, uint32_t *ingest, uint32_t *prev, uint32_t *writes);

/* output */
const fst_out_rec_t *fst_out_rec(unsigned int number);
uint32_t fst_out_pixel_of(const fst_out_rec_t *rec, int x, int y, int *undefined);
int fst_block_mode(const fst_block_plan_t *block, uint32_t alpha, int cmf_en);
int fst_block_mode_weighted(const fst_block_plan_t *block, uint32_t weight_a, uint32_t weight_b,
                            int cmf_en);
int fst_disp_weighted(int v, uint32_t weight);
void fst_block_choice(int policy, int block_class, int confidence, int conf_thresh,
                      fst_block_plan_t *block);
uint32_t fst_out_source(const fst_out_rec_t *rec, int index, int x, int y, int *undefined);
uint32_t fst_interp_pixel(const unsigned int *frame_a, const unsigned int *frame_b, int width,
                          int height, const fst_block_plan_t *plan, uint32_t alpha, int cmf_en,
                          int x, int y);

/* motion estimation and post-processing */
fst_me_result_t *fst_me_estimate(const fst_me_input_t *input);
void fst_me_free(fst_me_result_t *result);
void fst_vpp_run(fst_me_result_t *result);
void fst_me_reset(void);
int fst_me_check_write(uint32_t addr, int slot, uint32_t offset, const uint32_t *line16,
                       uint32_t *expect16);
int fst_me_read_error(int id, int slot, uint32_t offset);
void fst_me_write_error(int slot, uint32_t offset);
int fst_me_traffic(int index, uint32_t *swin, uint32_t *field, uint32_t *writes);
int fst_me_open(void);

/* projection planner */
fst_plan_t *fst_plan_build(const uint32_t *forward, const uint32_t *backward, size_t pitch_words,
                           int width, int height, uint32_t alpha, int fade, int policy,
                           int threshold, int skip_static, int bidir_en, int cmf_en);
fst_plan_t *fst_plan_build_memory(uint32_t slot_base, int width, int height, uint32_t alpha,
                                  int fade, int policy, int threshold, int skip_static,
                                  int bidir_en, int cmf_en);
void fst_plan_free(fst_plan_t *plan);
void fst_plan_out_start(fst_out_rec_t *rec);
uint32_t fst_plan_out_pixel(const fst_out_rec_t *rec, int x, int y, int *undefined);

#endif
