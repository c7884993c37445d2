// Frame scheduler
// We take descriptors in posting order, give each a workspace slot and a used timestamp, and
// keep its context in a small frame table until its slot is freed. The ingest and estimation
// stages walk the table one frame at a time, the timeline picks A, B and the phase of every
// output frame, and frames retire and free their slots in posting order once nothing needs them.
module fst_sched
  import fst_pkg::*;
#(
    parameter int unsigned FRAMES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic                          i_enable,
    input logic         [AXI_ADDR_W-1:0] i_ws_base,
    input fst_out_cfg_t                  i_ocfg,

    // Descriptor queue
    input  logic      i_desc_valid,
    input  fst_desc_t i_desc,
    output logic      o_desc_pop,

    // Ingest stage
    output logic         o_ing_valid,
    input  logic         i_ing_ready,
    output fst_ing_ctx_t o_ing_ctx,
    input  logic         i_ing_done,
    // Only the bad flag is kept here, the statistics go to the register block
    /* verilator lint_off UNUSEDSIGNAL */
    input  fst_ing_res_t i_ing_res,
    /* verilator lint_on UNUSEDSIGNAL */

    // Estimation stage
    output logic         o_est_valid,
    input  logic         i_est_ready,
    output fst_est_ctx_t o_est_ctx,
    input  logic         i_est_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // The pair statistics are for the fallback
    input  fst_est_res_t i_est_res,
    /* verilator lint_on UNUSEDSIGNAL */

    // Interpolation path
    output logic         o_ofr_valid,
    input  logic         i_ofr_ready,
    output fst_ofr_ctx_t o_ofr_ctx,
    input  logic         i_ofr_done,

    // Events and status
    output logic       o_ofr_start,
    output logic       o_retire,
    output logic       o_pts_err,
    output logic       o_discont,
    output logic       o_started,
    output logic [2:0] o_free_slots,
    output logic [2:0] o_busy
);

  localparam int unsigned IDX_W = $clog2(FRAMES);
  // Output frames are counted modulo 256 for retiring, far more than the interpolation path holds
  localparam int unsigned DONE_W = 8;

  typedef enum logic [2:0] {
    TAKE_IDLE,
    TAKE_ADD,
    TAKE_SUB,
    TAKE_CMP,
    TAKE_COMMIT
  } take_state_e;

  // Frame table data
  logic [FRAMES-1:0][SEQ_W-1:0] seq_r;
  logic [FRAMES-1:0][AXI_ADDR_W-1:0] base_r;
  logic [FRAMES-1:0][STRIDE_W-1:0] stride_r;
  logic [FRAMES-1:0][PTS_W-1:0] pts_r;
  fst_frame_cfg_t [FRAMES-1:0] cfg_r;
  logic [FRAMES-1:0][SLOT_W-1:0] slot_r;
  logic [FRAMES-1:0][DONE_W-1:0] barrier_r;
  logic [FRAMES-1:0][SIZE_W-1:0] width;
  logic [FRAMES-1:0][SIZE_W-1:0] height;

  // Frame table state
  logic [FRAMES-1:0] live_r;
  logic [FRAMES-1:0] same_prev_r;
  logic [FRAMES-1:0] ing_done_r;
  logic [FRAMES-1:0] bad_r;
  logic [FRAMES-1:0] resolved_r;
  logic [FRAMES-1:0] est_done_r;
  logic [FRAMES-1:0] est_field_r;
  logic [FRAMES-1:0] est_bad_r;
  logic [FRAMES-1:0] passed_r;
  logic [FRAMES-1:0] retired_r;

  // Intake
  take_state_e take_state_r;
  fst_desc_t take_desc_r;
  logic [SLOT_W-1:0] take_slot_r;
  logic [IDX_W-1:0] take_ptr_r;
  logic taken_any_r;
  logic [SIZE_W-1:0] last_width_r;
  logic [SIZE_W-1:0] last_height_r;
  logic [PTS_W-1:0] last_pts_r;
  logic [PTS_W-1:0] offset_r;
  logic [PTS_W-1:0] sum_r;
  logic [PTS_W-1:0] step_r;
  logic [PTS_W-1:0] diff_r;
  logic [PTS_W-1:0] realign_r;
  logic pts_err_r;
  logic gap_r;
  logic [PTS_W-1:0] take_pts;
  logic take_commit;
  logic pts_err_pulse_r;
  logic discont_pulse_r;

  // Slots
  logic [NUM_SLOTS-1:0][AXI_ADDR_W-1:0] slot_base_r;
  logic [NUM_SLOTS-1:0] free_mask_r;
  logic [SLOT_W-1:0] lowest_free;

  // Ingest
  logic [IDX_W-1:0] ing_ptr_r;
  logic [IDX_W-1:0] ing_prev;
  logic ing_valid_r;
  logic ing_busy_r;
  fst_ing_ctx_t ing_ctx_r;
  logic ing_load;
  logic ing_accept;

  // Estimation
  logic [IDX_W-1:0] est_ptr_r;
  logic [IDX_W-1:0] est_prev;
  logic est_valid_r;
  logic est_busy_r;
  fst_est_ctx_t est_ctx_r;
  logic est_idle;
  logic est_skip;
  logic est_load;
  logic est_accept;
  logic est_finish;

  // Output frames, retire and free
  logic ofr_start;
  logic ofr_advance;
  logic [IDX_W-1:0] ofr_a_idx;
  logic [DONE_W-1:0] start_count_r;
  logic [DONE_W-1:0] done_count_r;
  logic [DONE_W-1:0] done_lag;
  logic [IDX_W-1:0] retire_ptr_r;
  logic [IDX_W-1:0] free_ptr_r;
  logic [IDX_W-1:0] free_next;
  logic retire_now;
  logic free_now;
  logic retire_pulse_r;
  logic [FRAMES-1:0] ingested;
  logic [FRAMES-1:0] pair_ready;

  // Intake: one descriptor at a time, PTS normalized over four steps
  assign o_desc_pop  = i_desc_valid && i_enable && (take_state_r == TAKE_IDLE) && |free_mask_r;
  assign take_commit = take_state_r == TAKE_COMMIT;

  always_comb begin
    lowest_free = '0;
    for (int k = NUM_SLOTS - 1; k >= 0; k--) begin
      if (free_mask_r[k]) begin
        lowest_free = SLOT_W'(k);
      end
    end
  end

  always_comb begin
    if (!taken_any_r) begin
      take_pts = take_desc_r.pts;
    end else if (pts_err_r || gap_r) begin
      take_pts = step_r;
    end else begin
      take_pts = sum_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_state_r    <= TAKE_IDLE;
      take_ptr_r      <= '0;
      taken_any_r     <= 1'b0;
      offset_r        <= '0;
      pts_err_pulse_r <= 1'b0;
      discont_pulse_r <= 1'b0;
    end else begin
      pts_err_pulse_r <= 1'b0;
      discont_pulse_r <= 1'b0;
      case (take_state_r)
        TAKE_IDLE: begin
          if (o_desc_pop) begin
            take_state_r <= TAKE_ADD;
          end
        end
        TAKE_ADD: take_state_r <= TAKE_SUB;
        TAKE_SUB: take_state_r <= TAKE_CMP;
        TAKE_CMP: take_state_r <= TAKE_COMMIT;
        TAKE_COMMIT: begin
          take_state_r <= TAKE_IDLE;
          take_ptr_r   <= take_ptr_r + 1'b1;
          taken_any_r  <= 1'b1;
          // A step of d <= 0 is a PTS error and never also a discontinuity
          if (taken_any_r) begin
            pts_err_pulse_r <= pts_err_r;
            discont_pulse_r <= gap_r && !pts_err_r;
            if (pts_err_r || gap_r) begin
              offset_r <= realign_r;
            end
          end
        end
        default:  take_state_r <= TAKE_IDLE;
      endcase
    end
  end

  // Intake datapath
  always_ff @(posedge i_clk) begin
    case (take_state_r)
      TAKE_IDLE: begin
        if (o_desc_pop) begin
          take_desc_r <= i_desc;
          take_slot_r <= lowest_free;
        end
      end
      TAKE_ADD: begin
        sum_r  <= take_desc_r.pts + offset_r;
        step_r <= last_pts_r + PTS_W'(take_desc_r.cfg.in_period);
      end
      TAKE_SUB: diff_r <= sum_r - last_pts_r;
      TAKE_CMP: begin
        pts_err_r <= diff_r[PTS_W-1] || (diff_r == '0);
        gap_r <= (take_desc_r.cfg.pts_gap != '0) && !diff_r[PTS_W-1] &&
            (diff_r > PTS_W'(take_desc_r.cfg.pts_gap));
        realign_r <= step_r - take_desc_r.pts;
      end
      TAKE_COMMIT: begin
        last_pts_r    <= take_pts;
        last_width_r  <= take_desc_r.cfg.width;
        last_height_r <= take_desc_r.cfg.height;
      end
      default:  ;
    endcase
  end

  // Slot base addresses, from WS_BASE which only changes while idle
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      slot_base_r[k] <= slot_base(i_ws_base, SLOT_W'(k));
    end
  end

  // Frame table data, written once when the frame is taken
  always_ff @(posedge i_clk) begin
    if (take_commit) begin
      seq_r[take_ptr_r]    <= take_desc_r.seq;
      base_r[take_ptr_r]   <= take_desc_r.base;
      stride_r[take_ptr_r] <= take_desc_r.stride;
      pts_r[take_ptr_r]    <= take_pts;
      cfg_r[take_ptr_r]    <= take_desc_r.cfg;
      slot_r[take_ptr_r]   <= take_slot_r;
    end
    if (ofr_start && ofr_advance) begin
      barrier_r[ofr_a_idx] <= start_count_r;
    end
  end

  always_comb begin
    for (int k = 0; k < FRAMES; k++) begin
      width[k]  = cfg_r[k].width;
      height[k] = cfg_r[k].height;
    end
  end

  // Ingest: the next frame in order once the previous ingest is done
  assign ing_prev   = ing_ptr_r - 1'b1;
  assign ing_load   = !ing_valid_r && !ing_busy_r && live_r[ing_ptr_r] && !ing_done_r[ing_ptr_r];
  assign ing_accept = ing_valid_r && i_ing_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ing_ptr_r   <= '0;
      ing_valid_r <= 1'b0;
      ing_busy_r  <= 1'b0;
    end else begin
      if (ing_load) begin
        ing_valid_r <= 1'b1;
      end else if (ing_accept) begin
        ing_valid_r <= 1'b0;
      end
      ing_busy_r <= (ing_busy_r || ing_accept) && !i_ing_done;
      if (i_ing_done) begin
        ing_ptr_r <= ing_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ing_load) begin
      ing_ctx_r.seq            <= seq_r[ing_ptr_r];
      ing_ctx_r.base           <= base_r[ing_ptr_r];
      ing_ctx_r.stride         <= stride_r[ing_ptr_r];
      ing_ctx_r.slot_base      <= slot_base_r[slot_r[ing_ptr_r]];
      ing_ctx_r.prev_slot_base <= slot_base_r[slot_r[ing_prev]];
      ing_ctx_r.prev_valid     <= same_prev_r[ing_ptr_r] && !bad_r[ing_prev];
      ing_ctx_r.cfg            <= cfg_r[ing_ptr_r];
    end
  end

  // Estimation: pair (i - 1, i) in order, skipped when frame i starts a new size
  assign est_prev   = est_ptr_r - 1'b1;
  assign est_idle   = !est_valid_r && !est_busy_r && live_r[est_ptr_r] && !resolved_r[est_ptr_r];
  assign est_skip   = est_idle && !same_prev_r[est_ptr_r];
  assign est_load   = est_idle && same_prev_r[est_ptr_r] && ing_done_r[est_ptr_r];
  assign est_accept = est_valid_r && i_est_ready;
  assign est_finish = i_est_done && (est_busy_r || est_accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_ptr_r   <= '0;
      est_valid_r <= 1'b0;
      est_busy_r  <= 1'b0;
    end else begin
      if (est_load) begin
        est_valid_r <= 1'b1;
      end else if (est_accept) begin
        est_valid_r <= 1'b0;
      end
      est_busy_r <= (est_busy_r || est_accept) && !i_est_done;
      if (est_skip || est_finish) begin
        est_ptr_r <= est_ptr_r + 1'b1;
      end
    end
  end

  // The previous pair's field is a usable history only if it was estimated cleanly
  always_ff @(posedge i_clk) begin
    if (est_load) begin
      est_ctx_r.seq_a <= seq_r[est_prev];
      est_ctx_r.seq_b <= seq_r[est_ptr_r];
      est_ctx_r.a_slot_base <= slot_base_r[slot_r[est_prev]];
      est_ctx_r.b_slot_base <= slot_base_r[slot_r[est_ptr_r]];
      est_ctx_r.prev_field_valid <= est_done_r[est_prev] && est_field_r[est_prev] &&
          !est_bad_r[est_prev];
      est_ctx_r.pair_bad <= bad_r[est_prev] || bad_r[est_ptr_r];
      est_ctx_r.cfg <= cfg_r[est_ptr_r];
    end
  end

  // Retire: in order, once a later frame is A and every output frame before that is done
  assign done_lag = done_count_r - barrier_r[retire_ptr_r];
  assign retire_now = live_r[retire_ptr_r] && passed_r[retire_ptr_r] &&
      !retired_r[retire_ptr_r] && !done_lag[DONE_W-1];

  // Free: in order, once retired, the next frame ingested and the pair starting here resolved
  assign free_next = free_ptr_r + 1'b1;
  assign free_now = live_r[free_ptr_r] && retired_r[free_ptr_r] && live_r[free_next] &&
      ing_done_r[free_next] && resolved_r[free_next];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_count_r  <= '0;
      done_count_r   <= '0;
      retire_ptr_r   <= '0;
      free_ptr_r     <= '0;
      retire_pulse_r <= 1'b0;
    end else begin
      if (ofr_start) begin
        start_count_r <= start_count_r + 1'b1;
      end
      if (i_ofr_done) begin
        done_count_r <= done_count_r + 1'b1;
      end
      retire_pulse_r <= retire_now;
      if (retire_now) begin
        retire_ptr_r <= retire_ptr_r + 1'b1;
      end
      if (free_now) begin
        free_ptr_r <= free_ptr_r + 1'b1;
      end
    end
  end

  // Frame table state and slot free list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      same_prev_r <= '0;
      ing_done_r  <= '0;
      bad_r       <= '0;
      resolved_r  <= '0;
      est_done_r  <= '0;
      est_field_r <= '0;
      est_bad_r   <= '0;
      passed_r    <= '0;
      retired_r   <= '0;
      free_mask_r <= '1;
    end else begin
      if (o_desc_pop) begin
        free_mask_r[lowest_free] <= 1'b0;
      end
      if (free_now) begin
        free_mask_r[slot_r[free_ptr_r]] <= 1'b1;
        live_r[free_ptr_r] <= 1'b0;
      end

      if (take_commit) begin
        live_r[take_ptr_r] <= 1'b1;
        same_prev_r[take_ptr_r] <= taken_any_r && (take_desc_r.cfg.width == last_width_r) &&
            (take_desc_r.cfg.height == last_height_r);
        ing_done_r[take_ptr_r] <= 1'b0;
        bad_r[take_ptr_r] <= 1'b0;
        resolved_r[take_ptr_r] <= 1'b0;
        est_done_r[take_ptr_r] <= 1'b0;
        est_field_r[take_ptr_r] <= 1'b0;
        est_bad_r[take_ptr_r] <= 1'b0;
        passed_r[take_ptr_r] <= 1'b0;
        retired_r[take_ptr_r] <= 1'b0;
      end

      if (i_ing_done) begin
        ing_done_r[ing_ptr_r] <= 1'b1;
        bad_r[ing_ptr_r]      <= i_ing_res.bad;
      end

      if (est_skip) begin
        resolved_r[est_ptr_r] <= 1'b1;
      end
      if (est_finish) begin
        resolved_r[est_ptr_r]  <= 1'b1;
        est_done_r[est_ptr_r]  <= 1'b1;
        est_field_r[est_ptr_r] <= i_est_res.field_valid;
        est_bad_r[est_ptr_r]   <= i_est_res.bad;
      end

      if (ofr_start && ofr_advance) begin
        passed_r[ofr_a_idx] <= 1'b1;
      end
      if (retire_now) begin
        retired_r[retire_ptr_r] <= 1'b1;
      end
    end
  end

  assign ingested   = live_r & ing_done_r;
  assign pair_ready = live_r & est_done_r;

  fst_sched_timeline #(
      .FRAMES(FRAMES)
  ) u_timeline (
      .i_clk,
      .i_rst_n,
      .i_enable,
      .i_slot_base (slot_base_r),
      .i_ocfg,
      .i_ingested  (ingested),
      .i_pair_ready(pair_ready),
      .i_same_prev (same_prev_r),
      .i_bad       (bad_r),
      .i_est_field (est_field_r),
      .i_est_bad   (est_bad_r),
      .i_pts       (pts_r),
      .i_seq       (seq_r),
      .i_base      (base_r),
      .i_stride    (stride_r),
      .i_slot      (slot_r),
      .i_width     (width),
      .i_height    (height),
      .o_ofr_valid,
      .i_ofr_ready,
      .o_ofr_ctx,
      .o_start     (ofr_start),
      .o_advance   (ofr_advance),
      .o_a_idx     (ofr_a_idx),
      .o_started
  );

  // Outputs
  assign o_ing_valid = ing_valid_r;
  assign o_ing_ctx = ing_ctx_r;
  assign o_est_valid = est_valid_r;
  assign o_est_ctx = est_ctx_r;
  assign o_ofr_start = ofr_start;
  assign o_retire = retire_pulse_r;
  assign o_pts_err = pts_err_pulse_r;
  assign o_discont = discont_pulse_r;
  assign o_free_slots = 3'($countones(free_mask_r));
  assign o_busy[0] = ing_valid_r || ing_busy_r;
  assign o_busy[1] = est_valid_r || est_busy_r;
  assign o_busy[2] = start_count_r != done_count_r;

  // Check helpers: live frames holding a slot, and table entries from one pointer up to another
  function automatic int unsigned slot_holders(input logic [FRAMES-1:0] live,
                                               input logic [FRAMES-1:0][SLOT_W-1:0] slot,
                                               input logic [SLOT_W-1:0] which);
    slot_holders = 0;
    for (int j = 0; j < FRAMES; j++) begin
      if (live[j] && slot[j] == which) begin
        slot_holders++;
      end
    end
  endfunction

  function automatic logic [FRAMES-1:0] ring_span(input logic [IDX_W-1:0] first,
                                                  input logic [IDX_W-1:0] last);
    for (int k = 0; k < FRAMES; k++) begin
      ring_span[k] = IDX_W'(IDX_W'(k) - first) < IDX_W'(last - first);
    end
  endfunction

`ifndef SYNTHESIS
  logic [SEQ_W-1:0] retired_seq_r;
  logic retired_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_any_r <= 1'b0;
    end else if (retire_now) begin
      retired_any_r <= 1'b1;
      retired_seq_r <= seq_r[retire_ptr_r];
    end
  end

  // Table size must be a power of two for the ring pointers
  initial assert (FRAMES == (1 << IDX_W) && FRAMES > NUM_SLOTS);

  // Stages are offered only frames that hold a slot
  a_ing_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ing_valid |-> live_r[ing_ptr_r]);
  a_est_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_valid |-> live_r[est_ptr_r]);

  // Slots never double-allocated, and every held slot belongs to one live frame or the intake
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_pop |-> free_mask_r[lowest_free]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_now |-> !free_mask_r[slot_r[free_ptr_r]]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      ~free_mask_r
  ) == $countones(
      live_r
  ) + 32'(take_state_r != TAKE_IDLE));

  // Retire in order, and only frames already ingested and passed by A
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_now && retired_any_r |-> seq_r[retire_ptr_r] == retired_seq_r + 1'b1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_now |-> ing_done_r[retire_ptr_r] && retire_ptr_r != ofr_a_idx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_now |-> retire_ptr_r != free_ptr_r);

  // No done without a started output frame
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ofr_done |-> o_busy[2]);

  // Stage results only while a stage is working
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ing_done |-> ing_busy_r || ing_accept);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_est_done |-> est_busy_r || est_accept);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ing_done |-> i_ing_res.seq == seq_r[ing_ptr_r]);

  // Stage offers are held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ing_valid && !i_ing_ready |=> o_ing_valid && $stable(
      o_ing_ctx
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_est_valid && !i_est_ready |=> o_est_valid && $stable(
      o_est_ctx
  ));

  // The queue is popped only with a descriptor at its head
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_pop |-> i_desc_valid);

  // A free slot has no holder, and a slot in use has exactly one: a live frame or the intake
  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_slot_check
    logic intake_holds;
    assign intake_holds = (take_state_r != TAKE_IDLE) && (take_slot_r == SLOT_W'(k));

    a_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        free_mask_r[k] |-> !intake_holds && slot_holders(live_r, slot_r, SLOT_W'(k)) == 0);
    a_slot_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !free_mask_r[k] |-> slot_holders(live_r, slot_r, SLOT_W'(k)) + 32'(intake_holds) == 1);
  end

  // A slot passes from the intake to its frame at commit and back to the free list at free
  logic [SLOT_W-1:0] free_slot;
  assign free_slot = slot_r[free_ptr_r];

  a_slot_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_commit |=> live_r[$past(take_ptr_r)] && slot_r[$past(take_ptr_r)] == $past(take_slot_r));
  a_slot_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_now |=> free_mask_r[$past(free_slot)] && !live_r[$past(free_ptr_r)]);

  // Live frames fill the table from the free pointer up to the intake pointer in posting
  // order, and the retired ones are the oldest of them, so no frame retires before an
  // earlier one
  a_live_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |-> live_r == ring_span(free_ptr_r, take_ptr_r));
  a_retired_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |-> (live_r & retired_r) == ring_span(free_ptr_r, retire_ptr_r));
  a_retire_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_now |=> o_retire && retired_r[$past(retire_ptr_r)] &&
      retire_ptr_r == IDX_W'($past(retire_ptr_r) + 1'b1));
`endif

`ifdef FORMAL
  // One-expression forms of the slot and retire checks, with the previous cycle kept in
  // registers, because proofs through read_slang take no implication or $past
  logic check_armed_r;
  logic commit_past_r;
  logic free_past_r;
  logic retire_past_r;
  logic [IDX_W-1:0] take_ptr_past_r;
  logic [SLOT_W-1:0] take_slot_past_r;
  logic [IDX_W-1:0] free_ptr_past_r;
  logic [SLOT_W-1:0] free_slot_past_r;
  logic [IDX_W-1:0] retire_ptr_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_armed_r <= 1'b0;
    end else begin
      check_armed_r <= 1'b1;
    end
    commit_past_r     <= take_commit;
    free_past_r       <= free_now;
    retire_past_r     <= retire_now;
    take_ptr_past_r   <= take_ptr_r;
    take_slot_past_r  <= take_slot_r;
    free_ptr_past_r   <= free_ptr_r;
    free_slot_past_r  <= slot_r[free_ptr_r];
    retire_ptr_past_r <= retire_ptr_r;
  end

  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_slot_formal
    f_slot_holders :
    assert property (@(posedge i_clk) !i_rst_n ||
        slot_holders(live_r, slot_r, SLOT_W'(k)) +
        32'((take_state_r != TAKE_IDLE) && (take_slot_r == SLOT_W'(k))) == 32'(!free_mask_r[k]));
  end

  f_slot_commit :
  assert property (@(posedge i_clk) !i_rst_n || !check_armed_r || !commit_past_r ||
      (live_r[take_ptr_past_r] && slot_r[take_ptr_past_r] == take_slot_past_r));
  f_slot_release :
  assert property (@(posedge i_clk) !i_rst_n || !check_armed_r || !free_past_r ||
      (free_mask_r[free_slot_past_r] && !live_r[free_ptr_past_r]));
  f_live_span :
  assert property (@(posedge i_clk) !i_rst_n || live_r == ring_span(free_ptr_r, take_ptr_r));
  f_retired_span :
  assert property (@(posedge i_clk) !i_rst_n ||
      (live_r & retired_r) == ring_span(free_ptr_r, retire_ptr_r));
  f_retire_step :
  assert property (@(posedge i_clk) !i_rst_n || !check_armed_r || !retire_past_r ||
      (o_retire && retired_r[retire_ptr_past_r] &&
      retire_ptr_r == IDX_W'(retire_ptr_past_r + 1'b1)));
`endif

endmodule
