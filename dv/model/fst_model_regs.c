/* Forestay-FRC reference model, register block and descriptor queue */
#include <string.h>

#include "fst_model_int.h"

#define ERR_FIRST_KNOWN 0
#define ERR_FIRST_UNKNOWN 1
#define ERR_FIRST_SETTLE 2

/* Interrupt and error bits. The base value follows every event and W1C exactly as if
 * events were instant. An event that happens at a time the model cannot see is pending
 * until fst_model_settle, and a W1C of a pending bit leaves it ambiguous. */
typedef struct {
  uint32_t value;
  uint32_t known;
  uint32_t pending;
  uint32_t ambiguous;
} bitset_t;

static bitset_t irq_bits;
static bitset_t err_bits;
static int err_first_state;
static int first_is_bus;
static uint32_t out_count_at_mark;
static uint32_t retire_at_mark;
static int scene_from;
static int settled_count;

/* Ingest and estimation traffic counters, exact at quiet points while no clear raced an
 * ingest or an estimation. Pairs count once their pair record has been seen. */
#define TRAFFIC_INGEST 0
#define TRAFFIC_PREV 1
#define TRAFFIC_WRITES 2
#define TRAFFIC_SWIN 3
#define TRAFFIC_FIELD 4
#define NUM_TRAFFIC 5

static int traffic_valid;
static uint32_t traffic_base[NUM_TRAFFIC];

static void traffic_totals(uint32_t *totals) {
  int index;
  memset(totals, 0, NUM_TRAFFIC * sizeof *totals);
  for (index = 0; index < fst_m.frame_count; index++) {
    uint32_t ingest;
    uint32_t prev;
    uint32_t writes;
    uint32_t swin;
    uint32_t field;
    fst_decim_traffic(index, &ingest, &prev, &writes);
    totals[TRAFFIC_INGEST] += ingest;
    totals[TRAFFIC_PREV] += prev;
    totals[TRAFFIC_WRITES] += writes;
    fst_me_traffic(index, &swin, &field, &writes);
    totals[TRAFFIC_SWIN] += swin;
    totals[TRAFFIC_FIELD] += field;
    totals[TRAFFIC_WRITES] += writes;
  }
}

static int mapped(uint32_t addr) {
  if (addr <= REG_WS_BASE) return 1;
  if (addr >= REG_DESC_BASE && addr <= REG_RETIRE_COUNT) return 1;
  if (addr >= REG_FRAME_SIZE && addr <= REG_PTS_GAP) return 1;
  if (addr >= REG_OUT_PERIOD && addr <= REG_POWER_CTRL) return 1;
  if (addr >= REG_OUT_COUNT && addr <= REG_OUT_SIZE) return 1;
  if (addr >= REG_CYCLE_COUNT && addr <= REG_RD_BYTES_PLAN) return 1;
  if (addr == REG_FRAME_STAT || addr == REG_FRAME_SAD) return 1;
  return 0;
}

static void bits_reset(bitset_t *bits, uint32_t width_mask) {
  memset(bits, 0, sizeof *bits);
  bits->known = width_mask;
}

static uint32_t bits_known(const bitset_t *bits) { return bits->known & ~bits->pending; }

static void bits_w1c(bitset_t *bits, uint32_t mask) {
  bits->value &= ~mask;
  bits->known |= mask;
  bits->ambiguous |= mask & bits->pending;
}

/* resolve one pending bit: happened says whether its event took place */
static void bits_settle(bitset_t *bits, int bit, int happened) {
  uint32_t mask = 1u << bit;
  if (!(bits->pending & mask)) return;
  if (happened) {
    bits->value |= mask;
    if (bits->ambiguous & mask)
      bits->known &= ~mask;
    else
      bits->known |= mask;
  }
  bits->pending &= ~mask;
  bits->ambiguous &= ~mask;
}

