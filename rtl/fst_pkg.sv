// Forestay-FRC shared types, register map and workspace layout
package fst_pkg;

  // Bus widths
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned CSR_DATA_W = 32;
  localparam int unsigned AXIS_DATA_W = 128;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned BEATS_PER_LINE = LINE_W / AXI_DATA_W;

  // Pixels
  localparam int unsigned CHAN_W = 10;
  localparam int unsigned PIX_W = 3 * CHAN_W;
  localparam int unsigned PIX_PER_BEAT = 4;
  localparam int unsigned LUMA_W = 8;

  // Frame limits
  localparam int unsigned SIZE_W = 12;
  localparam int unsigned MIN_WIDTH = 64;
  localparam int unsigned MIN_HEIGHT = 64;
  localparam int unsigned BLOCK_SIZE = 16;
  localparam int unsigned STRIDE_W = 24;

  // Scheduling
  localparam int unsigned PTS_W = 33;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned IN_PERIOD_W = 20;
  localparam int unsigned NUM_SLOTS = 5;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned QUEUE_DEPTH = 4;

  // Vectors
  localparam int unsigned VEC_W = 8;

  // Pair statistics and fade level
  localparam int unsigned UNREL_W = 15;
  localparam int unsigned CONF_SUM_W = 23;
  localparam int unsigned FADE_W = 9;
  localparam logic [FADE_W-1:0] FADE_FULL = 9'd256;
  localparam int unsigned MAX_RANGE_X = 96;
  localparam int unsigned MAX_RANGE_Y = 48;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ------------------------------------------------------------------
  // Register map (byte offsets)
  // ------------------------------------------------------------------
  localparam logic [CSR_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] REG_ERR_STATUS = 12'h018;
  localparam logic [CSR_ADDR_W-1:0] REG_ERR_FIRST = 12'h01C;
  localparam logic [CSR_ADDR_W-1:0] REG_ERR_ADDR = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] REG_WS_BASE = 12'h024;

  localparam logic [CSR_ADDR_W-1:0] REG_DESC_BASE = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] REG_DESC_STRIDE = 12'h044;
  localparam logic [CSR_ADDR_W-1:0] REG_DESC_PTS_LO = 12'h048;
  localparam logic [CSR_ADDR_W-1:0] REG_DESC_PTS_HI = 12'h04C;
  localparam logic [CSR_ADDR_W-1:0] REG_DESC_POST = 12'h050;
  localparam logic [CSR_ADDR_W-1:0] REG_QUEUE_STATUS = 12'h054;
  localparam logic [CSR_ADDR_W-1:0] REG_RETIRE_COUNT = 12'h058;

  localparam logic [CSR_ADDR_W-1:0] REG_FRAME_SIZE = 12'h080;
  localparam logic [CSR_ADDR_W-1:0] REG_IN_PERIOD = 12'h084;
  localparam logic [CSR_ADDR_W-1:0] REG_SEARCH_RANGE = 12'h088;
  localparam logic [CSR_ADDR_W-1:0] REG_ME_THRESH = 12'h08C;
  localparam logic [CSR_ADDR_W-1:0] REG_STATIC_THRESH = 12'h090;
  localparam logic [CSR_ADDR_W-1:0] REG_SCENE_THRESH = 12'h094;
  localparam logic [CSR_ADDR_W-1:0] REG_CADENCE_CTRL = 12'h098;
  localparam logic [CSR_ADDR_W-1:0] REG_PTS_GAP = 12'h09C;

  localparam logic [CSR_ADDR_W-1:0] REG_OUT_PERIOD = 12'h0C0;
  localparam logic [CSR_ADDR_W-1:0] REG_MODE_CTRL = 12'h0C4;
  localparam logic [CSR_ADDR_W-1:0] REG_FALLBACK_CTRL = 12'h0C8;
  localparam logic [CSR_ADDR_W-1:0] REG_POWER_CTRL = 12'h0CC;

  localparam logic [CSR_ADDR_W-1:0] REG_OUT_COUNT = 12'h100;
  localparam logic [CSR_ADDR_W-1:0] REG_OUT_SEQ = 12'h104;
  localparam logic [CSR_ADDR_W-1:0] REG_OUT_PHASE = 12'h108;
  localparam logic [CSR_ADDR_W-1:0] REG_OUT_FLAGS = 12'h10C;
  localparam logic [CSR_ADDR_W-1:0] REG_OUT_SIZE = 12'h110;

  localparam logic [CSR_ADDR_W-1:0] REG_CYCLE_COUNT = 12'h140;
  localparam logic [CSR_ADDR_W-1:0] REG_SAD_EN_COUNT = 12'h144;
  localparam logic [CSR_ADDR_W-1:0] REG_INTERP_EN_COUNT = 12'h148;
  localparam logic [CSR_ADDR_W-1:0] REG_RD_BYTES_TILE = 12'h14C;
  localparam logic [CSR_ADDR_W-1:0] REG_RD_BYTES_INGEST = 12'h150;
  localparam logic [CSR_ADDR_W-1:0] REG_RD_BYTES_PREV = 12'h154;
  localparam logic [CSR_ADDR_W-1:0] REG_RD_BYTES_SWIN = 12'h158;
  localparam logic [CSR_ADDR_W-1:0] REG_RD_BYTES_FIELD = 12'h15C;
  localparam logic [CSR_ADDR_W-1:0] REG_WR_BYTES = 12'h160;
  localparam logic [CSR_ADDR_W-1:0] REG_RD_BYTES_PLAN = 12'h164;

  localparam logic [CSR_ADDR_W-1:0] REG_FRAME_STAT = 12'h180;
  localparam logic [CSR_ADDR_W-1:0] REG_FRAME_SAD = 12'h184;

  localparam logic [31:0] ID_VALUE = 32'h4653_5401;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_CNT_CLEAR = 1;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IRQ_OUT_FRAME = 0;
  localparam int unsigned IRQ_RETIRE = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned IRQ_DISCONT = 3;
  localparam int unsigned IRQ_SCENE_CUT = 4;
  localparam int unsigned IRQ_CADENCE = 5;
  localparam int unsigned NUM_IRQ = 6;

  // ERR_STATUS bits, also the cause codes of ERR_FIRST
  localparam int unsigned ERR_QUEUE_FULL = 0;
  localparam int unsigned ERR_MISALIGNED = 1;
  localparam int unsigned ERR_UNDERSIZED = 2;
  localparam int unsigned ERR_BAD_SIZE = 3;
  localparam int unsigned ERR_PTS = 4;
  localparam int unsigned ERR_TILE_READ = 5;
  localparam int unsigned ERR_INGEST = 6;
  localparam int unsigned ERR_EST = 7;
  localparam int unsigned NUM_ERR = 8;

  // OUT_FLAGS bits
  localparam int unsigned OFLAG_LONE = 0;
  localparam int unsigned OFLAG_HOLD = 1;
  localparam int unsigned OFLAG_NO_FIELD = 2;
  localparam int unsigned OFLAG_BAD = 3;
  localparam int unsigned OFLAG_SIZE_BOUNDARY = 4;
  localparam int unsigned OFLAG_ADVANCE = 5;
  localparam int unsigned OFLAG_NEXT_INGESTED = 6;
  localparam int unsigned OFLAG_PAIR_READY = 7;
  localparam int unsigned OFLAG_CUT = 8;
  localparam int unsigned NUM_OFLAG = 9;

  // OUT_FLAGS fade field
  localparam int unsigned OFLAG_FADE_LSB = 16;

  // Reset values of settings
  localparam logic [SIZE_W-1:0] RST_WIDTH = 12'd3840;
  localparam logic [SIZE_W-1:0] RST_HEIGHT = 12'd2160;
  localparam logic [IN_PERIOD_W-1:0] RST_IN_PERIOD = 20'd1500;
  localparam logic [31:0] RST_OUT_PERIOD = 32'd750 << FRAC_W;
  localparam logic [31:0] RST_PTS_GAP = 32'd90000;

  // ------------------------------------------------------------------
  // Workspace layout (offsets inside one slot)
  // ------------------------------------------------------------------
  localparam logic [AXI_ADDR_W-1:0] WS_LUMA_OFS = 32'h0000_0000;
  localparam logic [AXI_ADDR_W-1:0] WS_BSTAT_OFS = 32'h0020_0000;
  localparam logic [AXI_ADDR_W-1:0] WS_SMAP_OFS = 32'h0022_0000;
  localparam logic [AXI_ADDR_W-1:0] WS_FREC_OFS = 32'h0022_4000;
  localparam logic [AXI_ADDR_W-1:0] WS_FWD_OFS = 32'h0022_8000;
  localparam logic [AXI_ADDR_W-1:0] WS_BWD_OFS = 32'h0024_8000;
  localparam logic [AXI_ADDR_W-1:0] WS_PREC_OFS = 32'h0026_8000;
  localparam logic [AXI_ADDR_W-1:0] WS_SLOT_SIZE = 32'h0028_0000;

  // Frame record layout (first 64-byte line)
  localparam int unsigned FREC_FLAG_BAD = 0;
  localparam int unsigned FREC_FLAG_PREV = 1;
  localparam int unsigned FREC_FLAG_SCENE_CUT = 2;
  localparam int unsigned FREC_FLAG_REPEAT = 3;
  localparam int unsigned HIST_BINS = 16;

  // Field record classes
  typedef enum logic [1:0] {
    CLASS_NORMAL = 2'd0,
    CLASS_COVERED = 2'd1,
    CLASS_UNCOVERED = 2'd2,
    CLASS_UNRELIABLE = 2'd3
  } fst_class_e;

  // Interpolation modes (MODE_CTRL.policy and per-block mode)
  typedef enum logic [2:0] {
    MODE_AUTO = 3'd0,
    MODE_MCA = 3'd1,
    MODE_STATIC_MED = 3'd2,
    MODE_DYN_MED = 3'd3,
    MODE_CASC_MED = 3'd4,
    MODE_SOFT = 3'd5,
    MODE_BLEND = 3'd6,
    MODE_REPEAT = 3'd7
  } fst_mode_e;

  // Block side selection
  typedef enum logic [1:0] {
    SIDE_BOTH = 2'd0,
    SIDE_A = 2'd1,
    SIDE_B = 2'd2
  } fst_side_e;

  // ------------------------------------------------------------------
  // Settings
  // ------------------------------------------------------------------
  typedef struct packed {
    logic [SIZE_W-1:0] width;
    logic [SIZE_W-1:0] height;
    logic [IN_PERIOD_W-1:0] in_period;
    logic [6:0] range_x;
    logic [5:0] range_y;
    logic [15:0] me_thresh;
    logic [13:0] static_thresh;
    logic [8:0] scene_thresh;
    logic cad_en;
    logic [7:0] cad_lock_run;
    logic [7:0] cad_rpt_thresh;
    logic [31:0] pts_gap;
  } fst_frame_cfg_t;

  typedef struct packed {
    logic [31:0] period;
    fst_mode_e mode;
    logic [7:0] conf_thresh;
    logic fb_en;
    logic [7:0] fb_step;
    logic [7:0] fb_low;
    logic [7:0] fb_high;
    logic gate_en;
    logic skip_static;
    logic skip_repeat;
  } fst_out_cfg_t;

  // Posted descriptor
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [STRIDE_W-1:0] stride;
    logic [PTS_W-1:0] pts;
    logic [SEQ_W-1:0] seq;
    fst_frame_cfg_t cfg;
  } fst_desc_t;

  // ------------------------------------------------------------------
  // Stage contexts
  // ------------------------------------------------------------------
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [AXI_ADDR_W-1:0] base;
    logic [STRIDE_W-1:0] stride;
    logic [AXI_ADDR_W-1:0] slot_base;
    logic [AXI_ADDR_W-1:0] prev_slot_base;
    logic prev_valid;
    fst_frame_cfg_t cfg;
  } fst_ing_ctx_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [31:0] frame_sad;
    logic bad;
    logic prev_valid;
    logic scene_cut;
    logic repeat_frame;
  } fst_ing_res_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq_a;
    logic [SEQ_W-1:0] seq_b;
    logic [AXI_ADDR_W-1:0] a_slot_base;
    logic [AXI_ADDR_W-1:0] b_slot_base;
    logic prev_field_valid;
    logic pair_bad;
    fst_frame_cfg_t cfg;
  } fst_est_ctx_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq_b;
    logic bad;
    logic field_valid;
    logic [UNREL_W-1:0] unreliable;
    logic [CONF_SUM_W-1:0] conf_sum;
  } fst_est_res_t;

  typedef struct packed {
    logic [31:0] number;
    logic [SEQ_W-1:0] seq_a;
    logic [SEQ_W-1:0] seq_b;
    logic [AXI_ADDR_W-1:0] a_base;
    logic [STRIDE_W-1:0] a_stride;
    logic [AXI_ADDR_W-1:0] b_base;
    logic [STRIDE_W-1:0] b_stride;
    logic [AXI_ADDR_W-1:0] field_slot_base;
    logic [SIZE_W-1:0] width;
    logic [SIZE_W-1:0] height;
    logic [PHASE_W-1:0] phase;
    logic [NUM_OFLAG-1:0] flags;
    // Share of the linear blend, 256 - F, so that a cleared context means full motion
    // compensation
    logic [FADE_W-1:0] blend_level;
    fst_out_cfg_t ocfg;
  } fst_ofr_ctx_t;

  // ------------------------------------------------------------------
  // Memory clients
  // ------------------------------------------------------------------
  localparam int unsigned RD_TILE = 0;
  localparam int unsigned RD_INGEST = 1;
  localparam int unsigned RD_PREV = 2;
  localparam int unsigned RD_SWIN = 3;
  localparam int unsigned RD_FIELD_ME = 4;
  localparam int unsigned RD_FIELD_PLAN = 5;
  localparam int unsigned NUM_RD_CLIENTS = 6;

  localparam int unsigned WR_DECIM = 0;
  localparam int unsigned WR_VPP = 1;
  localparam int unsigned NUM_WR_CLIENTS = 2;

  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 8;
  localparam int unsigned CAP_TILE_ID = 16;
  localparam int unsigned CAP_INGEST = 32;
  localparam int unsigned CAP_PREV = 4;
  localparam int unsigned CAP_SWIN = 8;
  localparam int unsigned CAP_FIELD = 4;

  // One 64-byte read; the tile cache picks the ID, other clients have a fixed one
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0] id;
  } fst_rd_req_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic last;
    logic err;
  } fst_rd_resp_t;

  // One full 64-byte write
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [LINE_W-1:0] data;
  } fst_wr_req_t;

  // Captured bus error
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0] id;
    logic write;
  } fst_bus_err_t;

  // ------------------------------------------------------------------
  // Interpolation path
  // ------------------------------------------------------------------
  localparam int unsigned DISP_W = 13;
  localparam int unsigned TAP_COLS = PIX_PER_BEAT + 1;

  typedef logic [PIX_W-1:0] fst_pix_t;

  // Taps of one lane on one side: two rows of five pixels and the 1/16 fractions
  typedef struct packed {
    fst_pix_t [1:0][TAP_COLS-1:0] pix;
    logic [3:0] frac_x;
    logic [3:0] frac_y;
  } fst_side_taps_t;

  typedef struct packed {
    fst_side_taps_t a;
    fst_side_taps_t b;
    fst_mode_e mode;
    fst_side_e side;
  } fst_lane_taps_t;

  // One output beat's worth of taps, as handed from the tile cache to the interpolator
  typedef struct packed {
    logic sof;
    logic eol;
    logic eof;
    logic lone;
    logic corner_first;
    logic corner_second;
    logic [PIX_PER_BEAT-1:0][3:0] nbr_weight;
    logic [8:0] temporal_weight;
    fst_lane_taps_t own;
    fst_lane_taps_t nbr;
    fst_pix_t [PIX_PER_BEAT-1:0] colo_a;
    fst_pix_t [PIX_PER_BEAT-1:0] colo_b;
  } fst_tap_beat_t;

  // One output beat
  typedef struct packed {
    logic sof;
    logic eol;
    logic eof;
    fst_pix_t [PIX_PER_BEAT-1:0] pix;
  } fst_out_beat_t;

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------
  function automatic logic [AXI_ADDR_W-1:0] slot_base(input logic [AXI_ADDR_W-1:0] ws_base,
                                                      input logic [SLOT_W-1:0] slot);
    return ws_base + AXI_ADDR_W'(slot) * WS_SLOT_SIZE;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] round_up_line(input logic [AXI_ADDR_W-1:0] bytes);
    return (bytes + AXI_ADDR_W'(LINE_BYTES - 1)) & ~AXI_ADDR_W'(LINE_BYTES - 1);
  endfunction

endpackage
