// Block overlap blend of the own lane with the horizontal and vertical neighbour values.
// A plain beat blends with its own neighbour lane. The first half of a corner beat only
// parks its neighbour value and weights as the horizontal term, and the second half blends
// the own value with the parked horizontal term and its own vertical term.
module fst_interp_blend
  import fst_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_valid,
    input  logic                             i_corner_first,
    input  logic                             i_corner_second,
    input  fst_pix_t [PIX_PER_BEAT-1:0]      i_own,
    input  fst_pix_t [PIX_PER_BEAT-1:0]      i_nbr,
    input  logic     [PIX_PER_BEAT-1:0][3:0] i_nbr_weight,
    output fst_pix_t [PIX_PER_BEAT-1:0]      o_pix
);

  localparam int unsigned NUM_CHAN = 3;
  localparam int unsigned TERM_W = CHAN_W + 3;
  localparam logic [3:0] WEIGHT_ONE = 4'd8;

  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [TERM_W-1:0] term_t;

  // Parked horizontal neighbour of a corner beat
  fst_pix_t [PIX_PER_BEAT-1:0] park_pix_r;
  logic [PIX_PER_BEAT-1:0][3:0] park_weight_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_corner_first) begin
      park_pix_r    <= i_nbr;
      park_weight_r <= i_nbr_weight;
    end
  end

  for (genvar k = 0; k < PIX_PER_BEAT; k++) begin : g_pix
    logic [3:0] horizontal_weight;
    logic [3:0] vertical_weight;
    logic [3:0] own_weight;
    fst_pix_t horizontal;
    fst_pix_t vertical;

    always_comb begin
      if (i_corner_second) begin
        horizontal        = park_pix_r[k];
        horizontal_weight = park_weight_r[k];
        vertical          = i_nbr[k];
        vertical_weight   = i_nbr_weight[k];
      end else begin
        horizontal        = i_nbr[k];
        horizontal_weight = i_nbr_weight[k];
        vertical          = '0;
        vertical_weight   = '0;
      end
    end

    assign own_weight = WEIGHT_ONE - horizontal_weight - vertical_weight;

    for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
      term_t own_term_r;
      term_t horizontal_term_r;
      term_t vertical_term_r;

      // Products
      always_ff @(posedge i_clk) begin
        own_term_r <= TERM_W'(i_own[k][CHAN_W*c+:CHAN_W]) * TERM_W'(own_weight);
        horizontal_term_r <= TERM_W'(horizontal[CHAN_W*c+:CHAN_W]) * TERM_W'(horizontal_weight);
        vertical_term_r <= TERM_W'(vertical[CHAN_W*c+:CHAN_W]) * TERM_W'(vertical_weight);
      end

      // Sum and round
      assign o_pix[k][CHAN_W*c+:CHAN_W] = CHAN_W'((own_term_r + horizontal_term_r +
                                                   vertical_term_r + TERM_W'(4)) >> 3);
    end
  end

endmodule
