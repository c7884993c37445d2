// Latch-based integrated clock gate
module fst_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  // This is the only latch in the design, and elaboration checks allow it in fst_clkgate
  // alone. The enable is captured while the clock is low, so o_gclk never glitches.
  logic en_latched;

  always_latch begin
    if (!i_clk) begin
      en_latched = i_en | i_test_en;
    end
  end

  assign o_gclk = i_clk & en_latched;

endmodule
