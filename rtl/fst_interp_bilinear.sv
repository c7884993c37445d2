// Bilinear sample of one side of one lane, four pixels at 1/16 pixel.
// We interpolate each of the five tap columns between the two rows first, then along the
// row, each pass in the form 16 p0 + f (p1 - p0). Neighbouring pixels share a column, so a
// channel takes five column steps and four row steps, and the expanded sum is exactly the
// four-product form with one rounding at the end.
module fst_interp_bilinear
  import fst_pkg::*;
(
    input  logic                              i_clk,
    input  fst_side_taps_t                    i_taps,
    output fst_pix_t       [PIX_PER_BEAT-1:0] o_pix
);

  localparam int unsigned NUM_CHAN = 3;
  localparam int unsigned COLUMN_W = CHAN_W + 4;
  localparam int unsigned SUM_W = COLUMN_W + 6;

  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [COLUMN_W-1:0] column_t;

  // Input register
  fst_pix_t [1:0][TAP_COLS-1:0] tap_r;
  logic [3:0] frac_x_r;
  logic [3:0] frac_y_r;
  logic [3:0] frac_x_s2_r;

  always_ff @(posedge i_clk) begin
    tap_r       <= i_taps.pix;
    frac_x_r    <= i_taps.frac_x;
    frac_y_r    <= i_taps.frac_y;
    frac_x_s2_r <= frac_x_r;
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan

    // Between the rows, 16 times the column sample
    column_t [TAP_COLS-1:0] column_r;

    for (genvar j = 0; j < TAP_COLS; j++) begin : g_column
      chan_t top;
      chan_t bottom;
      logic signed [CHAN_W:0] rise;

      assign top    = tap_r[0][j][CHAN_W*c+:CHAN_W];
      assign bottom = tap_r[1][j][CHAN_W*c+:CHAN_W];
      assign rise   = $signed({1'b0, bottom}) - $signed({1'b0, top});

      // The column sum lies in 0 to 16 x 1023, so its low bits carry it whole
      always_ff @(posedge i_clk) begin
        column_r[j] <= column_t'($signed({2'b00, top, 4'b0000}) + rise * $signed({1'b0, frac_y_r}));
      end
    end

    // Along the row, rounded
    for (genvar k = 0; k < PIX_PER_BEAT; k++) begin : g_pix
      logic signed [COLUMN_W:0] step;
      chan_t pix_r;

      assign step = $signed({1'b0, column_r[k+1]}) - $signed({1'b0, column_r[k]});

      always_ff @(posedge i_clk) begin
        pix_r <= chan_t'(($signed({2'b00, column_r[k], 4'b0000}) +
                          step * $signed({1'b0, frac_x_s2_r}) + $signed(SUM_W'(128))) >>> 8);
      end

      assign o_pix[k][CHAN_W*c+:CHAN_W] = pix_r;
    end
  end

endmodule
