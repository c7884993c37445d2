// Single-port RAM wrapper.
// Behavioural array by default. With FST_RAM_MACROS defined, an array over 4,096 bits is
// built from a grid of ASAP7 fakeram7 macros, choosing the macro size with the least total
// footprint, and the registered row number picks the read data of the grid row.
module fst_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Macro sizes: depth, width, and footprint with the 2 um placement halo in 0.001 um2
  localparam int unsigned NUM_KINDS = 9;
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam longint unsigned KIND_AREA[NUM_KINDS] = '{
      144552,
      171100,
      186300,
      1892300,
      530432,
      568560,
      594780,
      3278000,
      4150698
  };

  function automatic int unsigned pick_kind();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned rows;
    int unsigned cols;
    int unsigned best;
    best = 0;
    best_area = '1;
    for (int k = 0; k < NUM_KINDS; k++) begin
      rows = (DEPTH + KIND_DEPTH[k] - 1) / KIND_DEPTH[k];
      cols = (WIDTH + KIND_WIDTH[k] - 1) / KIND_WIDTH[k];
      area = longint'(rows) * longint'(cols) * KIND_AREA[k];
      if (area < best_area) begin
        best_area = area;
        best = k;
      end
    end
    return best;
  endfunction

`ifdef FST_RAM_MACROS
  localparam bit USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    localparam int unsigned KIND = pick_kind();
    localparam int unsigned MACRO_DEPTH = KIND_DEPTH[KIND];
    localparam int unsigned MACRO_WIDTH = KIND_WIDTH[KIND];
    localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_AW-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [COLS*MACRO_WIDTH-1:0] wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata;

    assign macro_addr = MACRO_AW'(i_addr);
    assign wdata = (COLS * MACRO_WIDTH)'(i_wdata);
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(i_addr >> MACRO_AW);
    end else begin : g_one_row
      assign row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        row_r <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;
      assign enable = i_en && (row == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;
        assign din = wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = dout;
        case (KIND)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (din),
                .rd_out (dout)
            );
          end
        endcase
      end
    end

    assign o_rdata = WIDTH'(rdata[row_r]);
  end else begin : g_array
    // Read-first: a write cycle returns the word it overwrites
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        o_rdata <= mem[i_addr];
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The first edge is skipped because the caller's enable is still unreset there.
  a_addr_range :
  assert property (@(posedge i_clk) 1'b1 ##1 i_en |-> 32'(i_addr) < DEPTH);
`endif

endmodule
