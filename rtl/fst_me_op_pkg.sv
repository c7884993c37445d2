// Forestay-FRC motion estimator internal types: search operations and row-buffer geometry
package fst_me_op_pkg;

  import fst_pkg::*;
  import fst_me_pkg::*;

  // Search offsets on the plane and vectors at full resolution
  localparam int unsigned OFS_W = 8;
  localparam int unsigned NUM_FIELDS = 2;
  localparam int unsigned BLOCK_CAND_W = 8;
  localparam int unsigned ROW_CAND_W = 14;
  localparam int unsigned BUDGET_W = 16;

  // Row buffers of the ID 7 reads, one 32-byte beat per word
  localparam int unsigned STAT_BEATS = 16;
  localparam int unsigned TEMP_BEATS = 32;
  localparam int unsigned STAT_BEAT_W = $clog2(STAT_BEATS);
  localparam int unsigned TEMP_BEAT_W = $clog2(TEMP_BEATS);

  typedef logic signed [OFS_W-1:0] fst_ofs_t;

  typedef struct packed {
    fst_ofs_t x;
    fst_ofs_t y;
  } fst_ofs2_t;

  // One issue slot: a window read, a candidate or a half-sample candidate
  typedef enum logic [2:0] {
    OP_SRC = 3'd0,
    OP_CAND = 3'd1,
    OP_REGION_TOP = 3'd2,
    OP_REGION_BOTTOM = 3'd3,
    OP_HALF = 3'd4
  } fst_op_kind_e;

  typedef struct packed {
    fst_op_kind_e kind;
    fst_plane_e plane;
    fst_coord_t x;
    fst_coord_t y;
    fst_ofs2_t vec;
    logic shift_x;
    logic shift_y;
    logic frac_x;
    logic frac_y;
  } fst_op_t;

  // Result of one candidate, back at its field
  typedef struct packed {
    fst_ofs2_t vec;
    logic [SAD_W-1:0] sad;
  } fst_cand_res_t;

  // Raw output of a block as kept for the next row and the next block
  typedef struct packed {
    logic avail;
    fst_ofs2_t vec;
    logic [SAD_W-1:0] sad;
  } fst_nbr_t;

  function automatic fst_ofs_t clamp_ofs(input logic signed [OFS_W:0] value,
                                         input logic [OFS_W-2:0] limit);
    logic signed [OFS_W:0] high;
    high = $signed({2'b00, limit});
    if (value > high) begin
      return fst_ofs_t'(high);
    end else if (value < -high) begin
      return fst_ofs_t'(-high);
    end
    return fst_ofs_t'(value);
  endfunction

endpackage
