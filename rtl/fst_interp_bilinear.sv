// Bilinear sample of one side of one lane, four pixels at 1/16 pixel.
// The sample is taken in two passes, along each tap row and then between the rows, in the
// form 16 p0 + f (p1 - p0). Expanded, this is exactly the four-product sum with rounding,
// and it costs one small multiply per pass instead of two wide ones.
module fst_interp_bilinear
  import fst_pkg::*;
(
    input  logic                              i_clk,
    input  fst_side_taps_t                    i_taps,
    output fst_pix_t       [PIX_PER_BEAT-1:0] o_pix
);

  localparam int unsigned NUM_CHAN = 3;
  localparam int unsigned ROW_W = CHAN_W + 4;
  localparam int unsigned SUM_W = ROW_W + 4;

  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [ROW_W-1:0] row_t;

  // Input register
  fst_pix_t [1:0][TAP_COLS-1:0] tap_r;
  logic [3:0] frac_x_r;
  logic [3:0] frac_y_r;
  logic [3:0] frac_y_s2_r;

  always_ff @(posedge i_clk) begin
    tap_r       <= i_taps.pix;
    frac_x_r    <= i_taps.frac_x;
    frac_y_r    <= i_taps.frac_y;
    frac_y_s2_r <= frac_y_r;
  end

  fst_pix_t [PIX_PER_BEAT-1:0] pix_r;

  for (genvar k = 0; k < PIX_PER_BEAT; k++) begin : g_pix
    for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan

      // Along the rows, 16 times the horizontal sample
      row_t [1:0] row_r;

      for (genvar r = 0; r < 2; r++) begin : g_row
        chan_t left;
        chan_t right;
        logic signed [CHAN_W:0] step;

        assign left  = tap_r[r][k][CHAN_W*c+:CHAN_W];
        assign right = tap_r[r][k+1][CHAN_W*c+:CHAN_W];
        assign step  = $signed({1'b0, right}) - $signed({1'b0, left});

        // The row sum lies in 0 to 16 x 1023, so its low bits carry it whole
        always_ff @(posedge i_clk) begin
          row_r[r] <= row_t'($signed({2'b00, left, 4'b0000}) + step * $signed({1'b0, frac_x_r}));
        end
      end

      // Between the rows, rounded
      logic signed [ROW_W:0] rise;

      assign rise = $signed({1'b0, row_r[1]}) - $signed({1'b0, row_r[0]});

      always_ff @(posedge i_clk) begin
        pix_r[k][CHAN_W*c+:CHAN_W] <=
            chan_t'(($signed({2'b00, row_r[0], 4'b0000}) + rise * $signed({1'b0, frac_y_s2_r}) +
                     $signed((SUM_W + 2)'(128))) >>> 8);
      end
    end
  end

  assign o_pix = pix_r;

endmodule
