// Per-block mode of both lanes: temporal average, medians, soft switching and side choice.
// The first stage takes the temporal averages m and l, the soft-switching distance and the
// value that needs no m (one side or the dynamic median), and the second stage forms the
// static and cascaded medians and the soft-switching value and selects one. Both lanes use
// the own block's mode, side and co-located pixels, so l and the co-located terms are shared.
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
  localparam int unsigned SUM_W = CHAN_W + WEIGHT_W + 2;
  localparam int unsigned DISTANCE_W = 8;
  localparam logic [DISTANCE_W-1:0] DISTANCE_MAX = DISTANCE_W'(128);

  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [DISTANCE_W-1:0] distance_t;

  function automatic chan_t median3(input chan_t x, input chan_t y, input chan_t z);
    logic x_below_y;
    logic z_below_x;
    logic z_below_y;
    x_below_y = x < y;
    z_below_x = z < x;
    z_below_y = z < y;
    if (x_below_y) begin
      return z_below_x ? x : (z_below_y ? z : y);
    end
    return z_below_y ? y : (z_below_x ? z : x);
  endfunction

  // (x (256 - w) + y w + 128) >> 8, taken as (256 x + w (y - x) + 128) >> 8
  function automatic chan_t weighted(input chan_t x, input chan_t y, input weight_t w);
    logic signed [CHAN_W:0] step;
    step = $signed({1'b0, y}) - $signed({1'b0, x});
    return chan_t'(($signed({3'b000, x, 8'h80}) + step * $signed({1'b0, w})) >>> 8);
  endfunction

  // Block controls
  fst_mode_e mode_r;
  fst_side_e side_r;
  logic one_side;

  always_ff @(posedge i_clk) begin
    mode_r <= i_mode;
    side_r <= i_side;
  end

  assign one_side = side_r == SIDE_A || side_r == SIDE_B;

  for (genvar k = 0; k < PIX_PER_BEAT; k++) begin : g_pix
    for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan

      // Co-located terms, shared by the lanes
      chan_t colo_a;
      chan_t colo_b;
      chan_t colo_mean;
      chan_t linear_r;
      chan_t colo_low_r;
      chan_t colo_high_r;

      assign colo_a = i_colo_a[k][CHAN_W*c+:CHAN_W];
      assign colo_b = i_colo_b[k][CHAN_W*c+:CHAN_W];
      assign colo_mean = CHAN_W'(({1'b0, colo_a} + {1'b0, colo_b} + (CHAN_W + 1)'(1)) >> 1);

      always_ff @(posedge i_clk) begin
        linear_r    <= weighted(colo_a, colo_b, i_weight);
        colo_low_r  <= (colo_b < colo_a) ? colo_b : colo_a;
        colo_high_r <= (colo_b < colo_a) ? colo_a : colo_b;
      end

      for (genvar n = 0; n < NUM_LANES; n++) begin : g_lane
        chan_t side_a;
        chan_t side_b;
        logic [CHAN_W:0] difference;
        chan_t magnitude;
        distance_t distance;

        assign side_a = i_a[n][k][CHAN_W*c+:CHAN_W];
        assign side_b = i_b[n][k][CHAN_W*c+:CHAN_W];
        assign difference = {1'b0, side_a} - {1'b0, side_b};
        assign magnitude = difference[CHAN_W] ? chan_t'(-difference) : difference[CHAN_W-1:0];
        assign distance = (magnitude >= chan_t'(DISTANCE_MAX)) ? DISTANCE_MAX :
            DISTANCE_W'(magnitude);

        // Average m, distance |a - b| up to 128 and the value that needs no m
        chan_t average_r;
        distance_t distance_r;
        chan_t early_r;

        always_ff @(posedge i_clk) begin
          average_r  <= weighted(side_a, side_b, i_weight);
          distance_r <= distance;
          if (i_side == SIDE_B) begin
            early_r <= side_b;
          end else if (i_side == SIDE_A) begin
            early_r <= side_a;
          end else begin
            early_r <= median3(side_a, side_b, colo_mean);
          end
        end

        // Soft switching with k = 256 - 2 d, as (256 m - 2 d (m - l) + 128) >> 8, which is l at
        // d = 128 and otherwise needs only a 7-bit multiplier
        logic signed [CHAN_W:0] soft_step;
        logic signed [CHAN_W+DISTANCE_W-1:0] soft_product;
        logic signed [SUM_W-1:0] soft_sum;
        chan_t soft_value;

        assign soft_step = $signed({1'b0, average_r}) - $signed({1'b0, linear_r});
        assign soft_product = soft_step * $signed({1'b0, distance_r[DISTANCE_W-2:0]});
        assign soft_sum = $signed({3'b000, average_r, 8'h80}) - (SUM_W'(soft_product) <<< 1);
        assign soft_value = distance_r[DISTANCE_W-1] ? linear_r : chan_t'(soft_sum >>> 8);

        // Medians
        chan_t static_value;
        chan_t cascaded_value;

        assign static_value = (average_r < colo_low_r) ? colo_low_r :
            ((colo_high_r < average_r) ? colo_high_r : average_r);

        if (CMF_EN) begin : g_cascaded
          assign cascaded_value = median3(static_value, early_r, average_r);
        end else begin : g_no_cascaded
          assign cascaded_value = early_r;
        end

        // Selection
        chan_t value_nxt;
        chan_t value_r;

        always_comb begin
          if (one_side) begin
            value_nxt = early_r;
          end else begin
            case (mode_r)
              MODE_STATIC_MED: value_nxt = static_value;
              MODE_DYN_MED:    value_nxt = early_r;
              MODE_CASC_MED:   value_nxt = cascaded_value;
              MODE_SOFT:       value_nxt = soft_value;
              default:         value_nxt = average_r;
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
