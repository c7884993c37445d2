// Ingest unit: builds the half-resolution luma plane of a new frame with its block
// statistics, static map and frame record in the frame's workspace slot. The reader fetches
// the even rows and the previous plane, the statistics stage packs and accumulates, and
// this level writes the lines, finishes the frame record once every earlier write has its
// response, and reports the result. The unit's clock stops while it is idle.
module fst_decim
  import fst_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 3840,
    parameter int unsigned MAX_HEIGHT = 2160
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // ingest stage
    input  logic         i_ing_valid,
    output logic         o_ing_ready,
    input  fst_ing_ctx_t i_ing_ctx,
    output logic         o_ing_done,
    output fst_ing_res_t o_ing_res,

    // new frame reads (ID 4)
    output logic         o_new_req_valid,
    input  logic         i_new_req_ready,
    output fst_rd_req_t  o_new_req,
    input  logic         i_new_resp_valid,
    input  fst_rd_resp_t i_new_resp,

    // previous plane reads (ID 5)
    output logic         o_prev_req_valid,
    input  logic         i_prev_req_ready,
    output fst_rd_req_t  o_prev_req,
    input  logic         i_prev_resp_valid,
    input  fst_rd_resp_t i_prev_resp,

    // workspace writes
    output logic        o_wr_req_valid,
    input  logic        i_wr_req_ready,
    output fst_wr_req_t o_wr_req,
    input  logic        i_wr_done_valid,
    input  logic        i_wr_done_err
);

  localparam int unsigned HIST_W = 2 * (SIZE_W - 1);
  localparam int unsigned WR_DEPTH = 3;
  localparam int unsigned MUL_W = 31;
  localparam int unsigned MUL_STEPS = SIZE_W - 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_RUN,
    ST_FLUSH,
    ST_DIFF,
    ST_FLAGS,
    ST_RECORD,
    ST_FINISH
  } state_e;

  // Clock gate, open through reset and from the accepting cycle to the done pulse
  logic   gclk;
  logic   gate_open;
  state_e state_r;
  logic   ready_r;
  logic   done_r;

  assign gate_open = !i_gate_en || !i_rst_n || i_ing_valid || (state_r != ST_IDLE) || !ready_r
      || done_r;

  fst_clkgate u_gate (
      .i_clk    (i_clk),
      .i_en     (gate_open),
      .i_test_en(i_test_mode),
      .o_gclk   (gclk)
  );

  // Frame setup
  fst_ing_ctx_t ctx_r;
  logic accept;
  logic [SIZE_W-1:0] width;
  logic [SIZE_W-1:0] height;
  logic [SIZE_W-5:0] read_last_r;
  logic [SIZE_W-4:0] beat_last_r;
  logic [SIZE_W-2:0] row_last_r;
  logic [SIZE_W-1:0] plane_pitch_r;
  logic [SIZE_W-3:0] stat_pitch_r;
  logic [SIZE_W-8:0] line_last_r;
  logic [SIZE_W-6:0] prev_beats_r;

  assign accept = i_ing_valid && ready_r;
  assign width  = i_ing_ctx.cfg.width;
  assign height = i_ing_ctx.cfg.height;

  // Plane lines per row ceil(width/128), used beats per previous row ceil(width/64) and
  // statistics lines per block row ceil(width/512)
  logic [SIZE_W-7:0] plane_lines;
  logic [SIZE_W-6:0] prev_beats;
  logic [SIZE_W-9:0] stat_lines;

  assign plane_lines = {1'b0, width[SIZE_W-1:7]} + (SIZE_W - 6)'(width[6:0] != '0);
  assign prev_beats  = {1'b0, width[SIZE_W-1:6]} + (SIZE_W - 5)'(width[5:0] != '0);
  assign stat_lines  = {1'b0, width[SIZE_W-1:9]} + (SIZE_W - 8)'(width[8:0] != '0);

  always_ff @(posedge gclk) begin
    if (accept) begin
      ctx_r <= i_ing_ctx;
      read_last_r <= width[SIZE_W-1:4] - 1'b1;
      beat_last_r <= width[SIZE_W-1:3] - 1'b1;
      row_last_r <= height[SIZE_W-1:1] - 1'b1;
      plane_pitch_r <= {plane_lines, 6'd0};
      stat_pitch_r <= {stat_lines, 6'd0};
      line_last_r <= (SIZE_W - 7)'(plane_lines - 1'b1);
      prev_beats_r <= prev_beats;
    end
  end

  // Control
  logic start;
  logic stats_done;
  logic reader_idle;
  logic mul_done;
  logic wr_idle;
  logic [4:0] bin_r;
  logic diff_valid_r;
  logic record_line_r;
  logic record_push;

  assign start = (state_r == ST_START);

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      ready_r <= 1'b0;
      done_r <= 1'b0;
      bin_r <= '0;
      record_line_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          ready_r <= !accept;
          if (accept) begin
            state_r <= ST_START;
          end
        end
        ST_START: state_r <= ST_RUN;
        ST_RUN: begin
          if (stats_done && reader_idle && mul_done) begin
            state_r <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          bin_r <= '0;
          if (wr_idle) begin
            state_r <= ST_DIFF;
          end
        end
        ST_DIFF: begin
          bin_r <= bin_r + 1'b1;
          if (bin_r == 5'(HIST_BINS)) begin
            state_r <= ST_FLAGS;
          end
        end
        ST_FLAGS: begin
          record_line_r <= 1'b0;
          state_r <= ST_RECORD;
        end
        ST_RECORD: begin
          if (record_push) begin
            record_line_r <= 1'b1;
            if (record_line_r) begin
              state_r <= ST_FINISH;
            end
          end
        end
        ST_FINISH: begin
          if (wr_idle) begin
            state_r <= ST_IDLE;
            ready_r <= 1'b1;
            done_r  <= 1'b1;
          end
        end
        default:  state_r <= ST_IDLE;
      endcase
    end
  end

  // Reader and statistics
  logic plane_valid;
  logic [31:0] plane_data;
  logic plane_pop;
  logic prev_valid;
  logic [AXI_DATA_W-1:0] prev_data;
  logic prev_pop;
  logic [HIST_BINS-1:0][31:0] hist_prev;
  logic read_err;
  logic stats_push;
  fst_wr_req_t stats_line;
  logic [2:0] wr_free;
  logic [31:0] frame_sad;
  logic [31:0] static_count;
  logic [HIST_BINS-1:0][HIST_W-1:0] hist;

  fst_decim_reader u_reader (
      .i_clk            (gclk),
      .i_rst_n          (i_rst_n),
      .i_start          (start),
      .i_base           (ctx_r.base),
      .i_stride         (ctx_r.stride),
      .i_prev_base      (ctx_r.prev_slot_base),
      .i_prev_en        (ctx_r.prev_valid),
      .i_read_last      (read_last_r),
      .i_row_last       (row_last_r),
      .i_plane_pitch    (plane_pitch_r),
      .i_line_last      (line_last_r),
      .i_prev_beats     (prev_beats_r),
      .o_new_req_valid  (o_new_req_valid),
      .i_new_req_ready  (i_new_req_ready),
      .o_new_req        (o_new_req),
      .i_new_resp_valid (i_new_resp_valid),
      .i_new_resp       (i_new_resp),
      .o_prev_req_valid (o_prev_req_valid),
      .i_prev_req_ready (i_prev_req_ready),
      .o_prev_req       (o_prev_req),
      .i_prev_resp_valid(i_prev_resp_valid),
      .i_prev_resp      (i_prev_resp),
      .o_plane_valid    (plane_valid),
      .o_plane_data     (plane_data),
      .i_plane_pop      (plane_pop),
      .o_prev_valid     (prev_valid),
      .o_prev_data      (prev_data),
      .i_prev_pop       (prev_pop),
      .o_hist_prev      (hist_prev),
      .o_read_err       (read_err),
      .o_idle           (reader_idle)
  );

  fst_decim_stats #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_stats (
      .i_clk          (gclk),
      .i_rst_n        (i_rst_n),
      .i_start        (start),
      .i_prev_en      (ctx_r.prev_valid),
      .i_beat_last    (beat_last_r),
      .i_row_last     (row_last_r),
      .i_plane_pitch  (plane_pitch_r),
      .i_stat_pitch   (stat_pitch_r),
      .i_static_thresh(ctx_r.cfg.static_thresh),
      .i_slot_base    (ctx_r.slot_base),
      .i_plane_valid  (plane_valid),
      .i_plane_data   (plane_data),
      .o_plane_pop    (plane_pop),
      .i_prev_valid   (prev_valid),
      .i_prev_data    (prev_data),
      .o_prev_pop     (prev_pop),
      .o_push         (stats_push),
      .o_line         (stats_line),
      .i_wr_free      (wr_free),
      .o_done         (stats_done),
      .o_frame_sad    (frame_sad),
      .o_static_count (static_count),
      .o_hist         (hist)
  );

  // Thresholds in pixels: N = (width/2)(height/2), then scene_thresh N and repeat
  // threshold N, by shift-add while the frame streams in.
  logic [1:0] mul_phase_r;
  logic [3:0] mul_step_r;
  logic [MUL_W-1:0] mul_acc_r;
  logic [MUL_W-1:0] mul_cand_r;
  logic [SIZE_W-2:0] mul_plier_r;
  logic [MUL_W-1:0] pixels_r;
  logic [MUL_W-1:0] scene_limit_r;
  logic [MUL_W-1:0] repeat_limit_r;
  logic [MUL_W-1:0] mul_sum;

  assign mul_done = (mul_phase_r == 2'd3);

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      mul_phase_r <= 2'd3;
      mul_step_r  <= '0;
    end else if (start) begin
      mul_phase_r <= 2'd0;
      mul_step_r  <= '0;
    end else if (!mul_done) begin
      if (mul_step_r == 4'(MUL_STEPS - 1)) begin
        mul_step_r  <= '0;
        mul_phase_r <= mul_phase_r + 1'b1;
      end else begin
        mul_step_r <= mul_step_r + 1'b1;
      end
    end
  end

  assign mul_sum = mul_acc_r + (mul_plier_r[0] ? mul_cand_r : '0);

  always_ff @(posedge gclk) begin
    if (start) begin
      mul_acc_r   <= '0;
      mul_cand_r  <= MUL_W'(ctx_r.cfg.width[SIZE_W-1:1]);
      mul_plier_r <= ctx_r.cfg.height[SIZE_W-1:1];
    end else if (!mul_done) begin
      if (mul_step_r == 4'(MUL_STEPS - 1)) begin
        mul_acc_r <= '0;
        if (mul_phase_r == 2'd0) begin
          mul_cand_r  <= mul_sum;
          mul_plier_r <= (SIZE_W - 1)'(ctx_r.cfg.scene_thresh);
        end else begin
          mul_cand_r  <= pixels_r;
          mul_plier_r <= (SIZE_W - 1)'(ctx_r.cfg.cad_rpt_thresh);
        end
        case (mul_phase_r)
          2'd0: pixels_r <= mul_sum;
          2'd1: scene_limit_r <= mul_sum;
          default: repeat_limit_r <= mul_sum;
        endcase
      end else begin
        mul_acc_r   <= mul_sum;
        mul_cand_r  <= {mul_cand_r[MUL_W-2:0], 1'b0};
        mul_plier_r <= mul_plier_r >> 1;
      end
    end
  end

  // Histogram difference D, one bin per cycle
  logic [31:0] bin_count;
  logic [31:0] bin_prev;
  logic [32:0] bin_up;
  logic [31:0] bin_down;
  logic [31:0] diff_r;
  logic [31:0] hist_diff_r;

  assign bin_count = 32'(hist[bin_r[3:0]]);
  assign bin_prev = ctx_r.prev_valid ? hist_prev[bin_r[3:0]] : bin_count;
  assign bin_up = {1'b0, bin_count} - {1'b0, bin_prev};
  assign bin_down = bin_prev - bin_count;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
    end else begin
      diff_valid_r <= (state_r == ST_DIFF) && (bin_r < 5'(HIST_BINS));
    end
  end

  always_ff @(posedge gclk) begin
    diff_r <= bin_up[32] ? bin_down : bin_up[31:0];
    if (state_r == ST_FLUSH) begin
      hist_diff_r <= '0;
    end else if (diff_valid_r) begin
      hist_diff_r <= hist_diff_r + diff_r;
    end
  end

  // Flags, written in the record after every earlier write has answered
  logic bad_r;
  logic record_bad_r;
  logic scene_r;
  logic repeat_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      bad_r <= 1'b0;
    end else if (start) begin
      bad_r <= 1'b0;
    end else if (read_err || (i_wr_done_valid && i_wr_done_err)) begin
      bad_r <= 1'b1;
    end
  end

  always_ff @(posedge gclk) begin
    if (state_r == ST_FLAGS) begin
      record_bad_r <= bad_r;
      scene_r <= ctx_r.prev_valid && !bad_r && ({hist_diff_r, 8'd0} > 40'(scene_limit_r));
      repeat_r <= ctx_r.prev_valid && !bad_r && ({4'd0, frame_sad, 4'd0} <= 40'(repeat_limit_r));
    end
  end

  // Record lines
  fst_wr_req_t record;

  always_comb begin
    record = '0;
    if (!record_line_r) begin
      record.addr = ctx_r.slot_base + WS_FREC_OFS;
      record.data[3:0] = {repeat_r, scene_r, ctx_r.prev_valid, record_bad_r};
      record.data[63:32] = frame_sad;
      record.data[95:64] = static_count;
      record.data[127:96] = hist_diff_r;
    end else begin
      record.addr = ctx_r.slot_base + (WS_FREC_OFS | AXI_ADDR_W'(LINE_BYTES));
      for (int b = 0; b < HIST_BINS; b++) begin
        record.data[32*b+:32] = 32'(hist[b]);
      end
    end
  end

  // Write FIFO and responses
  logic wr_push;
  fst_wr_req_t wr_line;
  logic wr_full;
  logic wr_empty;
  logic wr_issue;
  logic [$clog2(WR_DEPTH+1)-1:0] wr_level;
  logic [7:0] wr_out_r;

  assign record_push = (state_r == ST_RECORD) && !wr_full;
  assign wr_push = stats_push || record_push;
  assign wr_line = stats_push ? stats_line : record;
  assign wr_free = 3'(WR_DEPTH) - 3'(wr_level);
  assign wr_issue = o_wr_req_valid && i_wr_req_ready;
  assign wr_idle = wr_empty && (wr_out_r == '0);

  fst_fifo #(
      .WIDTH($bits(fst_wr_req_t)),
      .DEPTH(WR_DEPTH)
  ) u_wr_fifo (
      .i_clk  (gclk),
      .i_rst_n(i_rst_n),
      .i_push (wr_push),
      .i_wdata(wr_line),
      .o_full (wr_full),
      .i_pop  (wr_issue),
      .o_rdata(o_wr_req),
      .o_empty(wr_empty),
      .o_valid(o_wr_req_valid),
      .o_level(wr_level)
  );

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + 8'(wr_issue) - 8'(i_wr_done_valid);
    end
  end

  // Result
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      o_ing_res <= '0;
    end else if ((state_r == ST_FINISH) && wr_idle) begin
      o_ing_res.seq <= ctx_r.seq;
      o_ing_res.frame_sad <= frame_sad;
      o_ing_res.bad <= bad_r;
      o_ing_res.prev_valid <= ctx_r.prev_valid;
      o_ing_res.scene_cut <= scene_r && !bad_r;
      o_ing_res.repeat_frame <= repeat_r && !bad_r;
    end
  end

  assign o_ing_ready = ready_r;
  assign o_ing_done  = done_r;

`ifndef SYNTHESIS
  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> state_r == ST_IDLE);
  a_size_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> 32'(width) <= MAX_WIDTH && 32'(height) <= MAX_HEIGHT
          && width[3:0] == '0 && height[1:0] == '0 && width >= SIZE_W'(MIN_WIDTH)
          && height >= SIZE_W'(MIN_HEIGHT));
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
  a_wr_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_issue |-> !wr_empty);
  a_wr_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_push && wr_full));
  a_wr_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stats_push && record_push));
  a_wr_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done_valid |-> wr_out_r != '0);
  a_wr_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_out_r) <= MAX_WRITES);
  a_done_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ing_done |-> wr_out_r == '0 && wr_empty && reader_idle);
  a_no_traffic_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_IDLE |-> !o_new_req_valid && !o_prev_req_valid && !o_wr_req_valid
          && !i_new_resp_valid && !i_prev_resp_valid && !i_wr_done_valid);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ing_done |=> !o_ing_done);
`endif

endmodule
