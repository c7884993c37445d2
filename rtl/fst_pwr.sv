// Power manager. It gives the estimator and the planner their clock gates, open while the unit
// is busy, has a valid input or is in reset, and it gathers the SAD array's and the
// interpolator's gate enables for the enable counters. The other units gate their own datapaths.
module fst_pwr (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Estimator
    input  logic i_me_start,
    input  logic i_me_busy,
    output logic o_me_clk,

    // Planner
    input  logic i_plan_valid,
    input  logic i_plan_busy,
    output logic o_plan_clk,

    // Enable counters
    input  logic i_sad_clk_en,
    input  logic i_interp_dp_en,
    output logic o_sad_en,
    output logic o_interp_en
);

  logic me_open;
  logic plan_open;

  // Gates stay open through reset, because every reset is synchronous
  assign me_open = !i_gate_en || !i_rst_n || i_me_start || i_me_busy;
  assign plan_open = !i_gate_en || !i_rst_n || i_plan_valid || i_plan_busy;

  fst_clkgate u_me_gate (
      .i_clk    (i_clk),
      .i_en     (me_open),
      .i_test_en(i_test_mode),
      .o_gclk   (o_me_clk)
  );

  fst_clkgate u_plan_gate (
      .i_clk    (i_clk),
      .i_en     (plan_open),
      .i_test_en(i_test_mode),
      .o_gclk   (o_plan_clk)
  );

  // Test mode opens every gate, so it counts as enabled
  assign o_sad_en = i_sad_clk_en || i_test_mode;
  assign o_interp_en = i_interp_dp_en || i_test_mode;

`ifndef SYNTHESIS
  a_open_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> me_open && plan_open);
  a_open_when_ungated :
  assert property (@(posedge i_clk) !i_gate_en |-> me_open && plan_open);
`endif

endmodule
