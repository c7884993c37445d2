// 3x3 vector median of one field under the L1 distance, one window per cycle, after the
// data-reuse filter of Motion Estimation Based Frame Rate Conversion Hardware Designs, section
// Computation Reductions for 3x3 VMF. Columns of three raw vectors stream in from left to
// right, and the nine window costs are built from per-column partial sums. We compute only the
// 21 distances of the newest column (to the two columns before it and within itself) and take
// the partial sums of the older column pairs from the previous cycles. Static members are masked
// out of every partial sum and are never picked, and a static center gets a zero median.
module fst_vpp_median
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    localparam int unsigned COLUMN_ROWS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Columns, top row first, with the raw SAD and static bit of the middle row
    input logic                            i_valid,
    input logic                            i_emit,
    input logic          [     BCOL_W-1:0] i_col,
    input fst_vcomp_t    [COLUMN_ROWS-1:0] i_vx,
    input fst_vcomp_t    [COLUMN_ROWS-1:0] i_vy,
    input logic          [COLUMN_ROWS-1:0] i_static,
    input fst_raw_cost_t                   i_raw,

    // Median of the window centred on o_col, and the raw SAD and static bit of that block
    output logic                       o_valid,
    output logic          [BCOL_W-1:0] o_col,
    output fst_vcomp_t                 o_vx,
    output fst_vcomp_t                 o_vy,
    output fst_raw_cost_t              o_raw,
    output logic                       o_busy
);

  localparam int unsigned WINDOW = COLUMN_ROWS * COLUMN_ROWS;
  localparam int unsigned COMP_W = VEC_W + 1;
  localparam int unsigned DIST_W = VEC_W + 1;
  localparam int unsigned SUM_W = DIST_W + 2;
  localparam int unsigned COST_W = SUM_W + 2;
  localparam int unsigned NUM_PAIRS = 3;

  // Window columns
  localparam int unsigned LEFT = 0;
  localparam int unsigned CENTER = 1;
  localparam int unsigned RIGHT = 2;

  typedef struct packed {
    fst_vcomp_t vx;
    fst_vcomp_t vy;
  } vec_t;

  typedef vec_t [COLUMN_ROWS-1:0] column_t;
  typedef logic [COLUMN_ROWS-1:0] mask_t;

  // A static member ranks behind every moving one
  typedef struct packed {
    logic excluded;
    logic [COST_W-1:0] cost;
  } rank_t;

  typedef struct packed {
    rank_t rank;
    vec_t  vec;
  } cand_t;

  typedef logic [VEC_W-1:0] mag_t;
  typedef logic [SUM_W-1:0] sum_t;

  function automatic mag_t abs_diff(input fst_vcomp_t a, input fst_vcomp_t b);
    logic signed [COMP_W-1:0] diff;
    diff = COMP_W'(a) - COMP_W'(b);
    return diff[COMP_W-1] ? mag_t'(-diff) : mag_t'(diff);
  endfunction

  function automatic logic [DIST_W-1:0] l1_dist(input mag_t dx, input mag_t dy);
    return DIST_W'(dx) + DIST_W'(dy);
  endfunction

  // Later candidates win only when strictly cheaper, so the lower window index keeps a tie
  function automatic cand_t pick(input cand_t early, input cand_t late);
    return (late.rank < early.rank) ? late : early;
  endfunction

  function automatic sum_t masked(input logic keep, input logic [DIST_W-1:0] distance);
    return keep ? sum_t'(distance) : '0;
  endfunction

  // Column delay line
  logic valid1_r;
  logic emit1_r;
  logic [BCOL_W-1:0] col1_r;
  column_t [RIGHT:LEFT] win1_r;
  mask_t [RIGHT:LEFT] moving1_r;
  fst_raw_cost_t right_raw1_r;
  fst_raw_cost_t center_raw1_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int r = 0; r < COLUMN_ROWS; r++) begin
        win1_r[RIGHT][r].vx <= i_vx[r];
        win1_r[RIGHT][r].vy <= i_vy[r];
      end
      win1_r[CENTER] <= win1_r[RIGHT];
      win1_r[LEFT] <= win1_r[CENTER];
      moving1_r[RIGHT] <= ~i_static;
      moving1_r[CENTER] <= moving1_r[RIGHT];
      moving1_r[LEFT] <= moving1_r[CENTER];
      right_raw1_r <= i_raw;
      center_raw1_r <= right_raw1_r;
      col1_r <= i_col;
    end
  end

  // New distances as component magnitudes: center to right (near), left to right (far) and
  // within the right column
  logic valid2_r;
  logic emit2_r;
  logic [BCOL_W-1:0] col2_r;
  column_t [RIGHT:LEFT] win2_r;
  mask_t [RIGHT:LEFT] moving2_r;
  fst_raw_cost_t raw2_r;
  mag_t [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0] near_x_r;
  mag_t [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0] near_y_r;
  mag_t [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0] far_x_r;
  mag_t [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0] far_y_r;
  mag_t [NUM_PAIRS-1:0] self_x_r;
  mag_t [NUM_PAIRS-1:0] self_y_r;

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      for (int i = 0; i < COLUMN_ROWS; i++) begin
        for (int j = 0; j < COLUMN_ROWS; j++) begin
          near_x_r[i][j] <= abs_diff(win1_r[CENTER][i].vx, win1_r[RIGHT][j].vx);
          near_y_r[i][j] <= abs_diff(win1_r[CENTER][i].vy, win1_r[RIGHT][j].vy);
          far_x_r[i][j]  <= abs_diff(win1_r[LEFT][i].vx, win1_r[RIGHT][j].vx);
          far_y_r[i][j]  <= abs_diff(win1_r[LEFT][i].vy, win1_r[RIGHT][j].vy);
        end
      end
      self_x_r[0] <= abs_diff(win1_r[RIGHT][0].vx, win1_r[RIGHT][1].vx);
      self_y_r[0] <= abs_diff(win1_r[RIGHT][0].vy, win1_r[RIGHT][1].vy);
      self_x_r[1] <= abs_diff(win1_r[RIGHT][0].vx, win1_r[RIGHT][2].vx);
      self_y_r[1] <= abs_diff(win1_r[RIGHT][0].vy, win1_r[RIGHT][2].vy);
      self_x_r[2] <= abs_diff(win1_r[RIGHT][1].vx, win1_r[RIGHT][2].vx);
      self_y_r[2] <= abs_diff(win1_r[RIGHT][1].vy, win1_r[RIGHT][2].vy);
      win2_r <= win1_r;
      moving2_r <= moving1_r;
      raw2_r <= center_raw1_r;
      col2_r <= col1_r;
      emit2_r <= emit1_r;
    end
  end

  // Column partial sums. Row sums of the near matrix belong to the center vectors and its
  // column sums to the right vectors, likewise for the far matrix with the left vectors. A term
  // is dropped when its other member is static. The masked sums can still be reused one and two
  // columns later, because both members of every term are then still in the window.
  logic [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0][DIST_W-1:0] near_dist;
  logic [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0][DIST_W-1:0] far_dist;
  logic [NUM_PAIRS-1:0][DIST_W-1:0] self_dist;
  sum_t [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0] near_row_term;
  sum_t [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0] near_col_term;
  sum_t [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0] far_row_term;
  sum_t [COLUMN_ROWS-1:0][COLUMN_ROWS-1:0] far_col_term;
  sum_t [COLUMN_ROWS-1:0][1:0] self_term;

  always_comb begin
    for (int i = 0; i < COLUMN_ROWS; i++) begin
      for (int j = 0; j < COLUMN_ROWS; j++) begin
        near_dist[i][j] = l1_dist(near_x_r[i][j], near_y_r[i][j]);
        far_dist[i][j] = l1_dist(far_x_r[i][j], far_y_r[i][j]);
        near_row_term[i][j] = masked(moving2_r[RIGHT][j], near_dist[i][j]);
        near_col_term[i][j] = masked(moving2_r[CENTER][i], near_dist[i][j]);
        far_row_term[i][j] = masked(moving2_r[RIGHT][j], far_dist[i][j]);
        far_col_term[i][j] = masked(moving2_r[LEFT][i], far_dist[i][j]);
      end
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      self_dist[p] = l1_dist(self_x_r[p], self_y_r[p]);
    end

    // Pairs within the right column are (0, 1), (0, 2) and (1, 2)
    self_term[0][0] = masked(moving2_r[RIGHT][1], self_dist[0]);
    self_term[0][1] = masked(moving2_r[RIGHT][2], self_dist[1]);
    self_term[1][0] = masked(moving2_r[RIGHT][0], self_dist[0]);
    self_term[1][1] = masked(moving2_r[RIGHT][2], self_dist[2]);
    self_term[2][0] = masked(moving2_r[RIGHT][0], self_dist[1]);
    self_term[2][1] = masked(moving2_r[RIGHT][1], self_dist[2]);
  end

  logic valid3_r;
  logic emit3_r;
  logic [BCOL_W-1:0] col3_r;
  column_t [RIGHT:LEFT] win3_r;
  mask_t [RIGHT:LEFT] moving3_r;
  fst_raw_cost_t raw3_r;
  sum_t [COLUMN_ROWS-1:0] near_row_r;
  sum_t [COLUMN_ROWS-1:0] near_col_r;
  sum_t [COLUMN_ROWS-1:0] far_row_r;
  sum_t [COLUMN_ROWS-1:0] far_col_r;
  sum_t [COLUMN_ROWS-1:0] self_r;
  sum_t [COLUMN_ROWS-1:0] near_row_prev_r;
  sum_t [COLUMN_ROWS-1:0] near_col_prev_r;
  sum_t [COLUMN_ROWS-1:0] self_prev_r;
  sum_t [COLUMN_ROWS-1:0] self_prev2_r;

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      for (int i = 0; i < COLUMN_ROWS; i++) begin
        near_row_r[i] <= near_row_term[i][0] + near_row_term[i][1] + near_row_term[i][2];
        near_col_r[i] <= near_col_term[0][i] + near_col_term[1][i] + near_col_term[2][i];
        far_row_r[i] <= far_row_term[i][0] + far_row_term[i][1] + far_row_term[i][2];
        far_col_r[i] <= far_col_term[0][i] + far_col_term[1][i] + far_col_term[2][i];
        self_r[i] <= self_term[i][0] + self_term[i][1];
      end

      // Reused sums, one and two columns back
      near_row_prev_r <= near_row_r;
      near_col_prev_r <= near_col_r;
      self_prev_r <= self_r;
      self_prev2_r <= self_prev_r;

      win3_r <= win2_r;
      moving3_r <= moving2_r;
      raw3_r <= raw2_r;
      col3_r <= col2_r;
      emit3_r <= emit2_r;
    end
  end

  // Window costs in window order, the center first and then the rows top to bottom
  cand_t [WINDOW-1:0] cost;

  function automatic logic [COST_W-1:0] total(input sum_t a, input sum_t b, input sum_t c);
    return COST_W'(a) + COST_W'(b) + COST_W'(c);
  endfunction

  always_comb begin
    cost[0].rank.excluded = !moving3_r[CENTER][1];
    cost[0].rank.cost = total(near_col_prev_r[1], self_prev_r[1], near_row_r[1]);
    cost[0].vec = win3_r[CENTER][1];
    cost[1].rank.excluded = !moving3_r[LEFT][0];
    cost[1].rank.cost = total(self_prev2_r[0], near_row_prev_r[0], far_row_r[0]);
    cost[1].vec = win3_r[LEFT][0];
    cost[2].rank.excluded = !moving3_r[CENTER][0];
    cost[2].rank.cost = total(near_col_prev_r[0], self_prev_r[0], near_row_r[0]);
    cost[2].vec = win3_r[CENTER][0];
    cost[3].rank.excluded = !moving3_r[RIGHT][0];
    cost[3].rank.cost = total(far_col_r[0], near_col_r[0], self_r[0]);
    cost[3].vec = win3_r[RIGHT][0];
    cost[4].rank.excluded = !moving3_r[LEFT][1];
    cost[4].rank.cost = total(self_prev2_r[1], near_row_prev_r[1], far_row_r[1]);
    cost[4].vec = win3_r[LEFT][1];
    cost[5].rank.excluded = !moving3_r[RIGHT][1];
    cost[5].rank.cost = total(far_col_r[1], near_col_r[1], self_r[1]);
    cost[5].vec = win3_r[RIGHT][1];
    cost[6].rank.excluded = !moving3_r[LEFT][2];
    cost[6].rank.cost = total(self_prev2_r[2], near_row_prev_r[2], far_row_r[2]);
    cost[6].vec = win3_r[LEFT][2];
    cost[7].rank.excluded = !moving3_r[CENTER][2];
    cost[7].rank.cost = total(near_col_prev_r[2], self_prev_r[2], near_row_r[2]);
    cost[7].vec = win3_r[CENTER][2];
    cost[8].rank.excluded = !moving3_r[RIGHT][2];
    cost[8].rank.cost = total(far_col_r[2], near_col_r[2], self_r[2]);
    cost[8].vec = win3_r[RIGHT][2];
  end

  logic valid4_r;
  logic [BCOL_W-1:0] col4_r;
  cand_t [WINDOW-1:0] cand4_r;
  fst_raw_cost_t raw4_r;

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      cand4_r <= cost;
      raw4_r  <= raw3_r;
      col4_r  <= col3_r;
    end
  end

  // Argmin, first two levels
  logic valid5_r;
  logic [BCOL_W-1:0] col5_r;
  cand_t [2:0] cand5_r;
  fst_raw_cost_t raw5_r;

  always_ff @(posedge i_clk) begin
    if (valid4_r) begin
      cand5_r[0] <= pick(pick(cand4_r[0], cand4_r[1]), pick(cand4_r[2], cand4_r[3]));
      cand5_r[1] <= pick(pick(cand4_r[4], cand4_r[5]), pick(cand4_r[6], cand4_r[7]));
      cand5_r[2] <= cand4_r[8];
      col5_r <= col4_r;
      raw5_r <= raw4_r;
    end
  end

  // Argmin, last two levels
  cand_t first_eight;
  cand_t winner;

  assign first_eight = pick(cand5_r[0], cand5_r[1]);
  assign winner = pick(first_eight, cand5_r[2]);

  always_ff @(posedge i_clk) begin
    if (valid5_r) begin
      o_vx  <= raw5_r.static_block ? '0 : winner.vec.vx;
      o_vy  <= raw5_r.static_block ? '0 : winner.vec.vy;
      o_col <= col5_r;
      o_raw <= raw5_r;
    end
  end

  // Stage valids, only emitted windows pass the cost stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
      valid5_r <= 1'b0;
      o_valid  <= 1'b0;
      emit1_r  <= 1'b0;
    end else begin
      valid1_r <= i_valid;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r && emit3_r;
      valid5_r <= valid4_r;
      o_valid  <= valid5_r;
      if (i_valid) begin
        emit1_r <= i_emit;
      end
    end
  end

  assign o_busy = valid1_r || valid2_r || valid3_r || valid4_r || valid5_r || o_valid;

`ifndef SYNTHESIS
  a_out_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && $past(
      o_valid
  ) |-> o_col == $past(
      o_col
  ) + 1'b1);

  // The middle-row static bit and the member mask must describe the same center block
  a_center_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid3_r && emit3_r |-> moving3_r[CENTER][1] == !raw3_r.static_block);
  a_moving_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid5_r && !raw5_r.static_block |-> !winner.rank.excluded);
`endif

endmodule