void fst_regs_reset(void) {
  fst_m.ctrl = 0;
  fst_m.irq_enable = 0;
  fst_m.ws_base = 0;
  fst_m.desc_base = 0;
  fst_m.desc_stride = 0;
  fst_m.desc_pts_lo = 0;
  fst_m.desc_pts_hi = 0;
  fst_m.cfg.width = 3840;
  fst_m.cfg.height = 2160;
  fst_m.cfg.in_period = 1500;
  fst_m.cfg.search_range = 96u | (48u << 16);
  fst_m.cfg.me_thresh = 512;
  fst_m.cfg.static_thresh = 64;
  fst_m.cfg.scene_thresh = 128;
  fst_m.cfg.cadence_ctrl = fst_m.cadence_en ? (1u | (10u << 8) | (16u << 16)) : 0u;
  fst_m.cfg.pts_gap = 90000;
  fst_m.out_period = 750u << 16;
  fst_m.mode_ctrl = 128u << 8;
  fst_m.fallback_ctrl = 1u | (32u << 8) | (64u << 16) | (160u << 24);
  fst_m.power_ctrl = 3;
  bits_reset(&irq_bits, (1u << NUM_IRQ) - 1);
  bits_reset(&err_bits, (1u << NUM_ERR) - 1);
  err_first_state = ERR_FIRST_KNOWN;
  fst_m.err_first = 0;
  fst_m.err_addr = 0;
  fst_m.level = 0;
  fst_m.next_seq = 0;
  out_count_at_mark = 0;
  retire_at_mark = 0;
  scene_from = 0;
  settled_count = 0;
  traffic_valid = 1;
  memset(traffic_base, 0, sizeof traffic_base);
}

/* Error capture */
static int status_zero_known(void) {
  return bits_known(&err_bits) == (1u << NUM_ERR) - 1 && err_bits.value == 0;
}

static int status_nonzero_known(void) { return (err_bits.value & bits_known(&err_bits)) != 0; }

/* A bus error is reported as it happens, so anything reported after it comes later. A PTS
 * error happens when the scheduler takes the frame, at a time the model cannot see. */
static void capture_first(int cause, uint32_t addr, int id, int write, int pending) {
  if (status_nonzero_known()) return;
  if (status_zero_known()) {
    fst_m.err_first = (uint32_t)(cause & 15) | ((uint32_t)(id & 7) << 4) |
                      ((uint32_t)(write & 1) << 7);
    fst_m.err_addr = addr;
    err_first_state = pending ? ERR_FIRST_SETTLE : ERR_FIRST_KNOWN;
    first_is_bus = cause != ERR_PTS;
  } else if (!(err_first_state == ERR_FIRST_SETTLE && first_is_bus && err_bits.ambiguous == 0)) {
    err_first_state = ERR_FIRST_UNKNOWN;
  }
}

void fst_err_event(int cause, uint32_t addr, int id, int write, int pending) {
  uint32_t mask = 1u << cause;
  capture_first(cause, addr, id, write, pending);
  if (pending) {
    err_bits.pending |= mask;
  } else {
    err_bits.value |= mask;
    err_bits.known |= mask;
  }
  fst_irq_event(IRQ_ERROR, pending);
}

void fst_irq_event(int bit, int pending) {
  uint32_t mask = 1u << bit;
  if (pending) {
    irq_bits.pending |= mask;
  } else {
    irq_bits.value |= mask;
    irq_bits.known |= mask;
  }
}

/* Descriptor post */
static int post(int observed_resp) {
  uint32_t causes = 0;
  uint32_t width = fst_m.cfg.width;
  uint32_t height = fst_m.cfg.height;
  int full_unknown = 0;
  int cause;

  if (fst_m.level >= QUEUE_DEPTH) causes |= 1u << ERR_QUEUE_FULL;
  if ((fst_m.desc_base & 63u) || (fst_m.desc_stride & 63u)) causes |= 1u << ERR_MISALIGNED;
  if (fst_m.desc_stride < width * 4u) causes |= 1u << ERR_UNDERSIZED;
  if ((width & 15u) || width < 64u || width > (uint32_t)fst_m.max_width || (height & 3u) ||
      height < 64u || height > (uint32_t)fst_m.max_height)
    causes |= 1u << ERR_BAD_SIZE;

  /* unknown level: an otherwise good post follows the design's answer */
  if (fst_m.level == FST_LEVEL_UNKNOWN) {
    if (causes == 0) {
      if (observed_resp == FST_RESP_SLVERR) causes |= 1u << ERR_QUEUE_FULL;
    } else {
      full_unknown = 1;
    }
  }

  if (causes == 0) {
    fst_sched_accept(fst_m.next_seq);
    fst_m.next_seq = (fst_m.next_seq + 1u) & 0xFFFFu;
    if (fst_m.ctrl & 1u)
      fst_m.level = FST_LEVEL_UNKNOWN;
    else if (fst_m.level >= 0)
      fst_m.level++;
    return FST_RESP_OKAY;
  }

  for (cause = 0; cause < NUM_ERR; cause++)
    if (causes & (1u << cause)) break;
  if (full_unknown) {
    /* QUEUE_FULL may or may not be among the causes */
    if (!status_nonzero_known()) err_first_state = ERR_FIRST_UNKNOWN;
    err_bits.value |= causes;
    err_bits.known |= causes;
    if (!(err_bits.value & err_bits.known & 1u)) err_bits.known &= ~1u;
    fst_irq_event(IRQ_ERROR, 0);
  } else {
    capture_first(cause, fst_m.desc_base, 0, 0, 0);
    err_bits.value |= causes;
    err_bits.known |= causes;
    fst_irq_event(IRQ_ERROR, 0);
  }
  if (fst_m.ctrl & 1u) fst_m.level = FST_LEVEL_UNKNOWN;
  return FST_RESP_SLVERR;
}

