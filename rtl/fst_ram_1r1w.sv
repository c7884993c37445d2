// Two-port RAM wrapper, one write port and one read port.
// Behavioural array by default. With FST_RAM_MACROS defined, an array over 4,096 bits is
// built from a grid of ASAP7 fakeregfile macros, choosing the macro size with the least
// total footprint, and the registered row number picks the read data of the grid row.
module fst_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Macro sizes: depth, width, and footprint with the 2 um placement halo in 0.001 um2
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{32, 64, 128};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{46, 64, 64};
  localparam longint unsigned KIND_AREA[NUM_KINDS] = '{209664, 395520, 464736};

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

    logic [MACRO_AW-1:0] macro_waddr;
    logic [MACRO_AW-1:0] macro_raddr;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_r;
    logic [COLS*MACRO_WIDTH-1:0] wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata;

    assign macro_waddr = MACRO_AW'(i_waddr);
    assign macro_raddr = MACRO_AW'(i_raddr);
    assign wdata = (COLS * MACRO_WIDTH)'(i_wdata);
    if (ROWS > 1) begin : g_rows
      assign wrow = ROW_W'(i_waddr >> MACRO_AW);
      assign rrow = ROW_W'(i_raddr >> MACRO_AW);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write;
      logic read;
      assign write = i_we && (wrow == ROW_W'(r));
      assign read  = i_re && (rrow == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;
        assign din = wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = dout;
        case (KIND)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (i_clk),
                .wen_in   (write),
                .waddr_in (macro_waddr),
                .wdata_in (din),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read),
                .raddr_in (macro_raddr),
                .rdata_out(dout)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (write),
                .waddr_in (macro_waddr),
                .wdata_in (din),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read),
                .raddr_in (macro_raddr),
                .rdata_out(dout)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (write),
                .waddr_in (macro_waddr),
                .wdata_in (din),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read),
                .raddr_in (macro_raddr),
                .rdata_out(dout)
            );
          end
        endcase
      end
    end

    assign o_rdata = WIDTH'(rdata[rrow_r]);
  end else begin : g_array
    // A read of the address written in the same cycle returns the old word
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end

`ifndef SYNTHESIS
  // The first edge is skipped because the caller's enables are still unreset there.
  a_waddr_range :
  assert property (@(posedge i_clk) 1'b1 ##1 i_we |-> 32'(i_waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge i_clk) 1'b1 ##1 i_re |-> 32'(i_raddr) < DEPTH);
`endif

endmodule
