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

    // Neighbour weights are 0, 1 or 3, so their products take two bits
    for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chan
      chan_t own;
      term_t own_term;
      term_t horizontal_term;
      term_t vertical_term;
      chan_t pix_r;

      assign own = i_own[k][CHAN_W*c+:CHAN_W];
      assign own_term = own * own_weight;
      assign horizontal_term = horizontal[CHAN_W*c+:CHAN_W] * horizontal_weight[1:0];
      assign vertical_term = vertical[CHAN_W*c+:CHAN_W] * vertical_weight[1:0];

      always_ff @(posedge i_clk) begin
        pix_r <= CHAN_W'((own_term + horizontal_term + vertical_term + TERM_W'(4)) >> 3);
      end

      assign o_pix[k][CHAN_W*c+:CHAN_W] = pix_r;
    end
  end

endmodule
