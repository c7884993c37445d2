// Interpolator: turns each tap beat into four output pixels, or a corner pair into one beat.
// Bilinear samples of both lanes on A and B feed the per-block mode and the overlap blend in
// a free-running eight-stage pipeline on a gated clock, and lone beats bypass it through a
// small copy FIFO. Backpressure is handled with credits: a beat is taken only when the output
// FIFO has room for it and every beat already in flight, so no stage ever stalls.
module fst_interp
  import fst_pkg::*;
#(
    parameter bit CMF_EN = 1'b1,
    parameter int unsigned OUT_DEPTH = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Tap beats in
    input  logic          i_tap_valid,
    output logic          o_tap_ready,
    input  fst_tap_beat_t i_tap,

    // Output beats
    output logic          o_beat_valid,
    input  logic          i_beat_ready,
    output fst_out_beat_t o_beat,

    output logic o_dp_en
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned LANE_OWN = 0;
  localparam int unsigned LANE_NBR = 1;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned COPY_DEPTH = LATENCY + 1;
  localparam int unsigned COPY_W = PIX_W * PIX_PER_BEAT;
  localparam int unsigned OUT_W = $bits(fst_out_beat_t);

  // The credit loop spans the pipeline, the FIFO write and the registered ready, so a
  // shallower FIFO cannot take one beat per cycle.
  if (OUT_DEPTH < LATENCY + 2) begin : g_depth_check
    $error("fst_interp: OUT_DEPTH must be at least LATENCY + 2");
  end

  typedef struct packed {
    logic lone;
    logic corner_first;
    logic corner_second;
    logic sof;
    logic eol;
    logic eof;
  } control_t;

  logic accept;
  logic out_push;
  logic out_pop;
  logic out_full;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // FIFO status outputs that the valid flag already covers
  logic out_empty;
  logic copy_empty;
  logic [$clog2(COPY_DEPTH+1)-1:0] copy_level;
  /* verilator lint_on UNUSEDSIGNAL */
  fst_out_beat_t out_wdata;

  assign accept = i_tap_valid && o_tap_ready;

  // Credits
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] credit_nxt;
  logic ready_r;
  logic credit_take;

  assign credit_take = accept && !i_tap.corner_first;

  always_comb begin
    credit_nxt = credit_r;
    if (credit_take && !out_pop) begin
      credit_nxt = credit_r + 1'b1;
    end else if (out_pop && !credit_take) begin
      credit_nxt = credit_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
      ready_r  <= 1'b0;
    end else begin
      credit_r <= credit_nxt;
      ready_r  <= credit_nxt < CREDIT_W'(OUT_DEPTH);
    end
  end

  assign o_tap_ready = ready_r;

  // Control pipeline
  logic [LATENCY:1] valid_r;
  control_t control_in;
  control_t [LATENCY:1] control_r;

  always_comb begin
    control_in.lone = i_tap.lone;
    control_in.corner_first = i_tap.corner_first;
    control_in.corner_second = i_tap.corner_second;
    control_in.sof = i_tap.sof;
    control_in.eol = i_tap.eol;
    control_in.eof = i_tap.eof;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-1:1], accept};
    end
  end

  always_ff @(posedge i_clk) begin
    control_r <= {control_r[LATENCY-1:1], control_in};
  end

  // Datapath clock gate
  logic [LATENCY-1:1] stage_busy;
  logic dp_need;
  logic gate_en;
  logic dp_clk;

  for (genvar s = 1; s < LATENCY; s++) begin : g_busy
    assign stage_busy[s] = valid_r[s] && !control_r[s].lone;
  end

  // A stage register loads from the stage before it, so the clock runs while any beat that
  // needs arithmetic is at the input or in stages 1 to 7.
  assign dp_need = (accept && !i_tap.lone) || |stage_busy;
  assign gate_en = dp_need || !i_gate_en;
  assign o_dp_en = gate_en;

  fst_clkgate u_clkgate (
      .i_clk    (i_clk),
      .i_en     (gate_en),
      .i_test_en(i_test_mode),
      .o_gclk   (dp_clk)
  );

  // Copy path
  logic copy_pop;
  logic copy_full;
  logic copy_valid;
  logic [COPY_W-1:0] copy_rdata;

  assign copy_pop = valid_r[LATENCY] && control_r[LATENCY].lone;

  fst_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(COPY_DEPTH)
  ) u_copy_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (accept && i_tap.lone),
      .i_wdata(i_tap.colo_a),
      .o_full (copy_full),
      .i_pop  (copy_pop),
      .o_rdata(copy_rdata),
      .o_empty(copy_empty),
      .o_valid(copy_valid),
      .o_level(copy_level)
  );

  // Bilinear samples, stages 1 to 3
  fst_pix_t [NUM_LANES-1:0][PIX_PER_BEAT-1:0] side_a_s3;
  fst_pix_t [NUM_LANES-1:0][PIX_PER_BEAT-1:0] side_b_s3;

  fst_interp_bilinear u_own_a (
      .i_clk (dp_clk),
      .i_taps(i_tap.own.a),
      .o_pix (side_a_s3[LANE_OWN])
  );

  fst_interp_bilinear u_own_b (
      .i_clk (dp_clk),
      .i_taps(i_tap.own.b),
      .o_pix (side_b_s3[LANE_OWN])
  );

  fst_interp_bilinear u_nbr_a (
      .i_clk (dp_clk),
      .i_taps(i_tap.nbr.a),
      .o_pix (side_a_s3[LANE_NBR])
  );

  fst_interp_bilinear u_nbr_b (
      .i_clk (dp_clk),
      .i_taps(i_tap.nbr.b),
      .o_pix (side_b_s3[LANE_NBR])
  );

  // Block settings alongside
  typedef struct packed {
    fst_pix_t [PIX_PER_BEAT-1:0] colo_a;
    fst_pix_t [PIX_PER_BEAT-1:0] colo_b;
    logic [8:0] weight;
    fst_mode_e mode;
    fst_side_e side;
  } block_t;

  block_t [3:1] block_r;
  logic [LATENCY-1:1][PIX_PER_BEAT-1:0][3:0] nbr_weight_r;

  always_ff @(posedge dp_clk) begin
    block_r[1].colo_a <= i_tap.colo_a;
    block_r[1].colo_b <= i_tap.colo_b;
    block_r[1].weight <= i_tap.temporal_weight;
    block_r[1].mode <= i_tap.own.mode;
    block_r[1].side <= i_tap.own.side;
    block_r[2] <= block_r[1];
    block_r[3] <= block_r[2];
    nbr_weight_r[1] <= i_tap.nbr_weight;
    for (int s = 2; s < LATENCY; s++) begin
      nbr_weight_r[s] <= nbr_weight_r[s-1];
    end
  end

  // Mode, stages 4 to 7
  fst_pix_t [NUM_LANES-1:0][PIX_PER_BEAT-1:0] lane_s7;

  fst_interp_mode #(
      .CMF_EN   (CMF_EN),
      .NUM_LANES(NUM_LANES)
  ) u_mode (
      .i_clk   (dp_clk),
      .i_a     (side_a_s3),
      .i_b     (side_b_s3),
      .i_colo_a(block_r[3].colo_a),
      .i_colo_b(block_r[3].colo_b),
      .i_weight(block_r[3].weight),
      .i_mode  (block_r[3].mode),
      .i_side  (block_r[3].side),
      .o_value (lane_s7)
  );

  // Overlap blend, stage 8
  fst_pix_t [PIX_PER_BEAT-1:0] blend_pix;

  fst_interp_blend u_blend (
      .i_clk          (dp_clk),
      .i_valid        (valid_r[LATENCY-1] && !control_r[LATENCY-1].lone),
      .i_corner_first (control_r[LATENCY-1].corner_first),
      .i_corner_second(control_r[LATENCY-1].corner_second),
      .i_own          (lane_s7[LANE_OWN]),
      .i_nbr          (lane_s7[LANE_NBR]),
      .i_nbr_weight   (nbr_weight_r[LATENCY-1]),
      .o_pix          (blend_pix)
  );

  // Output FIFO
  assign out_push = valid_r[LATENCY] && !control_r[LATENCY].corner_first;
  assign out_pop  = o_beat_valid && i_beat_ready;

  always_comb begin
    out_wdata.sof = control_r[LATENCY].sof;
    out_wdata.eol = control_r[LATENCY].eol;
    out_wdata.eof = control_r[LATENCY].eof;
    out_wdata.pix = control_r[LATENCY].lone ? copy_rdata : blend_pix;
  end

  fst_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_wdata(out_wdata),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_rdata(o_beat),
      .o_empty(out_empty),
      .o_valid(o_beat_valid),
      .o_level(out_level)
  );

