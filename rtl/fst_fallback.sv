// Reliability fallback. It sits on the output frame handshake between the scheduler and the
// planner, keeps the fade level F and applies the fallback rules to every output frame. Scene-cut
// flags and pair statistics are kept in small tables indexed by the low bits of the sequence
// number, written at ingest and estimation done and read when a frame is accepted. A frame leaves
// a fixed number of cycles after the scheduler's start, with its fade level, its CUT flag and,
// under a cut, the repeat policy in the context.
module fst_fallback
  import fst_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Statistics
    input logic         i_ing_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the sequence number and the scene-cut and bad flags are kept
    input fst_ing_res_t i_ing_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_est_done,
    input fst_est_res_t i_est_res,

    // Output frame contexts from the scheduler
    input  logic         i_ofr_valid,
    output logic         o_ofr_ready,
    input  fst_ofr_ctx_t i_ofr_ctx,

    // Output frame contexts to the planner and the register block
    output logic         o_ofr_valid,
    input  logic         i_ofr_ready,
    output fst_ofr_ctx_t o_ofr_ctx,
    output logic         o_ofr_start
);

  // The span from B to the newest ingested frame is at most 15 sequence numbers, because that
  // many descriptors can be ingested and unretired, so 16 entries never alias.
  localparam int unsigned TABLE_DEPTH = 16;
  localparam int unsigned INDEX_W = $clog2(TABLE_DEPTH);
  localparam int unsigned LATENCY = 4;
  localparam int unsigned COUNT_W = SIZE_W - 4;
  localparam int unsigned BLOCKS_W = 2 * COUNT_W;
  localparam int unsigned LEVEL_W = FADE_W + 1;

  typedef struct packed {
    logic bad;
    logic field_valid;
    logic [UNREL_W-1:0] unreliable;
    logic [CONF_SUM_W-1:0] conf_sum;
  } pair_stat_t;

  logic in_hs;
  logic out_hs;
  logic busy_r;

  assign in_hs = i_ofr_valid && o_ofr_ready;
  assign out_hs = o_ofr_valid && i_ofr_ready;

  // A frame is taken only when the planner can take it at once, so the output frame starts a
  // fixed time after the scheduler's start.
  assign o_ofr_ready = i_rst_n && !busy_r && i_ofr_ready;

  // Scene-cut flags
  logic [TABLE_DEPTH-1:0] cut_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_flags_r <= '0;
    end else if (i_ing_done) begin
      cut_flags_r[i_ing_res.seq[INDEX_W-1:0]] <= i_ing_res.scene_cut && !i_ing_res.bad;
    end
  end

  // Pair statistics
  logic [TABLE_DEPTH-1:0] stat_written_r;
  pair_stat_t stat_wdata;
  pair_stat_t stat_rdata;

  assign stat_wdata = '{
      bad: i_est_res.bad,
      field_valid: i_est_res.field_valid,
      unreliable: i_est_res.unreliable,
      conf_sum: i_est_res.conf_sum
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_written_r <= '0;
    end else if (i_est_done) begin
      stat_written_r[i_est_res.seq_b[INDEX_W-1:0]] <= 1'b1;
    end
  end

  fst_ram_1r1w #(
      .WIDTH($bits(pair_stat_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_stats (
      .i_clk  (i_clk),
      .i_we   (i_est_done),
      .i_waddr(i_est_res.seq_b[INDEX_W-1:0]),
      .i_wdata(stat_wdata),
      .i_re   (in_hs),
      .i_raddr(i_ofr_ctx.seq_b[INDEX_W-1:0]),
      .o_rdata(stat_rdata)
  );

  // Stage 1: context, cut flag and grid size
  logic valid1_r;
  fst_ofr_ctx_t ctx1_r;
  logic cut1_r;
  logic stat_ok1_r;
  logic [COUNT_W-1:0] cols1_r;
  logic [COUNT_W-1:0] rows1_r;

  always_ff @(posedge i_clk) begin
    if (in_hs) begin
      ctx1_r <= i_ofr_ctx;
      cut1_r <= cut_flags_r[i_ofr_ctx.seq_b[INDEX_W-1:0]];
      stat_ok1_r <= stat_written_r[i_ofr_ctx.seq_b[INDEX_W-1:0]];
      cols1_r <= i_ofr_ctx.width[SIZE_W-1:4];
      rows1_r <= COUNT_W'((i_ofr_ctx.height + SIZE_W'(BLOCK_SIZE - 1)) >> 4);
    end
  end

  // Stage 2: block count and statistics
  logic valid2_r;
  fst_ofr_ctx_t ctx2_r;
  logic cut2_r;
  logic measured2_r;
  logic [UNREL_W-1:0] unreliable2_r;
  logic [CONF_SUM_W-1:0] conf_sum2_r;
  logic [BLOCKS_W-1:0] blocks2_r;

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      ctx2_r <= ctx1_r;
      cut2_r <= cut1_r;
      measured2_r <= stat_ok1_r && stat_rdata.field_valid && !stat_rdata.bad
          && !ctx1_r.flags[OFLAG_NO_FIELD] && !ctx1_r.flags[OFLAG_BAD];
      unreliable2_r <= stat_rdata.unreliable;
      conf_sum2_r <= stat_rdata.conf_sum;
      blocks2_r <= BLOCKS_W'(cols1_r) * BLOCKS_W'(rows1_r);
    end
  end

  // Stage 3: low and high tests
  localparam int unsigned BOUND_W = BLOCKS_W + 8;

  logic valid3_r;
  fst_ofr_ctx_t ctx3_r;
  logic cut3_r;
  logic low3_r;
  logic high3_r;

  always_ff @(posedge i_clk) begin
    logic [BOUND_W-1:0] low_bound;
    logic [BOUND_W-1:0] high_bound;
    logic many_unreliable;
    logic low;
    low_bound = BOUND_W'(ctx2_r.ocfg.fb_low) * BOUND_W'(blocks2_r);
    high_bound = BOUND_W'(ctx2_r.ocfg.fb_high) * BOUND_W'(blocks2_r);
    many_unreliable = ((BLOCKS_W + 2)'(unreliable2_r) << 2) > (BLOCKS_W + 2)'(blocks2_r);
    low = many_unreliable || BOUND_W'(conf_sum2_r) < low_bound;
    if (valid2_r) begin
      ctx3_r <= ctx2_r;
      cut3_r <= cut2_r;
      low3_r <= measured2_r && low;
      high3_r <= measured2_r && !low && BOUND_W'(conf_sum2_r) >= high_bound;
    end
  end

  // Stage 4: rules and fade level
  logic [FADE_W-1:0] fade_r;
  logic [FADE_W-1:0] fade_nxt;
  logic cut_nxt;
  logic [LEVEL_W-1:0] fade_down;
  logic [LEVEL_W-1:0] fade_up;

  assign fade_down = LEVEL_W'(fade_r) - LEVEL_W'(ctx3_r.ocfg.fb_step);
  assign fade_up = LEVEL_W'(fade_r) + LEVEL_W'(ctx3_r.ocfg.fb_step);

  always_comb begin
    fade_nxt = fade_r;
    cut_nxt  = 1'b0;
    if (!ctx3_r.ocfg.fb_en) begin
      fade_nxt = FADE_FULL;
    end else if (ctx3_r.flags[OFLAG_LONE]) begin
      fade_nxt = fade_r;
    end else if (cut3_r) begin
      fade_nxt = '0;
      cut_nxt  = 1'b1;
    end else if (low3_r) begin
      fade_nxt = fade_down[LEVEL_W-1] ? '0 : fade_down[FADE_W-1:0];
    end else if (high3_r) begin
      fade_nxt = (fade_up > LEVEL_W'(FADE_FULL)) ? FADE_FULL : fade_up[FADE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fade_r <= FADE_FULL;
    end else if (valid3_r) begin
      fade_r <= fade_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      o_ofr_ctx <= ctx3_r;
      o_ofr_ctx.blend_level <= FADE_FULL - fade_nxt;
      o_ofr_ctx.flags[OFLAG_CUT] <= cut_nxt;
      if (cut_nxt) begin
        o_ofr_ctx.ocfg.mode <= MODE_REPEAT;
      end
    end
  end

  // Stage valids and the offer. The start pulse marks the first cycle of the offer, when the
  // register block takes the record.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      o_ofr_valid <= 1'b0;
      o_ofr_start <= 1'b0;
    end else begin
      if (in_hs) begin
        busy_r <= 1'b1;
      end else if (out_hs) begin
        busy_r <= 1'b0;
      end
      valid1_r <= in_hs;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      o_ofr_start <= valid3_r;
      if (valid3_r) begin
        o_ofr_valid <= 1'b1;
      end else if (out_hs) begin
        o_ofr_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ofr_ready);
  a_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_hs |-> !busy_r);
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_hs |-> ##LATENCY o_ofr_start);
  a_start_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ofr_start |-> o_ofr_valid);
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ofr_valid && !i_ofr_ready |=> o_ofr_valid && $stable(o_ofr_ctx));
  a_fade_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fade_r <= FADE_FULL);
  a_cut_repeats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ofr_valid && o_ofr_ctx.flags[OFLAG_CUT] |->
    o_ofr_ctx.ocfg.mode == MODE_REPEAT && o_ofr_ctx.blend_level == FADE_FULL);
  a_disabled_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ofr_valid && !o_ofr_ctx.ocfg.fb_en |-> o_ofr_ctx.blend_level == '0);
`endif

endmodule
