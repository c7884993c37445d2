// Half-sample candidates of the refinement. Each field keeps its own 10x10 reference region,
// written by two window reads, and any of the eight candidates around the region's center is
// formed from it combinationally with rounded two- and four-tap averages.
module fst_me_refine
  import fst_pkg::*;
  import fst_me_pkg::*;
  import fst_me_op_pkg::*;
(
    input logic i_clk,

    // Region writes, rows 0 to 7 or rows 8 and 9
    input logic           i_wr_top,
    input logic           i_wr_bottom,
    input fst_field_e     i_wr_field,
    input fst_swin_data_t i_wr_data,

    // Candidate of one field
    input  fst_field_e i_field,
    input  logic       i_shift_x,
    input  logic       i_shift_y,
    input  logic       i_frac_x,
    input  logic       i_frac_y,
    output fst_blk_t   o_cand
);

  localparam int unsigned TAP = BLK + 1;

  logic [REGION-1:0][REGION-1:0][LUMA_W-1:0] region_r[NUM_FIELDS];
  logic [REGION-1:0][REGION-1:0][LUMA_W-1:0] region;
  logic [TAP-1:0][TAP-1:0][LUMA_W-1:0] taps;

  // Region storage
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if (i_wr_top && i_wr_field == fst_field_e'(f)) begin
        for (int j = 0; j < BLK; j++) begin
          region_r[f][j] <= i_wr_data[j];
        end
      end
      if (i_wr_bottom && i_wr_field == fst_field_e'(f)) begin
        region_r[f][BLK]   <= i_wr_data[0];
        region_r[f][BLK+1] <= i_wr_data[1];
      end
    end
  end

  // Nine by nine taps from the top-left sample
  assign region = region_r[i_field];

  always_comb begin
    for (int j = 0; j < TAP; j++) begin
      for (int i = 0; i < TAP; i++) begin
        taps[j][i] = region[j+32'(i_shift_y)][i+32'(i_shift_x)];
      end
    end
  end

  // Rounded averages
  function automatic logic [LUMA_W-1:0] average2(input logic [LUMA_W-1:0] a,
                                                 input logic [LUMA_W-1:0] b);
    logic [LUMA_W:0] sum;
    sum = (LUMA_W + 1)'(a) + (LUMA_W + 1)'(b) + 1'b1;
    return LUMA_W'(sum >> 1);
  endfunction

  function automatic logic [LUMA_W-1:0] average4(
      input logic [LUMA_W-1:0] a, input logic [LUMA_W-1:0] b, input logic [LUMA_W-1:0] c,
      input logic [LUMA_W-1:0] d);
    logic [LUMA_W+1:0] sum;
    sum = (LUMA_W + 2)'(a) + (LUMA_W + 2)'(b) + (LUMA_W + 2)'(c) + (LUMA_W + 2)'(d)
        + (LUMA_W + 2)'(2);
    return LUMA_W'(sum >> 2);
  endfunction

  always_comb begin
    for (int j = 0; j < BLK; j++) begin
      for (int i = 0; i < BLK; i++) begin
        case ({
          i_frac_y, i_frac_x
        })
          2'b01: o_cand[BLK*j+i] = average2(taps[j][i], taps[j][i+1]);
          2'b10: o_cand[BLK*j+i] = average2(taps[j][i], taps[j+1][i]);
          2'b11: o_cand[BLK*j+i] = average4(taps[j][i], taps[j][i+1], taps[j+1][i], taps[j+1][i+1]);
          default: o_cand[BLK*j+i] = taps[j][i];
        endcase
      end
    end
  end

endmodule
