// Projection planner. For every output frame context it emits one plan record per 16-pixel
// run of every output line, in raster order, with the run's displacements, mode and side.
// Field reading and projection are not built yet, so every frame is planned with zero
// vectors and the motion-compensated average, which reads exactly the co-located rows.
module fst_plan
  import fst_pkg::*;
  import fst_plan_pkg::*;
(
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

  assign ofr_hs = i_ofr_valid && o_ofr_ready;
  assign o_ofr_ready = i_rst_n && !run_r;
  assign rec_hs = rec_valid_r && i_rec_ready;
  assign rec_load = run_r && (!rec_valid_r || rec_hs);
  assign last_x = x_r == frame_r.width - SIZE_W'(RUN_PIX);
  assign last_y = y_r == frame_r.height - 1'b1;

  // Frame settings. Mode policy 7 copies the nearer frame, so the copy path reads B as A
  // when the phase is at or past one half.
  always_comb begin
    logic lone;
    logic repeat_b;
    lone = i_ofr_ctx.flags[OFLAG_LONE] || i_ofr_ctx.ocfg.mode == MODE_REPEAT;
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
      if (ofr_hs) begin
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

  assign o_rec_valid = rec_valid_r;
  assign o_rec = rec_r;

  // No field reads until projection is built
  assign o_fld_req_valid = 1'b0;
  assign o_fld_req = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Field read responses and unused context fields wait for projection planning
  logic unused;
  assign unused = ^{i_fld_req_ready, i_fld_resp_valid, i_fld_resp, i_ofr_ctx};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ofr_ready && !o_fld_req_valid);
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
  a_no_field_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fld_resp_valid);
`endif

endmodule
