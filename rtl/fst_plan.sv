// Projection planner. For every output frame context it emits one plan record per 16-pixel
// run of every output line, in raster order, with the run's displacements, mode and side.
// A pair with a field set is planned from its field: the field is first read once for
// errors, then read again, projected and turned into records. Every other frame, and a pair
// whose field fails to read, is planned here with zero vectors and the motion-compensated
// average, which reads exactly the co-located rows.
module fst_plan
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter bit BIDIR_EN = 1'b1,
    parameter int unsigned MAX_WIDTH = 3840
) (
    input logic i_clk,
    input logic i_rst_n,

    // Output frame contexts
    input  logic         i_ofr_valid,
    output logic         o_ofr_ready,
    input  fst_ofr_ctx_t i_ofr_ctx,

    // Field read client, ID 7
    output logic         o_fld_req_valid,
    input  logic         i_fld_req_ready,
    output fst_rd_req_t  o_fld_req,
    input  logic         i_fld_resp_valid,
    input  fst_rd_resp_t i_fld_resp,

    // Plan records
    output logic          o_rec_valid,
    input  logic          i_rec_ready,
    output fst_plan_rec_t o_rec
);

  localparam logic [PHASE_W-1:0] HALF_PHASE = PHASE_W'(1) << (PHASE_W - 1);
  localparam int unsigned MAX_COLS = MAX_WIDTH / BLOCK_SIZE;
  localparam int unsigned COL_W = $clog2(MAX_COLS);
  localparam int unsigned CNT_W = SIZE_W - 4;

  logic run_r;
  fst_plan_frame_t frame_r;
  logic [SIZE_W-1:0] x_r;
  logic [SIZE_W-1:0] y_r;
  logic first_r;
  logic rec_valid_r;
  fst_plan_rec_t rec_r;
  logic rec_hs;
  logic rec_load;
  logic last_x;
  logic last_y;
  logic ofr_hs;
  fst_plan_frame_t frame_nxt;

  // Field path state
  logic use_field;
  logic field_r;
  logic scan_r;
  logic zero_start;
  logic field_start;
  logic scan_done;
  logic scan_err;
  logic backward_r;
  logic [PHASE_W-1:0] phase_r;
  logic [FADE_W-1:0] fade_r;
  logic weight_load_r;
  logic product_load_r;
  logic [PHASE_W+FADE_W-1:0] product_r;
  logic [PHASE_W:0] weight_a_r;
  logic [PHASE_W:0] weight_b_r;
  logic skip_copy;
  fst_mode_e policy_r;
  logic [7:0] thresh_r;
  logic skip_static_r;
  logic proj_busy;
  logic emit_busy;
  logic blk_valid;
  logic blk_ready;
  logic [31:0] blk;
  logic [CNT_W-1:0] finished;
  logic [CNT_W-1:0] emitted;
  logic plan_we;
  logic [1:0] plan_slot;
  logic [COL_W-1:0] plan_col;
  fst_vec_t plan_vec;
  fst_mode_e plan_mode;
  fst_side_e plan_side;
  logic plan_colo;
  logic plan_copy;
  logic field_rec_valid;
  fst_plan_rec_t field_rec;
  logic [AXI_ADDR_W-1:0] field_base;
  logic backward;

  assign ofr_hs = i_ofr_valid && o_ofr_ready;
  assign o_ofr_ready = i_rst_n && !run_r && !field_r;
  assign rec_hs = rec_valid_r && i_rec_ready;

  // With skip repeats a pair at phase 0 is a copy of A, as a frame shown alone
  assign skip_copy = i_ofr_ctx.ocfg.skip_repeat && i_ofr_ctx.phase == '0;

  // Zero vectors for LONE, NO_FIELD and BAD frames, policies 6 and 7 and skipped repeats.
  // Policy 6 still reads the field when static blocks are skipped, for their static bits.
  assign use_field = !i_ofr_ctx.flags[OFLAG_NO_FIELD] && !i_ofr_ctx.flags[OFLAG_BAD]
      && !i_ofr_ctx.flags[OFLAG_LONE]
      && (i_ofr_ctx.ocfg.mode != MODE_BLEND || i_ofr_ctx.ocfg.skip_static)
      && i_ofr_ctx.ocfg.mode != MODE_REPEAT && !skip_copy;
  assign zero_start = (ofr_hs && !use_field) || (scan_r && scan_done && scan_err);
  assign field_start = scan_r && scan_done && !scan_err;
  assign backward = BIDIR_EN && i_ofr_ctx.phase >= HALF_PHASE;
  assign field_base = i_ofr_ctx.field_slot_base + (backward ? WS_BWD_OFS : WS_FWD_OFS);
  assign rec_load = run_r && (!rec_valid_r || rec_hs);
  assign last_x = x_r == frame_r.width - SIZE_W'(RUN_PIX);
  assign last_y = y_r == frame_r.height - 1'b1;

  // Frame settings. Mode policy 7 copies the nearer frame, so the copy path reads B as A
  // when the phase is at or past one half.
  always_comb begin
    logic lone;
    logic repeat_b;
    lone = i_ofr_ctx.flags[OFLAG_LONE] || i_ofr_ctx.ocfg.mode == MODE_REPEAT || skip_copy;
    repeat_b = !i_ofr_ctx.flags[OFLAG_LONE] && i_ofr_ctx.ocfg.mode == MODE_REPEAT
        && i_ofr_ctx.phase >= HALF_PHASE;
    frame_nxt.a_base = repeat_b ? i_ofr_ctx.b_base : i_ofr_ctx.a_base;
    frame_nxt.a_stride = repeat_b ? i_ofr_ctx.b_stride : i_ofr_ctx.a_stride;
    frame_nxt.b_base = i_ofr_ctx.b_base;
    frame_nxt.b_stride = i_ofr_ctx.b_stride;
    frame_nxt.width = i_ofr_ctx.width;
    frame_nxt.height = i_ofr_ctx.height;
    frame_nxt.lone = lone;
    frame_nxt.temporal_weight = 9'((17'(i_ofr_ctx.phase) + 17'd128) >> 8);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      rec_valid_r <= 1'b0;
    end else begin
      if (zero_start) begin
        run_r <= 1'b1;
      end else if (rec_load && last_x && last_y) begin
        run_r <= 1'b0;
      end
      if (rec_load) begin
        rec_valid_r <= 1'b1;
      end else if (rec_hs) begin
        rec_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ofr_hs) begin
      frame_r <= frame_nxt;
    end
    if (zero_start) begin
      x_r <= '0;
      y_r <= '0;
      first_r <= 1'b1;
    end else if (rec_load) begin
      first_r <= 1'b0;
      if (last_x) begin
        x_r <= '0;
        y_r <= y_r + 1'b1;
      end else begin
        x_r <= x_r + SIZE_W'(RUN_PIX);
      end
    end
  end

  // Zero-vector record of the next run
  always_ff @(posedge i_clk) begin
    if (rec_load) begin
      rec_r <= '0;
      rec_r.frame <= frame_r;
      rec_r.sof <= first_r;
      rec_r.eol <= last_x;
      rec_r.eof <= last_x && last_y;
      rec_r.x <= x_r;
      rec_r.y <= y_r;
      rec_r.mode <= MODE_MCA;
      rec_r.side <= SIDE_BOTH;
    end
  end

  // Field path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_r <= 1'b0;
      scan_r  <= 1'b0;
    end else begin
      if (ofr_hs && use_field) begin
        field_r <= 1'b1;
        scan_r  <= 1'b1;
      end else if (scan_r && scan_done) begin
        scan_r  <= 1'b0;
        field_r <= !scan_err;
      end else if (field_r && !scan_r && !proj_busy && !emit_busy) begin
        field_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ofr_hs) begin
      backward_r <= backward;
      phase_r <= i_ofr_ctx.phase;
      fade_r <= FADE_FULL - i_ofr_ctx.blend_level;
      policy_r <= i_ofr_ctx.ocfg.mode;
      thresh_r <= i_ofr_ctx.ocfg.conf_thresh;
      skip_static_r <= i_ofr_ctx.ocfg.skip_static;
    end
  end

  // Faded weights from one product per frame, two cycles after the context is taken. The field
  // scan takes far longer, so they are ready before the projector starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_load_r <= 1'b0;
      weight_load_r  <= 1'b0;
    end else begin
      product_load_r <= ofr_hs;
      weight_load_r  <= product_load_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [PHASE_W+FADE_W:0] rest;
    rest = {1'b0, fade_r, PHASE_W'(0)} - (PHASE_W + FADE_W + 1)'(product_r);
    if (product_load_r) begin
      product_r <= (PHASE_W + FADE_W)'(phase_r) * (PHASE_W + FADE_W)'(fade_r);
    end
    if (weight_load_r) begin
      weight_a_r <= (PHASE_W + 1)'((product_r + (PHASE_W + FADE_W)'(128)) >> 8);
      weight_b_r <= (PHASE_W + 1)'((rest + (PHASE_W + FADE_W + 1)'(128)) >> 8);
    end
  end

  fst_plan_fetch u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (ofr_hs && use_field),
      .i_base      (field_base),
      .i_cols      (CNT_W'(i_ofr_ctx.width >> 4)),
      .i_rows      (CNT_W'((i_ofr_ctx.height + 12'd15) >> 4)),
      .o_scan_done (scan_done),
      .o_scan_err  (scan_err),
      .i_read      (field_start),
      .o_req_valid (o_fld_req_valid),
      .i_req_ready (i_fld_req_ready),
      .o_req       (o_fld_req),
      .i_resp_valid(i_fld_resp_valid),
      .i_resp      (i_fld_resp),
      .o_blk_valid (blk_valid),
      .i_blk_ready (blk_ready),
      .o_blk       (blk)
  );

  fst_plan_proj #(
      .BIDIR_EN(BIDIR_EN),
      .MAX_COLS(MAX_COLS)
  ) u_proj (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (field_start),
      .i_phase      (phase_r),
      .i_weight_a   (weight_a_r),
      .i_weight_b   (weight_b_r),
      .i_backward   (backward_r),
      .i_width      (frame_r.width),
      .i_height     (frame_r.height),
      .i_cols       (CNT_W'(frame_r.width >> 4)),
      .i_rows       (CNT_W'((frame_r.height + 12'd15) >> 4)),
      .i_policy     (policy_r),
      .i_conf_thresh(thresh_r),
      .i_skip_static(skip_static_r),
      .o_busy       (proj_busy),
      .i_blk_valid  (blk_valid),
      .o_blk_ready  (blk_ready),
      .i_blk        (blk),
      .i_emitted    (emitted),
      .o_finished   (finished),
      .o_plan_we    (plan_we),
      .o_plan_slot  (plan_slot),
      .o_plan_col   (plan_col),
      .o_plan_vec   (plan_vec),
      .o_plan_mode  (plan_mode),
      .o_plan_side  (plan_side),
      .o_plan_colo  (plan_colo),
      .o_plan_copy  (plan_copy)
  );

  fst_plan_emit #(
      .MAX_COLS(MAX_COLS)
  ) u_emit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (field_start),
      .i_frame    (frame_r),
      .o_busy     (emit_busy),
      .i_finished (finished),
      .o_emitted  (emitted),
      .i_plan_we  (plan_we),
      .i_plan_slot(plan_slot),
      .i_plan_col (plan_col),
      .i_plan_vec (plan_vec),
      .i_plan_mode(plan_mode),
      .i_plan_side(plan_side),
      .i_plan_colo(plan_colo),
      .i_plan_copy(plan_copy),
      .o_rec_valid(field_rec_valid),
      .i_rec_ready(i_rec_ready),
      .o_rec      (field_rec)
  );

  // Only one path runs at a time
  assign o_rec_valid = rec_valid_r || field_rec_valid;
  assign o_rec = field_rec_valid ? field_rec : rec_r;

  /* verilator lint_off UNUSEDSIGNAL */
  // Sequence numbers, strides and most output settings are not needed for planning
  logic unused;
  assign unused = ^{i_ofr_ctx};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ofr_ready);
  a_no_reads_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_fld_req_valid);
  a_no_records_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rec_valid);
  // The scheduler may withdraw an offer to decide again, but never changes it while offered
  a_ctx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ofr_valid && !o_ofr_ready |=> !i_ofr_valid || $stable(
      i_ofr_ctx
  ));
  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));
  a_size_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ofr_hs |-> i_ofr_ctx.width[3:0] == '0 && i_ofr_ctx.width >= SIZE_W'(MIN_WIDTH)
    && i_ofr_ctx.height >= SIZE_W'(MIN_HEIGHT));
  a_weights_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    field_start |-> !product_load_r && !weight_load_r);
  a_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rec_valid_r && field_rec_valid));
  a_zero_frame_no_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> !o_fld_req_valid);
`endif

endmodule
