// Per-block mode of both lanes: temporal average, medians, soft switching and side choice.
// Four register stages: the temporal products, the averages m and l, the soft-switching
// product with the static median, and the selected value. Each weighted pair is computed as
// 256 x + w (y - x), which is exactly x (256 - w) + y w with one multiply. Both lanes share
// the mode, side and co-located pixels of the own block, so l and the co-located mean are
// computed once.
module fst_interp_mode
  import fst_pkg::*;
#(
    parameter bit CMF_EN = 1'b1,
    parameter int unsigned NUM_LANES = 2
) (
    input  logic                                           i_clk,
    input  fst_pix_t  [   NUM_LANES-1:0][PIX_PER_BEAT-1:0] i_a,
    input  fst_pix_t  [   NUM_LANES-1:0][PIX_PER_BEAT-1:0] i_b,
    input  fst_pix_t  [PIX_PER_BEAT-1:0]                   i_colo_a,
    input  fst_pix_t  [PIX_PER_BEAT-1:0]                   i_colo_b,
    input  logic      [             8:0]                   i_weight,
    input  fst_mode_e                                      i_mode,
    input  fst_side_e                                      i_side,
    output fst_pix_t  [   NUM_LANES-1:0][PIX_PER_BEAT-1:0] o_value
);

  localparam int unsigned NUM_CHAN = 3;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned PROD_W = CHAN_W + WEIGHT_W + 1;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(256);

  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [WEIGHT_W-1:0] weight_t;

  function automatic chan_t median3(input chan_t x, input chan_t y, input chan_t z);
    chan_t low;
    chan_t high;
    low  = (x < y) ? x : y;
    high = (x < y) ? y : x;
    return (z < low) ? low : ((z > high) ? high : z);
  endfunction

  // w (y - x), at most 1023 x 256 in magnitude
  function automatic prod_t weighted_step(input chan_t x, input chan_t y, input weight_t w);
    logic signed [CHAN_W:0] step;
    step = $signed({1'b0, y}) - $signed({1'b0, x});
    return step * $signed({1'b0, w});
  endfunction

  // (256 x + product + 128) >> 8, which always lands in 0 to 1023
  function automatic chan_t rounded(input chan_t x, input prod_t product);
    return chan_t'(($signed({3'b000, x, 8'h80}) + SUM_W'(product)) >>> 8);
  endfunction

  // Block controls along the stages
  fst_mode_e mode_s4_r;
  fst_mode_e mode_s5_r;
  fst_mode_e mode_s6_r;
  fst_side_e side_s4_r;
  fst_side_e side_s5_r;
  fst_side_e side_s6_r;

  always_ff @(posedge i_clk) begin
    mode_s4_r <= i_mode;
    mode_s5_r <= mode_s4_r;
    mode_s6_r <= mode_s5_r;
    side_s4_r <= i_side;
    side_s5_r <= side_s4_r;
    side_s6_r <= side_s5_r;
  end

  for (genvar k = 0; k < PIX_PER_BEAT; k++) begin : g_pix
    for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan

      // Co-located blend l and mean, shared by the lanes
      chan_t colo_a;
      chan_t colo_b;
      chan_t colo_mean;
      prod_t colo_prod_r;
      chan_t colo_a_s4_r;
      chan_t colo_b_s4_r;
      chan_t colo_a_s5_r;
      chan_t colo_b_s5_r;
      chan_t linear_s5_r;
      chan_t linear_s6_r;

      assign colo_a = i_colo_a[k][CHAN_W*c+:CHAN_W];
      assign colo_b = i_colo_b[k][CHAN_W*c+:CHAN_W];
      assign colo_mean = CHAN_W'(({1'b0, colo_a} + {1'b0, colo_b} + (CHAN_W + 1)'(1)) >> 1);

      always_ff @(posedge i_clk) begin
        colo_prod_r <= weighted_step(colo_a, colo_b, i_weight);
        colo_a_s4_r <= colo_a;
        colo_b_s4_r <= colo_b;
        linear_s5_r <= rounded(colo_a_s4_r, colo_prod_r);
        colo_a_s5_r <= colo_a_s4_r;
        colo_b_s5_r <= colo_b_s4_r;
        linear_s6_r <= linear_s5_r;
      end

      for (genvar n = 0; n < NUM_LANES; n++) begin : g_lane
        chan_t side_a;
        chan_t side_b;
        logic [CHAN_W:0] difference;
        chan_t distance;
        weight_t soft_nxt;

        assign side_a = i_a[n][k][CHAN_W*c+:CHAN_W];
        assign side_b = i_b[n][k][CHAN_W*c+:CHAN_W];

        // Soft-switching weight k = 256 - min(256, 2 |a - b|)
        assign difference = {1'b0, side_a} - {1'b0, side_b};
        assign distance = difference[CHAN_W] ? chan_t'(-difference) : difference[CHAN_W-1:0];
        assign soft_nxt = (distance >= chan_t'(128)) ? '0 :
            WEIGHT_ONE - {distance[CHAN_W-3:0], 1'b0};

        // Stage 4: temporal product
        prod_t   temporal_prod_r;
        weight_t soft_s4_r;
        chan_t   dynamic_s4_r;
        chan_t   a_s4_r;
        chan_t   one_side_s4_r;

        always_ff @(posedge i_clk) begin
          temporal_prod_r <= weighted_step(side_a, side_b, i_weight);
          soft_s4_r       <= soft_nxt;
          dynamic_s4_r    <= median3(side_a, side_b, colo_mean);
          a_s4_r          <= side_a;
          one_side_s4_r   <= (i_side == SIDE_B) ? side_b : side_a;
        end

        // Stage 5: temporal average m
        chan_t   average_s5_r;
        weight_t soft_s5_r;
        chan_t   dynamic_s5_r;
        chan_t   one_side_s5_r;

        always_ff @(posedge i_clk) begin
          average_s5_r <= rounded(a_s4_r, temporal_prod_r);
          soft_s5_r    <= soft_s4_r;
          dynamic_s5_r <= dynamic_s4_r;
          one_side_s5_r <= one_side_s4_r;
        end

        // Stage 6: soft-switching product k (m - l) and static median
        prod_t soft_prod_r;
        chan_t static_s6_r;
        chan_t average_s6_r;
        chan_t dynamic_s6_r;
        chan_t one_side_s6_r;

        always_ff @(posedge i_clk) begin
          soft_prod_r   <= weighted_step(linear_s5_r, average_s5_r, soft_s5_r);
          static_s6_r   <= median3(colo_a_s5_r, colo_b_s5_r, average_s5_r);
          average_s6_r  <= average_s5_r;
          dynamic_s6_r  <= dynamic_s5_r;
          one_side_s6_r <= one_side_s5_r;
        end

        // Stage 7: selection
        chan_t soft_value;
        chan_t cascaded_value;
        chan_t value_nxt;
        chan_t value_r;

        assign soft_value = rounded(linear_s6_r, soft_prod_r);

        if (CMF_EN) begin : g_cascaded
          assign cascaded_value = median3(static_s6_r, dynamic_s6_r, average_s6_r);
        end else begin : g_no_cascaded
          assign cascaded_value = dynamic_s6_r;
        end

        always_comb begin
          if (side_s6_r == SIDE_A || side_s6_r == SIDE_B) begin
            value_nxt = one_side_s6_r;
          end else begin
            case (mode_s6_r)
              MODE_STATIC_MED: value_nxt = static_s6_r;
              MODE_DYN_MED:    value_nxt = dynamic_s6_r;
              MODE_CASC_MED:   value_nxt = cascaded_value;
              MODE_SOFT:       value_nxt = soft_value;
              default:         value_nxt = average_s6_r;
            endcase
          end
        end

        always_ff @(posedge i_clk) begin
          value_r <= value_nxt;
        end

        assign o_value[n][k][CHAN_W*c+:CHAN_W] = value_r;
      end
    end
  end

endmodule
