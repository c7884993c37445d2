// Plan records and tile cache types of the interpolation path
package fst_plan_pkg;
  import fst_pkg::*;

  // Geometry
  localparam int unsigned RUN_PIX = 16;
  localparam int unsigned TILE_PIX = 64;
  localparam int unsigned TILE_READS = TILE_PIX * 4 / LINE_BYTES;
  localparam int unsigned TCOL_W = SIZE_W - $clog2(TILE_PIX);
  localparam int unsigned TAG_W = SIZE_W + TCOL_W;
  localparam int unsigned POS_W = SIZE_W + 2;
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned MAX_MISSES = 16;
  localparam int unsigned TILE_IDS = 4;

  // Tile list of one part on one side: lane l, row r, column c at 4l + 2r + c
  localparam int unsigned NUM_LANES = 3;
  localparam int unsigned LANE_OWN = 0;
  localparam int unsigned LANE_NBR = 1;
  localparam int unsigned LANE_COLO = 2;
  localparam int unsigned NUM_POS = 4 * NUM_LANES;

  typedef logic signed [DISP_W-1:0] fst_disp_t;

  // Displacements of one lane toward A and B, 1/16 pixel
  typedef struct packed {
    fst_disp_t ax;
    fst_disp_t ay;
    fst_disp_t bx;
    fst_disp_t by;
  } fst_vec_t;

  // Frame settings, taken by the tile cache from the first record of a frame
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] a_base;
    logic [STRIDE_W-1:0] a_stride;
    logic [AXI_ADDR_W-1:0] b_base;
    logic [STRIDE_W-1:0] b_stride;
    logic [SIZE_W-1:0] width;
    logic [SIZE_W-1:0] height;
    logic lone;
    logic [8:0] temporal_weight;
  } fst_plan_frame_t;

  // One 16-pixel run of an output line
  typedef struct packed {
    fst_plan_frame_t frame;
    logic sof;
    logic eol;
    logic eof;
    logic [SIZE_W-1:0] x;
    logic [SIZE_W-1:0] y;
    fst_vec_t own;
    fst_mode_e mode;
    fst_side_e side;
    logic colo_en;
    logic copy;
    logic left_en;
    fst_vec_t left;
    logic right_en;
    fst_vec_t right;
    logic vert_en;
    logic [3:0] vert_weight;
    fst_vec_t vert;
  } fst_plan_rec_t;

  // Tap window of one lane on one side, rows and columns clamped
  typedef struct packed {
    logic en;
    logic signed [POS_W-1:0] x0;
    logic [3:0] fx;
    logic [3:0] fy;
    logic [SIZE_W-1:0] cy0;
    logic [SIZE_W-1:0] cy1;
    logic [SIZE_W-1:0] cx_lo;
    logic [SIZE_W-1:0] cx_hi;
  } fst_lane_pos_t;

  // One tap beat to be fetched
  typedef struct packed {
    logic sof;
    logic eol;
    logic eof;
    logic lone;
    logic corner_first;
    logic corner_second;
    logic [PIX_PER_BEAT-1:0][3:0] nbr_weight;
    logic [8:0] temporal_weight;
    fst_mode_e mode;
    fst_side_e side;
    logic nbr_en;
    logic [1:0] colo_sep;
    fst_lane_pos_t [1:0][NUM_LANES-1:0] lane;
  } fst_part_t;

  // A lane as the data stage needs it, with the rows reduced to the bank parity
  typedef struct packed {
    logic en;
    logic signed [POS_W-1:0] x0;
    logic [3:0] fx;
    logic [3:0] fy;
    logic row_parity;
    logic two_rows;
    logic [SIZE_W-1:0] cx_lo;
    logic [SIZE_W-1:0] cx_hi;
  } fst_lane_fetch_t;

  typedef struct packed {
    logic sof;
    logic eol;
    logic eof;
    logic lone;
    logic corner_first;
    logic corner_second;
    logic [PIX_PER_BEAT-1:0][3:0] nbr_weight;
    logic [8:0] temporal_weight;
    fst_mode_e mode;
    fst_side_e side;
    logic nbr_en;
    logic [1:0] colo_sep;
    fst_lane_fetch_t [1:0][NUM_LANES-1:0] lane;
  } fst_fetch_t;

  function automatic fst_fetch_t part_fetch(input fst_part_t part);
    fst_fetch_t fetch;
    fetch.sof = part.sof;
    fetch.eol = part.eol;
    fetch.eof = part.eof;
    fetch.lone = part.lone;
    fetch.corner_first = part.corner_first;
    fetch.corner_second = part.corner_second;
    fetch.nbr_weight = part.nbr_weight;
    fetch.temporal_weight = part.temporal_weight;
    fetch.mode = part.mode;
    fetch.side = part.side;
    fetch.nbr_en = part.nbr_en;
    fetch.colo_sep = part.colo_sep;
    for (int side = 0; side < 2; side++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        fetch.lane[side][l].en = part.lane[side][l].en;
        fetch.lane[side][l].x0 = part.lane[side][l].x0;
        fetch.lane[side][l].fx = part.lane[side][l].fx;
        fetch.lane[side][l].fy = part.lane[side][l].fy;
        fetch.lane[side][l].row_parity = part.lane[side][l].cy0[0];
        fetch.lane[side][l].two_rows = part.lane[side][l].cy1 != part.lane[side][l].cy0;
        fetch.lane[side][l].cx_lo = part.lane[side][l].cx_lo;
        fetch.lane[side][l].cx_hi = part.lane[side][l].cx_hi;
      end
    end
    return fetch;
  endfunction

  // Tile list helpers
  /* verilator lint_off UNUSEDSIGNAL */
  // Each helper reads a few fields of the lane
  function automatic logic [SIZE_W-1:0] pos_row(input fst_lane_pos_t lane, input int unsigned r);
    return (r == 0) ? lane.cy0 : lane.cy1;
  endfunction

  function automatic logic [TCOL_W-1:0] pos_col(input fst_lane_pos_t lane, input int unsigned c);
    return (c == 0) ? lane.cx_lo[SIZE_W-1-:TCOL_W] : lane.cx_hi[SIZE_W-1-:TCOL_W];
  endfunction

  function automatic logic pos_used(input fst_lane_pos_t lane, input int unsigned r,
                                    input int unsigned c);
    logic second_col;
    logic second_row;
    second_col = lane.cx_hi[SIZE_W-1-:TCOL_W] != lane.cx_lo[SIZE_W-1-:TCOL_W];
    second_row = lane.cy1 != lane.cy0;
    return lane.en && (c == 0 || second_col) && (r == 0 || second_row);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
