// Output timeline of the frame scheduler
// We prepare the decision for the next output frame ahead of its start: advance, rule, phase
// and context, with the phase from a sequential divider, and only then offer the frame. The
// decision uses a snapshot of the ingested and pair-ready state and of the output settings. If
// any of them changes before the start, the offer is withdrawn and the decision is made again, so
// the reported flags and the committed settings always match the state in the start cycle.
module fst_sched_timeline
  import fst_pkg::*;
#(
    parameter  int unsigned FRAMES = 8,
    localparam int unsigned IDX_W  = $clog2(FRAMES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic [NUM_SLOTS-1:0][AXI_ADDR_W-1:0] i_slot_base,
    input fst_out_cfg_t i_ocfg,

    // Frame table, indexed by frame position
    input logic [FRAMES-1:0] i_ingested,
    input logic [FRAMES-1:0] i_pair_ready,
    input logic [FRAMES-1:0] i_same_prev,
    input logic [FRAMES-1:0] i_bad,
    input logic [FRAMES-1:0] i_est_field,
    input logic [FRAMES-1:0] i_est_bad,
    input logic [FRAMES-1:0][PTS_W-1:0] i_pts,
    input logic [FRAMES-1:0][SEQ_W-1:0] i_seq,
    input logic [FRAMES-1:0][AXI_ADDR_W-1:0] i_base,
    input logic [FRAMES-1:0][STRIDE_W-1:0] i_stride,
    input logic [FRAMES-1:0][SLOT_W-1:0] i_slot,
    input logic [FRAMES-1:0][SIZE_W-1:0] i_width,
    input logic [FRAMES-1:0][SIZE_W-1:0] i_height,

    // Interpolation path
    output logic         o_ofr_valid,
    input  logic         i_ofr_ready,
    output fst_ofr_ctx_t o_ofr_ctx,

    // Commit, valid in the start cycle
    output logic             o_start,
    output logic             o_advance,
    output logic [IDX_W-1:0] o_a_idx,
    output logic             o_started
);

  localparam int unsigned T_W = PTS_W + FRAC_W;

  typedef enum logic [3:0] {
    TL_IDLE,
    TL_SNAP,
    TL_SUM,
    TL_ADVANCE,
    TL_SELECT,
    TL_DIFF,
    TL_RULE,
    TL_DIVIDE,
    TL_CONTEXT,
    TL_OFFER
  } tl_state_e;

  tl_state_e                    state_r;
  logic         [    IDX_W-1:0] a_r;
  logic         [    IDX_W-1:0] a_next;
  logic         [    IDX_W-1:0] a_after;
  logic         [      T_W-1:0] t_r;
  logic                         started_r;
  logic         [         31:0] number_r;

  // Snapshot and decision
  logic                         snap_ing1_r;
  logic                         snap_ing2_r;
  logic                         snap_pair0_r;
  logic                         snap_pair1_r;
  fst_out_cfg_t                 snap_ocfg_r;
  logic                         snap_diff1_r;
  logic                         snap_diff2_r;
  logic         [    PTS_W-1:0] p0_r;
  logic         [    PTS_W-1:0] p1_r;
  logic         [    PTS_W-1:0] p2_r;
  logic         [     FRAC_W:0] frac_sum_r;
  logic         [      T_W-1:0] t_new_r;
  // Bit 0 only carries the fraction carry into the add
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [      PTS_W:0] int_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    PTS_W-1:0] reach_a1;
  logic                         advance_r;
  logic         [    IDX_W-1:0] sel_a_r;
  logic         [    IDX_W-1:0] sel_b;
  logic         [    PTS_W-1:0] pa_r;
  logic         [    PTS_W-1:0] pb_r;
  logic                         next_ing_r;
  logic                         pair_ready_r;
  logic                         size_diff_r;
  logic         [    PTS_W-1:0] reach_b;
  logic                         before_b_r;
  logic         [    PTS_W-1:0] num_r;
  logic         [    PTS_W-1:0] den_r;
  logic                         lone_r;
  logic                         hold_r;
  logic                         boundary_r;
  logic         [      T_W-1:0] t_commit_r;
  logic         [  PHASE_W-1:0] phase_r;
  logic                         div_start;
  logic                         div_done;
  logic         [  PHASE_W-1:0] div_quot;
  fst_ofr_ctx_t                 ctx_r;
  logic         [NUM_OFLAG-1:0] flags;

  // Offer check
  logic                         live_ing1;
  logic                         live_ing2;
  logic                         live_pair0;
  logic                         live_pair1;
  logic                         stale;

  assign a_next = a_r + 1'b1;
  assign a_after = a_r + IDX_W'(2);

  // pair_ready(a) is kept with frame a + 1, the newer frame of the pair
  assign live_ing1 = i_ingested[a_next];
  assign live_ing2 = i_ingested[a_after];
  assign live_pair0 = i_pair_ready[a_next];
  assign live_pair1 = i_pair_ready[a_after];

  // The offer is withdrawn when the decision no longer matches the state it would start with, that
  // is a frame got ingested, a pair got ready or an output setting was written. This and
  // CTRL.ENABLE falling are the only cases in which o_ofr_valid drops without a start, and the
  // context never changes while it is offered.
  assign stale = (live_ing1 != snap_ing1_r) || (live_ing2 != snap_ing2_r) ||
      (live_pair0 != snap_pair0_r) || (live_pair1 != snap_pair1_r) ||
      (i_ocfg != snap_ocfg_r);

  assign o_ofr_valid = (state_r == TL_OFFER) && i_enable && !stale;
  assign o_start = o_ofr_valid && i_ofr_ready;
  assign o_advance = ctx_r.flags[OFLAG_ADVANCE];
  assign o_a_idx = a_r;
  assign o_started = started_r;

  assign o_ofr_ctx = ctx_r;

  // t' = t + OUT_PERIOD, with the fraction carry entering the integer add as its carry-in
  assign int_sum = {t_r[T_W-1:FRAC_W], 1'b1} +
      {PTS_W'(snap_ocfg_r.period[31:FRAC_W]), frac_sum_r[FRAC_W]};

  // Timestamps have no fraction, so t' against p(a + 1) compares the integer parts
  assign reach_a1 = t_new_r[T_W-1:FRAC_W] - p1_r;
  assign reach_b = t_new_r[T_W-1:FRAC_W] - pb_r;

  assign div_start = (state_r == TL_RULE) && started_r && pair_ready_r && before_b_r;
  assign sel_b = lone_r ? sel_a_r : sel_a_r + 1'b1;

  // Record flags
  always_comb begin
    flags = '0;
    flags[OFLAG_LONE] = lone_r;
    flags[OFLAG_HOLD] = hold_r;
    flags[OFLAG_NO_FIELD] = lone_r || !i_est_field[sel_b] || i_est_bad[sel_b] || i_bad[sel_a_r]
        || i_bad[sel_b];
    flags[OFLAG_BAD] = i_bad[sel_a_r] || (!lone_r && (i_bad[sel_b] || i_est_bad[sel_b]));
    flags[OFLAG_SIZE_BOUNDARY] = boundary_r;
    flags[OFLAG_ADVANCE] = advance_r;
    flags[OFLAG_NEXT_INGESTED] = next_ing_r;
    flags[OFLAG_PAIR_READY] = pair_ready_r;
  end

  // Decision sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= TL_IDLE;
      a_r       <= '0;
      t_r       <= '0;
      started_r <= 1'b0;
      number_r  <= '0;
    end else begin
      case (state_r)
        TL_IDLE: begin
          if (started_r || i_ingested[a_r]) begin
            state_r <= TL_SNAP;
          end
        end
        TL_SNAP:    state_r <= TL_SUM;
        TL_SUM:     state_r <= TL_ADVANCE;
        TL_ADVANCE: state_r <= TL_SELECT;
        TL_SELECT:  state_r <= TL_DIFF;
        TL_DIFF:    state_r <= TL_RULE;
        TL_RULE:    state_r <= div_start ? TL_DIVIDE : TL_CONTEXT;
        TL_DIVIDE: begin
          if (div_done) begin
            state_r <= TL_CONTEXT;
          end
        end
        TL_CONTEXT: state_r <= TL_OFFER;
        TL_OFFER: begin
          if (o_start) begin
            state_r   <= TL_SNAP;
            a_r       <= sel_a_r;
            t_r       <= t_commit_r;
            started_r <= 1'b1;
            number_r  <= number_r + 1'b1;
          end else if (stale) begin
            state_r <= TL_SNAP;
          end
        end
        default:    state_r <= TL_IDLE;
      endcase
    end
  end

  // Decision datapath, one 33-bit operation per step
  always_ff @(posedge i_clk) begin
    case (state_r)
      TL_SNAP: begin
        snap_ing1_r  <= live_ing1;
        snap_ing2_r  <= live_ing2;
        snap_pair0_r <= live_pair0;
        snap_pair1_r <= live_pair1;
        snap_ocfg_r  <= i_ocfg;
        snap_diff1_r <= !i_same_prev[a_next];
        snap_diff2_r <= !i_same_prev[a_after];
        p0_r         <= i_pts[a_r];
        p1_r         <= i_pts[a_next];
        p2_r         <= i_pts[a_after];
        frac_sum_r   <= {1'b0, t_r[FRAC_W-1:0]} + {1'b0, i_ocfg.period[FRAC_W-1:0]};
      end
      TL_SUM: begin
        t_new_r <= {int_sum[PTS_W:1], frac_sum_r[FRAC_W-1:0]};
      end
      TL_ADVANCE: begin
        advance_r <= started_r && snap_ing1_r && !reach_a1[PTS_W-1];
      end
      TL_SELECT: begin
        sel_a_r      <= advance_r ? a_next : a_r;
        pa_r         <= advance_r ? p1_r : p0_r;
        pb_r         <= advance_r ? p2_r : p1_r;
        next_ing_r   <= advance_r ? snap_ing2_r : snap_ing1_r;
        pair_ready_r <= advance_r ? snap_pair1_r : snap_pair0_r;
        size_diff_r  <= advance_r ? snap_diff2_r : snap_diff1_r;
      end
      TL_DIFF: begin
        before_b_r <= reach_b[PTS_W-1];
        num_r      <= t_new_r[T_W-1:FRAC_W] - pa_r;
        den_r      <= pb_r - pa_r;
      end
      TL_RULE: begin
        phase_r <= '0;
        if (!started_r) begin
          lone_r     <= 1'b1;
          hold_r     <= 1'b1;
          boundary_r <= 1'b0;
          t_commit_r <= {p0_r, FRAC_W'(0)};
        end else if (pair_ready_r && before_b_r) begin
          lone_r     <= 1'b0;
          hold_r     <= 1'b0;
          boundary_r <= 1'b0;
          t_commit_r <= t_new_r;
        end else if (next_ing_r && size_diff_r) begin
          lone_r     <= 1'b1;
          hold_r     <= 1'b0;
          boundary_r <= 1'b1;
          t_commit_r <= t_new_r;
        end else begin
          lone_r     <= 1'b1;
          hold_r     <= 1'b1;
          boundary_r <= 1'b0;
          t_commit_r <= {pa_r, FRAC_W'(0)};
        end
      end
      TL_DIVIDE: begin
        if (div_done) begin
          phase_r <= div_quot;
        end
      end
      TL_CONTEXT: begin
        ctx_r.number          <= number_r;
        ctx_r.seq_a           <= i_seq[sel_a_r];
        ctx_r.seq_b           <= i_seq[sel_b];
        ctx_r.a_base          <= i_base[sel_a_r];
        ctx_r.a_stride        <= i_stride[sel_a_r];
        ctx_r.b_base          <= i_base[sel_b];
        ctx_r.b_stride        <= i_stride[sel_b];
        ctx_r.field_slot_base <= i_slot_base[i_slot[sel_b]];
        ctx_r.width           <= i_width[sel_a_r];
        ctx_r.height          <= i_height[sel_a_r];
        ctx_r.phase           <= phase_r;
        ctx_r.flags           <= flags;
        ctx_r.blend_level     <= '0;
        ctx_r.ocfg            <= snap_ocfg_r;
      end
      default: ;
    endcase
  end

  fst_sched_div u_div (
      .i_clk,
      .i_rst_n,
      .i_start   (div_start),
      .i_num_int (num_r),
      .i_num_frac(t_new_r[FRAC_W-1:0]),
      .i_den     (den_r),
      .o_done    (div_done),
      .o_quot    (div_quot)
  );

`ifndef SYNTHESIS
  // One advance per output frame, by one frame
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_start |=> $stable(a_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |=> (a_r == $past(
      a_r
  )) || (a_r == $past(
      a_r
  ) + 1'b1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |=> (a_r != $past(
      a_r
  )) == $past(
      o_advance
  ));

  // Phase below 2^16, and 0 when shown alone
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> num_r < den_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ofr_valid && o_ofr_ctx.flags[OFLAG_LONE] |-> o_ofr_ctx.phase == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ofr_valid && o_ofr_ctx.flags[OFLAG_LONE] |->
      o_ofr_ctx.seq_a == o_ofr_ctx.seq_b && o_ofr_ctx.a_base == o_ofr_ctx.b_base);

  // The first output frame shows frame 0 alone
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ofr_valid && !started_r |-> o_ofr_ctx.flags[OFLAG_LONE] && o_ofr_ctx.flags[OFLAG_HOLD]
      && !o_ofr_ctx.flags[OFLAG_ADVANCE]);

  // Offer held until taken, or withdrawn only for a stale decision or ENABLE low
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ofr_valid && !i_ofr_ready |=> o_ofr_valid || stale || !i_enable);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ofr_valid && !i_ofr_ready |=> $stable(
      ctx_r
  ));

  // Snapshot state only ever rises
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TL_OFFER |-> (snap_ing1_r <= live_ing1) && (snap_ing2_r <= live_ing2)
      && (snap_pair0_r <= live_pair0) && (snap_pair1_r <= live_pair1));
`endif

endmodule