void fst_model_queue_level(int level) {
  fst_m.level = (level >= 0 && level <= QUEUE_DEPTH) ? level : FST_LEVEL_UNKNOWN;
}

int fst_model_reg_write(unsigned int addr, unsigned int data, unsigned int strb,
                        int observed_resp) {
  addr &= 0xFFCu;
  if (!mapped(addr)) return FST_RESP_SLVERR;
  if ((strb & 15u) != 15u) return FST_RESP_OKAY;

  switch (addr) {
    case REG_CTRL:
      if ((data & 1u) != (fst_m.ctrl & 1u)) fst_m.level = FST_LEVEL_UNKNOWN;
      fst_m.ctrl = data & 1u;
      if (data & 2u) {
        traffic_valid = settled_count == fst_m.frame_count && !fst_me_open();
        traffic_totals(traffic_base);
      }
      if (fst_m.ctrl && fst_m.frame_count > 0) irq_bits.pending |= 1u << IRQ_OUT_FRAME;
      break;
    case REG_IRQ_STATUS:
      bits_w1c(&irq_bits, data & ((1u << NUM_IRQ) - 1));
      break;
    case REG_IRQ_ENABLE:
      fst_m.irq_enable = data & ((1u << NUM_IRQ) - 1);
      break;
    case REG_ERR_STATUS:
      bits_w1c(&err_bits, data & ((1u << NUM_ERR) - 1));
      if (!status_zero_known() && !status_nonzero_known()) err_first_state = ERR_FIRST_UNKNOWN;
      break;
    case REG_WS_BASE:
      fst_m.ws_base = data & 0xFFFFF000u;
      break;
    case REG_DESC_BASE:
      fst_m.desc_base = data;
      break;
    case REG_DESC_STRIDE:
      fst_m.desc_stride = data & 0x00FFFFFFu;
      break;
    case REG_DESC_PTS_LO:
      fst_m.desc_pts_lo = data;
      break;
    case REG_DESC_PTS_HI:
      fst_m.desc_pts_hi = data & 1u;
      break;
    case REG_DESC_POST:
      return post(observed_resp);
    case REG_FRAME_SIZE:
      fst_m.cfg.width = data & 0xFFFu;
      fst_m.cfg.height = (data >> 16) & 0xFFFu;
      break;
    case REG_IN_PERIOD:
      fst_m.cfg.in_period = data & 0xFFFFFu;
      break;
    case REG_SEARCH_RANGE:
      fst_m.cfg.search_range = data & 0x003F007Fu;
      break;
    case REG_ME_THRESH:
      fst_m.cfg.me_thresh = data & 0xFFFFu;
      break;
    case REG_STATIC_THRESH:
      fst_m.cfg.static_thresh = data & 0x3FFFu;
      break;
    case REG_SCENE_THRESH:
      fst_m.cfg.scene_thresh = data & 0x1FFu;
      break;
    case REG_CADENCE_CTRL:
      if (fst_m.cadence_en) fst_m.cfg.cadence_ctrl = data & 0x00FFFF01u;
      break;
    case REG_PTS_GAP:
      fst_m.cfg.pts_gap = data;
      break;
    case REG_OUT_PERIOD:
      fst_m.out_period = data;
      break;
    case REG_MODE_CTRL:
      fst_m.mode_ctrl = data & 0xFF07u;
      break;
    case REG_FALLBACK_CTRL:
      fst_m.fallback_ctrl = data & 0xFFFFFF01u;
      break;
    case REG_POWER_CTRL:
      fst_m.power_ctrl = data & 7u;
      break;
    default:
      break;
  }
  return FST_RESP_OKAY;
}

