// Search engine of one field. It walks the blocks of a block row in order, and for each
// block that is not static it runs rounds of candidates: the source read and seven
// predictors, the optional main grid, the 4/2/1 steps and the half-sample refinement. A round
// is handed to the issue arbiter one operation per grant, and the next round starts once
// every result of the current one is back, because its center is the best so far.
module fst_me_field
  import fst_pkg::*;
  import fst_me_pkg::*;
  import fst_me_op_pkg::*;
#(
    parameter fst_field_e  FIELD    = FIELD_FWD,
    parameter int unsigned MAX_COLS = 240
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pair settings, held by the caller while the pair runs
    input logic                    i_start,
    input logic [      BCOL_W-1:0] i_cols,
    input logic [      BROW_W-1:0] i_rows,
    input logic [       OFS_W-2:0] i_half_x,
    input logic [       OFS_W-2:0] i_half_y,
    input logic [       OFS_W-2:0] i_range_x,
    input logic [       OFS_W-2:0] i_range_y,
    input logic [             3:0] i_grid_x,
    input logic [             3:0] i_grid_y,
    input logic [BLOCK_CAND_W-1:0] i_main_cnt,
    input logic [    BUDGET_W-1:0] i_lim_main,
    input logic [    BUDGET_W-1:0] i_lim_step,
    input logic [    BUDGET_W-1:0] i_acc_row_start,
    input logic [            15:0] i_tau,
    input logic                    i_temporal_valid,

    // Row control
    input  logic [BROW_W-1:0] i_row,
    input  logic              i_row_go,
    output logic              o_row_done,
    input  logic              i_row_next,

    // Block statistics and temporal vector, one cycle after the read
    output logic                   o_blk_rd,
    output logic      [BCOL_W-1:0] o_blk_col,
    input  logic      [      15:0] i_blk_stat,
    input  fst_ofs2_t              i_blk_temporal,

    // Operations to the issue arbiter
    output logic    o_op_valid,
    output fst_op_t o_op,
    input  logic    i_op_grant,

    // Candidate results, in issue order
    input logic          i_res_valid,
    input fst_cand_res_t i_res,

    // Raw vectors
    output logic         o_vec_valid,
    input  logic         i_vec_ready,
    output fst_raw_vec_t o_vec,

    output logic o_idle
);

  localparam int unsigned LB_W = $bits(fst_ofs2_t) + SAD_W;
  localparam int unsigned LB_AW = (MAX_COLS > 1) ? $clog2(MAX_COLS) : 1;
  localparam int unsigned K_W = 4;
  localparam int unsigned VEC_FIFO_DEPTH = 4;
  localparam int unsigned VEC_LEVEL_W = $clog2(VEC_FIFO_DEPTH + 1);
  localparam logic [SAD_W-1:0] SAD_MAX = '1;

  localparam fst_plane_e SRC_PLANE = (FIELD == FIELD_FWD) ? PLANE_A : PLANE_B;
  localparam fst_plane_e REF_PLANE = (FIELD == FIELD_FWD) ? PLANE_B : PLANE_A;

  // Step and refinement directions, in evaluation order
  localparam logic signed [1:0] DIR_X[NUM_DIR] = '{
      -2'sd1,
      2'sd0,
      2'sd1,
      -2'sd1,
      2'sd1,
      -2'sd1,
      2'sd0,
      2'sd1
  };
  localparam logic signed [1:0] DIR_Y[NUM_DIR] = '{
      -2'sd1,
      -2'sd1,
      -2'sd1,
      2'sd0,
      2'sd0,
      2'sd1,
      2'sd1,
      2'sd1
  };

  // Update offsets, picked by (bx + 2 by) mod 8
  localparam logic signed [2:0] UPD_X[8] = '{
      3'sd1,
      3'sd0,
      -3'sd1,
      3'sd0,
      3'sd2,
      -3'sd2,
      3'sd1,
      -3'sd1
  };
  localparam logic signed [2:0] UPD_Y[8] = '{
      3'sd0,
      3'sd1,
      3'sd0,
      -3'sd1,
      3'sd1,
      -3'sd1,
      -3'sd2,
      3'sd2
  };

  typedef enum logic [3:0] {
    S_IDLE,
    S_ROW_WAIT,
    S_ROW_FIRST,
    S_BLK_LOAD,
    S_BLK_START,
    S_ISSUE,
    S_WAIT,
    S_DECIDE,
    S_EMIT,
    S_ROW_DONE
  } state_e;

  typedef enum logic [1:0] {
    ROUND_PRED,
    ROUND_MAIN,
    ROUND_STEP,
    ROUND_REFINE
  } round_e;

  state_e state_r;
  round_e round_r;
  logic [K_W-1:0] k_r;
  logic [K_W-1:0] k_last;
  logic signed [4:0] grid_i_r;
  logic signed [4:0] grid_j_r;
  logic [2:0] step_r;
  fst_ofs2_t center_r;
  logic [BLOCK_CAND_W-1:0] res_cnt_r;
  logic [BLOCK_CAND_W-1:0] res_cnt_nxt;
  logic [BLOCK_CAND_W-1:0] round_cands_r;
  logic [BLOCK_CAND_W-1:0] blk_cands_r;
  logic blk_static_r;
  logic [BUDGET_W-1:0] acc_r;

  logic [BCOL_W-1:0] bx_r;
  logic [BROW_W-1:0] by_r;
  logic last_col;

  fst_ofs2_t pred_r[NUM_PRED];
  logic [16:0] thresh_r;

  fst_ofs2_t best_vec_r;
  logic [SAD_W-1:0] best_sad_r;
  fst_ofs2_t best_vec_nxt;
  logic [SAD_W-1:0] best_sad_nxt;
  logic better;

  fst_nbr_t left_r;
  fst_nbr_t top_left_r;
  fst_nbr_t top_r;
  fst_nbr_t top_right_r;
  fst_nbr_t top_right_rd;

  logic round_end;
  logic issue_last;
  logic grant;

  // Line buffer of the previous row's raw outputs
  logic lb_we;
  logic lb_re;
  logic [LB_AW-1:0] lb_raddr;
  logic [LB_W-1:0] lb_rdata;
  logic lb_top_right_ok;

  // Output FIFO
  logic vec_push;
  logic vec_full;
  logic vec_empty;
  logic [VEC_LEVEL_W-1:0] vec_level;
  fst_raw_vec_t vec_new;

  assign grant = o_op_valid && i_op_grant;
  assign last_col = bx_r == i_cols - 1'b1;

  // Operation of the current round step
  fst_ofs2_t cand_ofs;
  fst_ofs2_t half_vec;
  fst_ofs2_t center_full;
  logic [2:0] dir_k;
  logic signed [OFS_W:0] step_x;
  logic signed [OFS_W:0] step_y;
  fst_ofs2_t op_ofs;
  logic [3:0] op_line;

  assign center_full.x = fst_ofs_t'(center_r.x <<< 1);
  assign center_full.y = fst_ofs_t'(center_r.y <<< 1);

  always_comb begin
    dir_k = k_r[2:0];
    if (round_r == ROUND_REFINE) begin
      dir_k = 3'(k_r - 4'd2);
    end
    step_x = (OFS_W + 1)'(center_r.x) + (OFS_W + 1)'($signed({1'b0, step_r}) * DIR_X[dir_k]);
    step_y = (OFS_W + 1)'(center_r.y) + (OFS_W + 1)'($signed({1'b0, step_r}) * DIR_Y[dir_k]);
    half_vec.x = clamp_ofs((OFS_W + 1)'(center_full.x) + (OFS_W + 1)'(DIR_X[dir_k]), i_range_x);
    half_vec.y = clamp_ofs((OFS_W + 1)'(center_full.y) + (OFS_W + 1)'(DIR_Y[dir_k]), i_range_y);

    case (round_r)
      ROUND_PRED: cand_ofs = pred_r[3'(k_r-4'd1)];
      ROUND_MAIN: begin
        cand_ofs.x = fst_ofs_t'(grid_i_r) <<< 3;
        cand_ofs.y = fst_ofs_t'(grid_j_r) <<< 3;
      end
      default: begin
        cand_ofs.x = clamp_ofs(step_x, i_half_x);
        cand_ofs.y = clamp_ofs(step_y, i_half_y);
      end
    endcase
  end

  always_comb begin
    o_op = '0;
    o_op.plane = REF_PLANE;
    op_ofs = cand_ofs;
    op_line = '0;
    o_op.kind = OP_CAND;
    o_op.vec.x = fst_ofs_t'(cand_ofs.x <<< 1);
    o_op.vec.y = fst_ofs_t'(cand_ofs.y <<< 1);
    if (round_r == ROUND_PRED && k_r == '0) begin
      o_op.kind = OP_SRC;
      o_op.plane = SRC_PLANE;
      op_ofs = '0;
    end else if (round_r == ROUND_REFINE) begin
      op_ofs.x = center_r.x - 1'b1;
      op_ofs.y = center_r.y - 1'b1;
      o_op.vec = half_vec;
      o_op.shift_x = (half_vec.x >>> 1) == center_r.x;
      o_op.shift_y = (half_vec.y >>> 1) == center_r.y;
      o_op.frac_x = half_vec.x[0];
      o_op.frac_y = half_vec.y[0];
      if (k_r == 4'd0) begin
        o_op.kind = OP_REGION_TOP;
      end else if (k_r == 4'd1) begin
        o_op.kind = OP_REGION_BOTTOM;
        op_line   = 4'd8;
      end else begin
        o_op.kind = OP_HALF;
      end
    end
    o_op.x = fst_coord_t'({bx_r, 3'b000}) + fst_coord_t'(op_ofs.x);
    o_op.y = fst_coord_t'({by_r, 3'b000}) + fst_coord_t'(op_ofs.y) + fst_coord_t'(op_line);
  end

  assign o_op_valid = state_r == S_ISSUE;

  always_comb begin
    case (round_r)
      ROUND_PRED: k_last = K_W'(NUM_PRED);
      ROUND_REFINE: k_last = K_W'(NUM_DIR + 1);
      default: k_last = K_W'(NUM_DIR - 1);
    endcase
    if (round_r == ROUND_MAIN) begin
      issue_last = grid_i_r == $signed({1'b0, i_grid_x}) && grid_j_r == $signed({1'b0, i_grid_y});
    end else begin
      issue_last = k_r == k_last;
    end
  end

  // Results and the best so far
  assign better = i_res_valid && i_res.sad < best_sad_r;
  assign best_vec_nxt = better ? i_res.vec : best_vec_r;
  assign best_sad_nxt = better ? i_res.sad : best_sad_r;
  assign res_cnt_nxt = res_cnt_r + BLOCK_CAND_W'(i_res_valid);
  assign round_end = state_r == S_WAIT && res_cnt_nxt == round_cands_r;

  // Predictors of the block being started
  function automatic fst_ofs_t to_ofs(input fst_ofs_t v, input logic [OFS_W-2:0] half);
    return clamp_ofs((OFS_W + 1)'(v >>> 1), half);
  endfunction

  fst_ofs2_t pred_nxt[NUM_PRED];
  fst_ofs2_t temporal;
  fst_ofs2_t update_base;
  logic [2:0] update_sel;
  logic [15:0] thresh_nxt;

  assign lb_top_right_ok = by_r != '0 && !last_col;
  always_comb begin
    top_right_rd.avail = lb_top_right_ok;
    {top_right_rd.vec, top_right_rd.sad} = lb_top_right_ok ? lb_rdata : '0;
  end

  always_comb begin
    temporal = i_temporal_valid ? i_blk_temporal : '0;
    pred_nxt[0] = '0;
    pred_nxt[1].x = to_ofs(temporal.x, i_half_x);
    pred_nxt[1].y = to_ofs(temporal.y, i_half_y);
    pred_nxt[2].x = to_ofs(left_r.vec.x, i_half_x);
    pred_nxt[2].y = to_ofs(left_r.vec.y, i_half_y);
    pred_nxt[3].x = to_ofs(top_r.vec.x, i_half_x);
    pred_nxt[3].y = to_ofs(top_r.vec.y, i_half_y);
    pred_nxt[4].x = to_ofs(top_right_rd.vec.x, i_half_x);
    pred_nxt[4].y = to_ofs(top_right_rd.vec.y, i_half_y);
    pred_nxt[5].x = to_ofs(top_left_r.vec.x, i_half_x);
    pred_nxt[5].y = to_ofs(top_left_r.vec.y, i_half_y);
    if (bx_r != '0) begin
      update_base = pred_nxt[2];
    end else if (by_r != '0) begin
      update_base = pred_nxt[3];
    end else begin
      update_base = '0;
    end
    update_sel = 3'(bx_r + {by_r[1:0], 1'b0});
    pred_nxt[6].x =
        clamp_ofs((OFS_W + 1)'(update_base.x) + (OFS_W + 1)'(UPD_X[update_sel]), i_half_x);
    pred_nxt[6].y =
        clamp_ofs((OFS_W + 1)'(update_base.y) + (OFS_W + 1)'(UPD_Y[update_sel]), i_half_y);
  end

  // Smallest neighbour SAD and the threshold, as a two-level tree
  function automatic logic [SAD_W:0] smaller(input logic a_ok, input logic [SAD_W-1:0] a_sad,
                                             input logic b_ok, input logic [SAD_W-1:0] b_sad);
    if (a_ok && (!b_ok || a_sad <= b_sad)) begin
      return {1'b1, a_sad};
    end
    return {b_ok, b_sad};
  endfunction

  logic [SAD_W:0] min_left;
  logic [SAD_W:0] min_top;
  logic [SAD_W:0] min_all;

  always_comb begin
    min_left = smaller(left_r.avail, left_r.sad, top_left_r.avail, top_left_r.sad);
    min_top = smaller(top_r.avail, top_r.sad, top_right_rd.avail, top_right_rd.sad);
    min_all = smaller(min_left[SAD_W], min_left[SAD_W-1:0], min_top[SAD_W], min_top[SAD_W-1:0]);
    thresh_nxt = i_tau;
    if (min_all[SAD_W] && 16'(min_all[SAD_W-1:0]) > i_tau) begin
      thresh_nxt = 16'(min_all[SAD_W-1:0]);
    end
  end

  // Path choice after the predictors
  logic main_ok;
  logic step_ok;
  assign main_ok = {3'b000, best_sad_r} > {thresh_r[15:0], 1'b0} && acc_r <= i_lim_main;
  assign step_ok = {3'b000, best_sad_r} > thresh_r && acc_r <= i_lim_step;

  // Block sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      round_r <= ROUND_PRED;
      k_r <= '0;
      res_cnt_r <= '0;
      bx_r <= '0;
      by_r <= '0;
      acc_r <= '0;
      left_r <= '0;
      top_left_r <= '0;
      top_r <= '0;
      top_right_r <= '0;
      best_vec_r <= '0;
      best_sad_r <= SAD_MAX;
      blk_cands_r <= '0;
      blk_static_r <= 1'b0;
      round_cands_r <= '0;
      step_r <= '0;
      center_r <= '0;
      grid_i_r <= '0;
      grid_j_r <= '0;
      thresh_r <= '0;
      for (int p = 0; p < NUM_PRED; p++) begin
        pred_r[p] <= '0;
      end
    end else begin
      if (i_res_valid) begin
        best_vec_r <= best_vec_nxt;
        best_sad_r <= best_sad_nxt;
        res_cnt_r  <= res_cnt_nxt;
      end

      if (grant) begin
        k_r <= k_r + 1'b1;
        if (round_r == ROUND_MAIN) begin
          if (grid_i_r == $signed({1'b0, i_grid_x})) begin
            grid_i_r <= -$signed({1'b0, i_grid_x});
            grid_j_r <= grid_j_r + 1'b1;
          end else begin
            grid_i_r <= grid_i_r + 1'b1;
          end
        end
        if (issue_last) begin
          state_r <= S_WAIT;
        end
      end

      case (state_r)
        S_IDLE: begin
          if (i_start) begin
            state_r <= S_ROW_WAIT;
          end
        end

        S_ROW_WAIT: begin
          if (i_row_go) begin
            state_r <= S_ROW_FIRST;
            by_r <= i_row;
            bx_r <= '0;
            acc_r <= i_acc_row_start;
          end
        end

        S_ROW_FIRST: begin
          left_r <= '0;
          top_r <= '0;
          top_right_r.avail <= by_r != '0;
          {top_right_r.vec, top_right_r.sad} <= (by_r != '0) ? lb_rdata : '0;
          state_r <= S_BLK_LOAD;
        end

        S_BLK_LOAD: begin
          top_left_r <= top_r;
          top_r <= top_right_r;
          state_r <= S_BLK_START;
        end

        S_BLK_START: begin
          top_right_r <= top_right_rd;
          blk_static_r <= i_blk_stat[15];
          if (i_blk_stat[15]) begin
            best_vec_r <= '0;
            best_sad_r <= i_blk_stat[SAD_W-1:0];
            blk_cands_r <= '0;
            state_r <= S_EMIT;
          end else begin
            for (int p = 0; p < NUM_PRED; p++) begin
              pred_r[p] <= pred_nxt[p];
            end
            thresh_r <= {1'b0, thresh_nxt};
            best_sad_r <= SAD_MAX;
            round_r <= ROUND_PRED;
            round_cands_r <= BLOCK_CAND_W'(NUM_PRED);
            blk_cands_r <= BLOCK_CAND_W'(MIN_BLOCK_CAND);
            res_cnt_r <= '0;
            k_r <= '0;
            state_r <= S_ISSUE;
          end
        end

        S_WAIT: begin
          if (round_end) begin
            res_cnt_r <= '0;
            k_r <= '0;
            center_r.x <= best_vec_nxt.x >>> 1;
            center_r.y <= best_vec_nxt.y >>> 1;
            case (round_r)
              ROUND_PRED: state_r <= S_DECIDE;
              ROUND_MAIN: begin
                round_r <= ROUND_STEP;
                round_cands_r <= BLOCK_CAND_W'(NUM_DIR);
                step_r <= 3'd4;
                state_r <= S_ISSUE;
              end
              ROUND_STEP: begin
                if (step_r == 3'd1) begin
                  round_r <= ROUND_REFINE;
                end
                step_r <= step_r >> 1;
                round_cands_r <= BLOCK_CAND_W'(NUM_DIR);
                state_r <= S_ISSUE;
              end
              default: state_r <= S_EMIT;
            endcase
          end
        end

        S_DECIDE: begin
          state_r <= S_ISSUE;
          round_cands_r <= BLOCK_CAND_W'(NUM_DIR);
          step_r <= 3'd4;
          if (main_ok) begin
            round_r <= ROUND_MAIN;
            round_cands_r <= i_main_cnt;
            grid_i_r <= -$signed({1'b0, i_grid_x});
            grid_j_r <= -$signed({1'b0, i_grid_y});
            blk_cands_r <= BLOCK_CAND_W'(MIN_BLOCK_CAND + NUM_STEP_CAND) + i_main_cnt;
          end else if (step_ok) begin
            round_r <= ROUND_STEP;
            blk_cands_r <= BLOCK_CAND_W'(MIN_BLOCK_CAND + NUM_STEP_CAND);
          end else begin
            round_r <= ROUND_REFINE;
          end
        end

        S_EMIT: begin
          if (!vec_full) begin
            left_r <= '{avail: 1'b1, vec: best_vec_r, sad: best_sad_r};
            acc_r <= acc_r + BUDGET_W'(blk_cands_r) - BUDGET_W'(MIN_BLOCK_CAND);
            bx_r <= bx_r + 1'b1;
            state_r <= last_col ? S_ROW_DONE : S_BLK_LOAD;
          end
        end

        S_ROW_DONE: begin
          if (i_row_next) begin
            state_r <= (by_r == i_rows - 1'b1) ? S_IDLE : S_ROW_WAIT;
          end
        end

        default: ;
      endcase
    end
  end

  assign o_row_done = state_r == S_ROW_DONE;
  assign o_blk_rd = state_r == S_BLK_LOAD;
  assign o_blk_col = bx_r;

  // Line buffer: read the previous row's entry one block ahead, write this block's own
  assign lb_re = (state_r == S_ROW_WAIT && i_row_go) || (state_r == S_BLK_LOAD && !last_col);
  assign lb_raddr = (state_r == S_BLK_LOAD) ? LB_AW'(bx_r + 1'b1) : '0;
  assign lb_we = state_r == S_EMIT && !vec_full;

  fst_ram_1r1w #(
      .WIDTH(LB_W),
      .DEPTH(MAX_COLS)
  ) u_line (
      .i_clk  (i_clk),
      .i_we   (lb_we),
      .i_waddr(LB_AW'(bx_r)),
      .i_wdata({best_vec_r, best_sad_r}),
      .i_re   (lb_re),
      .i_raddr(lb_raddr),
      .o_rdata(lb_rdata)
  );

  // Raw vectors
  assign vec_push = lb_we;
  assign vec_new  = '{
      field: FIELD,
      vx: best_vec_r.x,
      vy: best_vec_r.y,
      sad: best_sad_r,
      static_block: blk_static_r
  };

  fst_fifo #(
      .WIDTH($bits(fst_raw_vec_t)),
      .DEPTH(VEC_FIFO_DEPTH)
  ) u_vec (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (vec_push),
      .i_wdata(vec_new),
      .o_full (vec_full),
      .i_pop  (o_vec_valid && i_vec_ready),
      .o_rdata(o_vec),
      .o_empty(vec_empty),
      .o_valid(o_vec_valid),
      .o_level(vec_level)
  );

  assign o_idle = state_r == S_IDLE && vec_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{vec_level, i_blk_stat[14]};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  logic [ROW_CAND_W:0] row_cands_r;
  logic [ROW_CAND_W:0] row_cap;
  logic [SEQ_W-1:0] blocks_r;
  logic is_cand_op;

  assign is_cand_op = o_op.kind == OP_CAND || o_op.kind == OP_HALF;
  assign row_cap = (ROW_CAND_W + 1)'(i_cols) * (ROW_CAND_W + 1)'(CAP_PER_BLOCK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_cands_r <= '0;
      blocks_r <= '0;
    end else begin
      if (i_start || (state_r == S_ROW_WAIT && i_row_go)) begin
        row_cands_r <= '0;
      end else if (grant && is_cand_op) begin
        row_cands_r <= row_cands_r + 1'b1;
      end
      if (i_start) begin
        blocks_r <= '0;
      end else if (vec_push) begin
        blocks_r <= blocks_r + 1'b1;
      end
    end
  end

  a_row_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != S_IDLE |-> row_cands_r <= row_cap);
  a_vec_in_range_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_push |-> $signed(
      best_vec_r.x
  ) <= $signed(
      {1'b0, i_range_x}
  ) && $signed(
      best_vec_r.x
  ) >= -$signed(
      {1'b0, i_range_x}
  ));
  a_vec_in_range_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_push |-> $signed(
      best_vec_r.y
  ) <= $signed(
      {1'b0, i_range_y}
  ) && $signed(
      best_vec_r.y
  ) >= -$signed(
      {1'b0, i_range_y}
  ));
  a_no_vec_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vec_push |-> 32'(blocks_r) < 32'(i_cols) * 32'(i_rows));
  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> (state_r == S_ISSUE || state_r == S_WAIT) && res_cnt_r < round_cands_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);
  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && !i_op_grant |=> o_op_valid && $stable(
      o_op
  ));
  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_EMIT |-> 32'(acc_r) + 32'(blk_cands_r)
      <= 32'(row_cap) + 32'(MIN_BLOCK_CAND) * (32'(i_cols) - 32'(bx_r) - 1));
`endif

endmodule
