// Motion estimator. Two field engines, forward and backward, search the blocks of one block
// row at a time and share the window reads and the SAD array through the issue arbiter, so
// that each hides the other's round latency. The row fetch keeps B's block statistics and the
// temporal vectors one row ahead, and the window row is released once both fields are done.
module fst_me
  import fst_pkg::*;
  import fst_me_pkg::*;
  import fst_me_op_pkg::*;
#(
    parameter bit          BIDIR_EN  = 1'b1,
    parameter int unsigned MAX_WIDTH = 3840
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Pair
    input  logic         i_est_valid,
    output logic         o_est_ready,
    input  fst_est_ctx_t i_est_ctx,

    // Search window
    output logic                        o_swin_start,
    output fst_swin_ctx_t               o_swin_ctx,
    output logic           [BROW_W-1:0] o_swin_row,
    input  logic                        i_swin_row_ready,
    output logic                        o_swin_row_release,
    output logic                        o_swin_rd_valid,
    output fst_swin_req_t               o_swin_rd_req,
    input  logic                        i_swin_rd_valid,
    input  fst_swin_data_t              i_swin_rd_data,
    input  logic                        i_swin_err,

    // SAD array
    output logic                     o_sad_valid,
    output fst_blk_t                 o_sad_cur,
    output fst_blk_t                 o_sad_cand,
    output fst_sad_tag_t             o_sad_tag,
    input  logic                     i_sad_valid,
    input  logic         [SAD_W-1:0] i_sad,
    input  fst_sad_tag_t             i_sad_tag,

    // Statistics and temporal reads
    output logic         o_fld_req_valid,
    input  logic         i_fld_req_ready,
    output fst_rd_req_t  o_fld_req,
    input  logic         i_fld_resp_valid,
    input  fst_rd_resp_t i_fld_resp,

    // Raw vectors
    output logic         o_vec_valid,
    input  logic         i_vec_ready,
    output fst_raw_vec_t o_vec,

    output logic o_err,
    output logic o_busy
);

  localparam int unsigned MAX_COLS = MAX_WIDTH / BLOCK_SIZE;
  localparam int unsigned NUM_ENG = BIDIR_EN ? 2 : 1;
  localparam int unsigned SETTLE = 2;

  typedef enum logic [1:0] {
    T_IDLE,
    T_SETUP,
    T_RUN,
    T_DRAIN
  } top_state_e;

  top_state_e state_r;
  fst_est_ctx_t ctx_r;
  logic accept;
  logic start_r;
  logic err_r;

  assign accept = i_est_valid && o_est_ready;
  assign o_est_ready = i_rst_n && state_r == T_IDLE;

  // Pair settings
  logic [BCOL_W-1:0] cols_r;
  logic [BROW_W-1:0] rows_r;
  logic [OFS_W-2:0] range_x_r;
  logic [OFS_W-2:0] range_y_r;
  logic [OFS_W-2:0] half_x;
  logic [OFS_W-2:0] half_y;
  logic [3:0] grid_x;
  logic [3:0] grid_y;
  logic [BLOCK_CAND_W-1:0] main_cnt_r;
  logic [BUDGET_W-1:0] cap_r;
  logic [BUDGET_W-1:0] lim_main;
  logic [BUDGET_W-1:0] lim_step;
  logic [BUDGET_W-1:0] acc_row_start;
  logic [SIZE_W-1:0] stat_pitch;
  logic [SIZE_W-1:0] temp_pitch;
  logic [SIZE_W-1:0] plane_pitch;
  logic [3:0] stat_lines;
  logic [3:0] temp_lines;

  assign half_x = range_x_r >> 1;
  assign half_y = range_y_r >> 1;
  assign grid_x = 4'(half_x >> 3);
  assign grid_y = 4'(half_y >> 3);
  assign lim_step = cap_r - BUDGET_W'(MIN_BLOCK_CAND + NUM_STEP_CAND);
  assign lim_main = lim_step - BUDGET_W'(main_cnt_r);
  assign acc_row_start = BUDGET_W'({cols_r, 4'h0}) - BUDGET_W'(cols_r) - BUDGET_W'(MIN_BLOCK_CAND);
  assign stat_pitch = SIZE_W'(round_up_line(AXI_ADDR_W'({cols_r, 1'b0})));
  assign temp_pitch = SIZE_W'(round_up_line(AXI_ADDR_W'({cols_r, 2'b00})));
  assign plane_pitch = SIZE_W'(round_up_line(AXI_ADDR_W'(ctx_r.cfg.width >> 1)));
  assign stat_lines = 4'(({1'b0, cols_r} + 9'd31) >> 5);
  assign temp_lines = 4'(({1'b0, cols_r} + 9'd15) >> 4);

  always_ff @(posedge i_clk) begin
    if (accept) begin
      ctx_r <= i_est_ctx;
      cols_r <= BCOL_W'(i_est_ctx.cfg.width >> 4);
      rows_r <= BROW_W'((i_est_ctx.cfg.height + 12'd15) >> 4);
      range_x_r <= (i_est_ctx.cfg.range_x > 7'(MAX_RANGE_X)) ? 7'(MAX_RANGE_X)
          : i_est_ctx.cfg.range_x;
      range_y_r <= (i_est_ctx.cfg.range_y > 6'(MAX_RANGE_Y)) ? 7'(MAX_RANGE_Y)
          : 7'(i_est_ctx.cfg.range_y);
    end
    if (state_r == T_SETUP) begin
      main_cnt_r <= BLOCK_CAND_W'((5'({grid_x, 1'b1})) * (5'({grid_y, 1'b1})));
      cap_r <= BUDGET_W'({cols_r, 5'h00}) + BUDGET_W'({cols_r, 4'h0});
    end
  end

  // Rows
  logic [BROW_W-1:0] cur_row_r;
  logic [BROW_W:0] rows_done;
  logic [1:0] settle_r;
  logic row_go;
  logic row_next;
  logic [NUM_FIELDS-1:0] eng_row_done;
  logic [NUM_FIELDS-1:0] eng_idle;
  logic all_row_done;
  logic issue_busy;
  logic fetch_idle;
  logic fetch_err;

  assign all_row_done = &eng_row_done[NUM_ENG-1:0];
  assign row_next = state_r == T_RUN && all_row_done;
  assign row_go = state_r == T_RUN && settle_r == '0 && rows_done > {1'b0, cur_row_r}
      && i_swin_row_ready && !all_row_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= T_IDLE;
      start_r <= 1'b0;
      cur_row_r <= '0;
      settle_r <= '0;
      err_r <= 1'b0;
    end else begin
      start_r <= 1'b0;
      if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
      if (accept) begin
        err_r <= 1'b0;
      end else if (fetch_err || i_swin_err) begin
        err_r <= 1'b1;
      end

      case (state_r)
        T_IDLE: begin
          if (accept) begin
            state_r <= T_SETUP;
          end
        end
        T_SETUP: begin
          state_r   <= T_RUN;
          start_r   <= 1'b1;
          cur_row_r <= '0;
          settle_r  <= 2'(SETTLE);
        end
        T_RUN: begin
          if (row_next) begin
            settle_r <= 2'(SETTLE);
            if (cur_row_r == rows_r - 1'b1) begin
              state_r <= T_DRAIN;
            end else begin
              cur_row_r <= cur_row_r + 1'b1;
            end
          end
        end
        T_DRAIN: begin
          if (&eng_idle[NUM_ENG-1:0] && !issue_busy && fetch_idle && !o_vec_valid) begin
            state_r <= T_IDLE;
          end
        end
        default: state_r <= T_IDLE;
      endcase
    end
  end

  assign o_swin_start = start_r;
  assign o_swin_ctx = '{
          a_plane: ctx_r.a_slot_base + WS_LUMA_OFS,
          b_plane: ctx_r.b_slot_base + WS_LUMA_OFS,
          pitch: plane_pitch,
          width2: ctx_r.cfg.width >> 1,
          height2: ctx_r.cfg.height >> 1
      };
  assign o_swin_row = cur_row_r;
  assign o_swin_row_release = row_next;
  assign o_err = err_r;
  assign o_busy = state_r != T_IDLE;

  // Row fetch
  logic [NUM_FIELDS-1:0] blk_rd;
  logic [BCOL_W-1:0] blk_col[NUM_FIELDS];
  logic [15:0] blk_stat[NUM_FIELDS];
  fst_ofs2_t blk_temporal[NUM_FIELDS];

  fst_me_fetch #(
      .BIDIR_EN(BIDIR_EN)
  ) u_fetch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start_r),
      .i_stat_base     (ctx_r.b_slot_base + WS_BSTAT_OFS),
      .i_temp_base     (ctx_r.a_slot_base + WS_FWD_OFS),
      .i_stat_pitch    (stat_pitch),
      .i_temp_pitch    (temp_pitch),
      .i_stat_lines    (stat_lines),
      .i_temp_lines    (temp_lines),
      .i_rows          (rows_r),
      .i_temporal_valid(ctx_r.prev_field_valid),
      .i_cur_row       (cur_row_r),
      .o_rows_done     (rows_done),
      .o_req_valid     (o_fld_req_valid),
      .i_req_ready     (i_fld_req_ready),
      .o_req           (o_fld_req),
      .i_resp_valid    (i_fld_resp_valid),
      .i_resp          (i_fld_resp),
      .i_rd            (blk_rd),
      .i_rd_col        (blk_col),
      .i_rd_par        (cur_row_r[0]),
      .o_stat          (blk_stat),
      .o_temporal      (blk_temporal),
      .o_err           (fetch_err),
      .o_idle          (fetch_idle)
  );

  // Field engines
  logic [NUM_FIELDS-1:0] op_valid;
  fst_op_t op[NUM_FIELDS];
  logic [NUM_FIELDS-1:0] op_grant;
  logic [NUM_FIELDS-1:0] res_valid;
  fst_cand_res_t res;
  logic [NUM_FIELDS-1:0] vec_valid;
  logic [NUM_FIELDS-1:0] vec_ready;
  fst_raw_vec_t vec[NUM_FIELDS];

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
    if (f < NUM_ENG) begin : g_engine
      fst_me_field #(
          .FIELD   (fst_field_e'(f)),
          .MAX_COLS(MAX_COLS)
      ) u_field (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_start         (start_r),
          .i_cols          (cols_r),
          .i_rows          (rows_r),
          .i_half_x        (half_x),
          .i_half_y        (half_y),
          .i_range_x       (range_x_r),
          .i_range_y       (range_y_r),
          .i_grid_x        (grid_x),
          .i_grid_y        (grid_y),
          .i_main_cnt      (main_cnt_r),
          .i_lim_main      (lim_main),
          .i_lim_step      (lim_step),
          .i_acc_row_start (acc_row_start),
          .i_tau           (ctx_r.cfg.me_thresh),
          .i_temporal_valid(ctx_r.prev_field_valid),
          .i_row           (cur_row_r),
          .i_row_go        (row_go),
          .o_row_done      (eng_row_done[f]),
          .i_row_next      (row_next),
          .o_blk_rd        (blk_rd[f]),
          .o_blk_col       (blk_col[f]),
          .i_blk_stat      (blk_stat[f]),
          .i_blk_temporal  (blk_temporal[f]),
          .o_op_valid      (op_valid[f]),
          .o_op            (op[f]),
          .i_op_grant      (op_grant[f]),
          .i_res_valid     (res_valid[f]),
          .i_res           (res),
          .o_vec_valid     (vec_valid[f]),
          .i_vec_ready     (vec_ready[f]),
          .o_vec           (vec[f]),
          .o_idle          (eng_idle[f])
      );
    end else begin : g_none
      assign eng_row_done[f] = 1'b1;
      assign eng_idle[f] = 1'b1;
      assign blk_rd[f] = 1'b0;
      assign blk_col[f] = '0;
      assign op_valid[f] = 1'b0;
      assign op[f] = '0;
      assign vec_valid[f] = 1'b0;
      assign vec[f] = '0;
    end
  end

  // Issue arbiter, window reads and the SAD array
  fst_me_issue u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_op_valid     (op_valid),
      .i_op           (op),
      .o_op_grant     (op_grant),
      .o_swin_rd_valid(o_swin_rd_valid),
      .o_swin_rd_req  (o_swin_rd_req),
      .i_swin_rd_valid(i_swin_rd_valid),
      .i_swin_rd_data (i_swin_rd_data),
      .o_sad_valid    (o_sad_valid),
      .o_sad_cur      (o_sad_cur),
      .o_sad_cand     (o_sad_cand),
      .o_sad_tag      (o_sad_tag),
      .i_sad_valid    (i_sad_valid),
      .i_sad          (i_sad),
      .i_sad_tag      (i_sad_tag),
      .o_res_valid    (res_valid),
      .o_res          (res),
      .o_busy         (issue_busy)
  );

  // Raw vector output, the two fields taken in turn
  logic out_valid_r;
  fst_raw_vec_t out_vec_r;
  logic out_prio_r;
  logic out_take;
  logic out_pick;

  assign out_take = !out_valid_r || i_vec_ready;
  assign out_pick = vec_valid[out_prio_r] ? out_prio_r : !out_prio_r;

  always_comb begin
    vec_ready = '0;
    vec_ready[out_pick] = out_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_prio_r  <= 1'b0;
    end else if (out_take) begin
      out_valid_r <= |vec_valid;
      if (|vec_valid) begin
        out_prio_r <= !out_pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_take && |vec_valid) begin
      out_vec_r <= vec[out_pick];
    end
  end

  assign o_vec_valid = out_valid_r;
  assign o_vec = out_vec_r;

  /* verilator lint_off UNUSEDSIGNAL */
  // The estimator has no clock gate of its own, the SAD array gates itself. The backward
  // handshakes are left open without BIDIR_EN.
  logic unused;
  assign unused = ^{
    i_test_mode,
    i_gate_en,
    ctx_r.seq_a,
    ctx_r.seq_b,
    ctx_r.pair_bad,
    ctx_r.cfg,
    eng_row_done,
    eng_idle,
    op_grant,
    res_valid,
    vec_ready
  };
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  logic [31:0] vec_count_r[NUM_FIELDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_r) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        vec_count_r[f] <= '0;
      end
    end else if (o_vec_valid && i_vec_ready) begin
      vec_count_r[o_vec.field] <= vec_count_r[o_vec.field] + 1'b1;
    end
  end

  a_vec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vec_valid && !i_vec_ready |=> o_vec_valid && $stable(
      o_vec
  ));
  a_no_vec_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vec_valid && i_vec_ready |-> vec_count_r[o_vec.field] < 32'(cols_r) * 32'(rows_r));
  a_fwd_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vec_valid |-> BIDIR_EN || o_vec.field == FIELD_FWD);
  a_vec_range_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vec_valid |-> $signed(
      o_vec.vx
  ) <= $signed(
      {1'b0, range_x_r}
  ) && $signed(
      o_vec.vx
  ) >= -$signed(
      {1'b0, range_x_r}
  ));
  a_vec_range_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vec_valid |-> $signed(
      o_vec.vy
  ) <= $signed(
      {1'b0, range_y_r}
  ) && $signed(
      o_vec.vy
  ) >= -$signed(
      {1'b0, range_y_r}
  ));
  a_release_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swin_row_release |-> state_r == T_RUN);
`endif

endmodule