int fst_model_reg_read(unsigned int addr, unsigned int *data, unsigned int *mask) {
  uint32_t value = 0;
  uint32_t known = 0xFFFFFFFFu;

  addr &= 0xFFCu;
  if (!mapped(addr)) {
    *data = 0;
    *mask = 0;
    return FST_RESP_SLVERR;
  }

  switch (addr) {
    case REG_ID:
      value = ID_VALUE;
      break;
    case REG_BUILD:
      value = (uint32_t)fst_m.cadence_en | ((uint32_t)fst_m.bidir_en << 1) |
              ((uint32_t)fst_m.cmf_en << 2) | (((uint32_t)fst_m.max_width / 16u & 0xFFu) << 8) |
              (((uint32_t)fst_m.max_height & 0xFFFu) << 16);
      break;
    case REG_CTRL:
      value = fst_m.ctrl;
      break;
    case REG_IRQ_STATUS:
      value = irq_bits.value;
      known = bits_known(&irq_bits) | ~((1u << NUM_IRQ) - 1);
      break;
    case REG_IRQ_ENABLE:
      value = fst_m.irq_enable;
      break;
    case REG_ERR_STATUS:
      value = err_bits.value;
      known = bits_known(&err_bits) | ~((1u << NUM_ERR) - 1);
      break;
    case REG_ERR_FIRST:
      /* valid follows ERR_STATUS, the fields hold until the next capture */
      value = fst_m.err_first & 0xFFu;
      if (status_nonzero_known()) value |= 1u << 31;
      if (err_first_state != ERR_FIRST_KNOWN) known = 0xFFFFFF00u;
      if (!status_zero_known() && !status_nonzero_known()) known &= ~(1u << 31);
      break;
    case REG_ERR_ADDR:
      value = fst_m.err_addr;
      if (err_first_state != ERR_FIRST_KNOWN) known = 0;
      break;
    case REG_WS_BASE:
      value = fst_m.ws_base;
      break;
    case REG_DESC_BASE:
      value = fst_m.desc_base;
      break;
    case REG_DESC_STRIDE:
      value = fst_m.desc_stride;
      break;
    case REG_DESC_PTS_LO:
      value = fst_m.desc_pts_lo;
      break;
    case REG_DESC_PTS_HI:
      value = fst_m.desc_pts_hi;
      break;
    case REG_QUEUE_STATUS:
      value = (fst_m.next_seq << 16) | (uint32_t)(fst_m.level > 0 ? fst_m.level : 0);
      if (fst_m.level < 0 || (fst_m.ctrl & 1u)) known &= ~7u;
      break;
    case REG_FRAME_SIZE:
      value = fst_m.cfg.width | (fst_m.cfg.height << 16);
      break;
    case REG_IN_PERIOD:
      value = fst_m.cfg.in_period;
      break;
    case REG_SEARCH_RANGE:
      value = fst_m.cfg.search_range;
      break;
    case REG_ME_THRESH:
      value = fst_m.cfg.me_thresh;
      break;
    case REG_STATIC_THRESH:
      value = fst_m.cfg.static_thresh;
      break;
    case REG_SCENE_THRESH:
      value = fst_m.cfg.scene_thresh;
      break;
    case REG_CADENCE_CTRL:
      value = fst_m.cfg.cadence_ctrl;
      break;
    case REG_PTS_GAP:
      value = fst_m.cfg.pts_gap;
      break;
    case REG_OUT_PERIOD:
      value = fst_m.out_period;
      break;
    case REG_MODE_CTRL:
      value = fst_m.mode_ctrl;
      break;
    case REG_FALLBACK_CTRL:
      value = fst_m.fallback_ctrl;
      break;
    case REG_POWER_CTRL:
      value = fst_m.power_ctrl;
      break;
    case REG_FRAME_STAT:
    case REG_FRAME_SAD:
      known = 0;
      if (fst_m.frame_count > 0 && settled_count == fst_m.frame_count) {
        unsigned int flags;
        unsigned int sad;
        if (fst_model_frame_stat(fst_m.frame_count - 1, &flags, &sad) == FST_OK) {
          value = addr == REG_FRAME_STAT ? (flags | (fst_m.frames[fst_m.frame_count - 1].seq << 16))
                                         : sad;
          known = 0xFFFFFFFFu;
        }
      }
      break;
    case REG_RD_BYTES_INGEST:
    case REG_RD_BYTES_PREV:
    case REG_RD_BYTES_SWIN:
    case REG_RD_BYTES_FIELD:
    case REG_WR_BYTES:
      known = 0;
      if (traffic_valid && settled_count == fst_m.frame_count && !fst_me_open()) {
        uint32_t totals[NUM_TRAFFIC];
        int which = addr == REG_RD_BYTES_INGEST ? TRAFFIC_INGEST
                    : addr == REG_RD_BYTES_PREV ? TRAFFIC_PREV
                    : addr == REG_RD_BYTES_SWIN ? TRAFFIC_SWIN
                    : addr == REG_RD_BYTES_FIELD ? TRAFFIC_FIELD
                                                 : TRAFFIC_WRITES;
        traffic_totals(totals);
        value = totals[which] - traffic_base[which];
        known = 0xFFFFFFFFu;
      }
      break;
    default:
      /* STATUS, RETIRE_COUNT, OUT_*, other counters and DESC_POST */
      known = addr == REG_DESC_POST ? 0xFFFFFFFFu : 0;
      break;
  }
  *data = value & known;
  *mask = known;
  return FST_RESP_OKAY;
}

