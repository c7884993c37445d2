// Forestay-FRC estimation stage types: search window, SAD array, raw vectors
package fst_me_pkg;

  import fst_pkg::*;

  // Half-resolution block and plane geometry
  localparam int unsigned BLK = 8;
  localparam int unsigned BLK_PIX = BLK * BLK;
  localparam int unsigned REGION = BLK + 2;
  localparam int unsigned WIN_LINES = 64;
  localparam int unsigned WIN_ABOVE = 24;
  localparam int unsigned WIN_BELOW = 31;
  localparam int unsigned COORD_W = 13;
  localparam int unsigned BROW_W = 8;
  localparam int unsigned BCOL_W = 8;

  // Costs and budget
  localparam int unsigned SAD_W = 14;
  localparam int unsigned NUM_PRED = 7;
  localparam int unsigned NUM_DIR = 8;
  localparam int unsigned NUM_STEP_CAND = 24;
  localparam int unsigned MIN_BLOCK_CAND = NUM_PRED + NUM_DIR;
  localparam int unsigned CAP_PER_BLOCK = 48;
  localparam int unsigned CONS_TOL = 4;

  // Fixed pipeline latencies, in cycles from request to result
  localparam int unsigned SWIN_RD_LAT = 3;
  localparam int unsigned SAD_LAT = 4;
  localparam int unsigned SAD_TAG_W = 10;

  typedef enum logic {
    FIELD_FWD = 1'b0,
    FIELD_BWD = 1'b1
  } fst_field_e;

  typedef enum logic {
    PLANE_A = 1'b0,
    PLANE_B = 1'b1
  } fst_plane_e;

  typedef logic signed [COORD_W-1:0] fst_coord_t;
  typedef logic signed [VEC_W-1:0] fst_vcomp_t;
  typedef logic [BLK_PIX-1:0][LUMA_W-1:0] fst_blk_t;

  // Pair context of the search window
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] a_plane;
    logic [AXI_ADDR_W-1:0] b_plane;
    logic [SIZE_W-1:0] pitch;
    logic [SIZE_W-1:0] width2;
    logic [SIZE_W-1:0] height2;
  } fst_swin_ctx_t;

  // One window read: 8 lines from y, 10 bytes from x, every coordinate clamped to the plane
  typedef struct packed {
    fst_plane_e plane;
    fst_coord_t x;
    fst_coord_t y;
  } fst_swin_req_t;

  typedef logic [BLK-1:0][REGION-1:0][LUMA_W-1:0] fst_swin_data_t;

  typedef logic [SAD_TAG_W-1:0] fst_sad_tag_t;

  // Raw estimator output, one per block and field in raster order
  typedef struct packed {
    fst_field_e field;
    fst_vcomp_t vx;
    fst_vcomp_t vy;
    logic [SAD_W-1:0] sad;
    logic static_block;
  } fst_raw_vec_t;

  // Raw SAD and static bit of one block, carried beside its median
  typedef struct packed {
    logic static_block;
    logic [SAD_W-1:0] sad;
  } fst_raw_cost_t;

  // Final field record as written to the workspace
  typedef struct packed {
    logic [7:0] confidence;
    logic [4:0] zero;
    logic static_block;
    fst_class_e cls;
    fst_vcomp_t vy;
    fst_vcomp_t vx;
  } fst_field_rec_t;

endpackage