`ifndef SYNTHESIS
  // Corner pairing reference
  logic corner_open_r;
  logic [2:0] corner_flags_r;
  fst_lane_taps_t corner_own_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corner_open_r <= 1'b0;
    end else if (accept) begin
      corner_open_r <= i_tap.corner_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && i_tap.corner_first) begin
      corner_flags_r <= {i_tap.sof, i_tap.eol, i_tap.eof};
      corner_own_r   <= i_tap.own;
    end
  end

  a_tap_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tap_valid && !o_tap_ready |=> i_tap_valid && $stable(
      i_tap
  ));
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r) <= OUT_DEPTH);
  a_credit_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_level <= credit_r);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full);
  a_copy_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && i_tap.lone |-> !copy_full);
  a_copy_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_pop |-> copy_valid);
  a_corner_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> !(i_tap.corner_first && i_tap.corner_second));
  a_lone_not_corner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_tap.lone |-> !i_tap.corner_first && !i_tap.corner_second);
  a_corner_second_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> corner_open_r == i_tap.corner_second);
  a_corner_same_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_tap.corner_second |->
      {i_tap.sof, i_tap.eol, i_tap.eof} == corner_flags_r && i_tap.own == corner_own_r);
  a_temporal_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !i_tap.lone |-> i_tap.temporal_weight <= 9'd256);
  a_own_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !i_tap.lone |-> i_tap.own.mode inside {MODE_MCA, MODE_STATIC_MED, MODE_DYN_MED,
                                                     MODE_CASC_MED, MODE_SOFT});
  a_own_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !i_tap.lone |-> i_tap.own.side inside {SIDE_BOTH, SIDE_A, SIDE_B});
  for (genvar k = 0; k < PIX_PER_BEAT; k++) begin : g_weight_check
    a_nbr_weight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_tap.lone |-> i_tap.nbr_weight[k] inside {4'd0, 4'd1, 4'd3});
  end
  a_gate_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] && !control_r[1].lone |-> $past(
      gate_en
  ));
`endif

endmodule