/* Interrupt line */
int fst_model_irq(void) {
  uint32_t enabled = fst_m.irq_enable;
  uint32_t known = bits_known(&irq_bits);
  if (irq_bits.value & known & enabled) return 1;
  if ((enabled & ~known) == 0) return 0;
  return FST_UNKNOWN;
}

/* Hooks from the scheduler and output */
void fst_regs_out_started(int advanced) {
  irq_bits.pending |= 1u << IRQ_OUT_FRAME;
  if (advanced) irq_bits.pending |= 1u << IRQ_RETIRE;
}

void fst_regs_frame_accepted(int index) {
  const fst_frame_t *frame = &fst_m.frames[index];
  if (frame->pts_error) fst_err_event(ERR_PTS, 0, 0, 0, 1);
  if (frame->discont) fst_irq_event(IRQ_DISCONT, 1);
  irq_bits.pending |= 1u << IRQ_SCENE_CUT;
  if ((fst_m.ctrl & 1u) && fst_m.frame_count > 0) irq_bits.pending |= 1u << IRQ_OUT_FRAME;
}

void fst_model_settle(void) {
  int index;
  int scene = 0;

  for (index = scene_from; index < fst_m.frame_count; index++) {
    unsigned int flags;
    unsigned int sad;
    if (fst_model_frame_stat(index, &flags, &sad) == FST_OK && (flags & FREC_SCENE_CUT))
      scene = 1;
  }
  scene_from = fst_m.frame_count;
  settled_count = fst_m.frame_count;

  bits_settle(&irq_bits, IRQ_SCENE_CUT, scene);
  bits_settle(&irq_bits, IRQ_DISCONT, 1);
  bits_settle(&irq_bits, IRQ_ERROR, 1);
  if (!(fst_m.ctrl & 1u) || fst_m.frame_count == 0)
    bits_settle(&irq_bits, IRQ_OUT_FRAME, fst_m.out_count != out_count_at_mark);
  bits_settle(&irq_bits, IRQ_RETIRE, fst_model_retire_max() != retire_at_mark);
  out_count_at_mark = fst_m.out_count;
  retire_at_mark = fst_model_retire_max();

  {
    int cause;
    for (cause = 0; cause < NUM_ERR; cause++) bits_settle(&err_bits, cause, 1);
  }
  if (err_first_state == ERR_FIRST_SETTLE) err_first_state = ERR_FIRST_KNOWN;
}
