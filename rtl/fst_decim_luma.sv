// Luma conversion and horizontal pair averaging of one 256-bit pixel beat
module fst_decim_luma
  import fst_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [AXI_DATA_W-1:0] i_data,
    output logic                  o_valid,
    output logic [          31:0] o_luma
);

  localparam int unsigned NUM_PIX = AXI_DATA_W / 32;
  localparam int unsigned NUM_OUT = NUM_PIX / 2;

  logic [16:0] red_r[NUM_PIX];
  logic [17:0] green_r[NUM_PIX];
  logic [14:0] blue_r[NUM_PIX];
  logic [CHAN_W-1:0] luma_r[NUM_PIX];
  logic [1:0] valid_r;

  // Weighted channels, 77 R, 150 G and 29 B as shift-add
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PIX; p++) begin
      logic [CHAN_W-1:0] blue;
      logic [CHAN_W-1:0] green;
      logic [CHAN_W-1:0] red;
      blue  = i_data[32*p+:CHAN_W];
      green = i_data[32*p+CHAN_W+:CHAN_W];
      red   = i_data[32*p+2*CHAN_W+:CHAN_W];
      red_r[p] <= ({1'b0, red, 6'd0} + {4'd0, red, 3'd0}) + ({5'd0, red, 2'd0} + {7'd0, red});
      green_r[p] <= ({1'b0, green, 7'd0} + {4'd0, green, 4'd0})
          + ({6'd0, green, 2'd0} + {7'd0, green, 1'd0});
      blue_r[p] <= ({1'b0, blue, 4'd0} + {2'd0, blue, 3'd0}) + ({3'd0, blue, 2'd0} + {5'd0, blue});
    end
  end

  // Rounded sum, Y = (77 R + 150 G + 29 B + 128) >> 8
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PIX; p++) begin
      logic [17:0] sum;
      sum = ({1'b0, red_r[p]} + green_r[p]) + ({3'd0, blue_r[p]} + 18'd128);
      luma_r[p] <= CHAN_W'(sum >> 8);
    end
  end

  // Pair average, L = (Y0 + Y1) >> 3
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_OUT; q++) begin
      logic [CHAN_W:0] pair;
      pair = {1'b0, luma_r[2*q]} + {1'b0, luma_r[2*q+1]};
      o_luma[8*q+:8] <= 8'(pair >> 3);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
      o_valid <= valid_r[1];
    end
  end

endmodule
