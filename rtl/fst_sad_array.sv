// 64-PE SAD array: scores one 8x8 candidate per cycle against the current block.
// The absolute differences are registered and then summed four at a time in three registered
// levels, so the SAD leaves SAD_LAT cycles after its candidate with the tag alongside. The
// datapath runs on its own gated clock, which is only enabled while a candidate is in flight.
module fst_sad_array
  import fst_pkg::*;
  import fst_me_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Candidates
    input logic         i_valid,
    input fst_blk_t     i_cur,
    input fst_blk_t     i_cand,
    input fst_sad_tag_t i_tag,

    // Results
    output logic                     o_valid,
    output logic         [SAD_W-1:0] o_sad,
    output fst_sad_tag_t             o_tag,
    output logic                     o_clk_en
);

  localparam int unsigned FAN_IN = 4;
  localparam int unsigned NUM_S2 = BLK_PIX / FAN_IN;
  localparam int unsigned NUM_S3 = NUM_S2 / FAN_IN;
  localparam int unsigned S2_W = LUMA_W + 2;
  localparam int unsigned S3_W = S2_W + 2;

  if (SAD_LAT != 4 || NUM_S3 != FAN_IN || S3_W + 2 != SAD_W) begin : g_shape_check
    $error("fst_sad_array: the adder tree is built for 64 pixels in four levels");
  end

  // Valid pipeline
  logic [SAD_LAT:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SAD_LAT-1:1], i_valid};
    end
  end

  assign o_valid = valid_r[SAD_LAT];

  // Array clock gate
  logic gate_en;
  logic array_clk;

  // Each level loads from the one before it, so the clock must run while a candidate is at
  // the input or in any level short of the output.
  assign gate_en  = i_valid || (|valid_r[SAD_LAT-1:1]) || !i_gate_en;
  assign o_clk_en = gate_en || i_test_mode;

  fst_clkgate u_clkgate (
      .i_clk    (i_clk),
      .i_en     (gate_en),
      .i_test_en(i_test_mode),
      .o_gclk   (array_clk)
  );

  // Absolute differences
  logic [BLK_PIX-1:0][LUMA_W-1:0] diff_r;

  for (genvar p = 0; p < BLK_PIX; p++) begin : g_pe
    logic [LUMA_W-1:0] cur;
    logic [LUMA_W-1:0] cand;

    assign cur  = i_cur[p];
    assign cand = i_cand[p];

    always_ff @(posedge array_clk) begin
      diff_r[p] <= (cur > cand) ? cur - cand : cand - cur;
    end
  end

  // Adder tree
  logic [NUM_S2-1:0][S2_W-1:0] sum2_r;
  logic [NUM_S3-1:0][S3_W-1:0] sum3_r;
  logic [SAD_W-1:0] sad_r;

  for (genvar g = 0; g < NUM_S2; g++) begin : g_level2
    always_ff @(posedge array_clk) begin
      sum2_r[g] <= S2_W'(diff_r[FAN_IN*g]) + S2_W'(diff_r[FAN_IN*g+1])
          + S2_W'(diff_r[FAN_IN*g+2]) + S2_W'(diff_r[FAN_IN*g+3]);
    end
  end

  for (genvar g = 0; g < NUM_S3; g++) begin : g_level3
    always_ff @(posedge array_clk) begin
      sum3_r[g] <= S3_W'(sum2_r[FAN_IN*g]) + S3_W'(sum2_r[FAN_IN*g+1])
          + S3_W'(sum2_r[FAN_IN*g+2]) + S3_W'(sum2_r[FAN_IN*g+3]);
    end
  end

  always_ff @(posedge array_clk) begin
    sad_r <= SAD_W'(sum3_r[0]) + SAD_W'(sum3_r[1]) + SAD_W'(sum3_r[2]) + SAD_W'(sum3_r[3]);
  end

  assign o_sad = sad_r;

  // Tag alongside
  fst_sad_tag_t [SAD_LAT:1] tag_r;

  always_ff @(posedge array_clk) begin
    tag_r <= {tag_r[SAD_LAT-1:1], i_tag};
  end

  assign o_tag = tag_r[SAD_LAT];

`ifndef SYNTHESIS
  // Plain sum of the candidate, to check the tree against
  logic [SAD_W-1:0] sum_check;

  always_comb begin
    sum_check = '0;
    for (int p = 0; p < BLK_PIX; p++) begin
      if (i_cur[p] > i_cand[p]) begin
        sum_check = sum_check + SAD_W'(i_cur[p] - i_cand[p]);
      end else begin
        sum_check = sum_check + SAD_W'(i_cand[p] - i_cur[p]);
      end
    end
  end

  a_result_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##SAD_LAT o_valid);
  a_result_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, SAD_LAT));
  a_sad_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_sad == $past(
      sum_check, SAD_LAT
  ));
  a_tag_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_tag == $past(
      i_tag, SAD_LAT
  ));
  a_clock_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|valid_r[SAD_LAT-1:1]) || i_valid |-> o_clk_en);
`endif

endmodule
