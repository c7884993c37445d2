// Raw vector rows of one field, one RAM per row slot, so three rows of a column read at once
module fst_vpp_ring
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH = 3840,
    parameter  int unsigned RING_ROWS = 8,
    localparam int unsigned RING_W    = $clog2(RING_ROWS),
    localparam int unsigned READS     = 3
) (
    input logic i_clk,

    // Raw vector in
    input logic                      i_we,
    input logic         [RING_W-1:0] i_wslot,
    input logic         [BCOL_W-1:0] i_wcol,
    input fst_raw_vec_t              i_wdata,

    // One column from up to three slots
    input  logic                                  i_re,
    input  logic         [BCOL_W-1:0]             i_rcol,
    input  logic         [ READS-1:0][RING_W-1:0] i_rslot,
    output fst_raw_vec_t [ READS-1:0]             o_rdata
);

  localparam int unsigned MAX_COLS = MAX_WIDTH / BLOCK_SIZE;
  localparam int unsigned COL_AW = $clog2(MAX_COLS);

  fst_raw_vec_t [RING_ROWS-1:0] bank_rdata;
  logic [READS-1:0][RING_W-1:0] rslot_r;

  for (genvar k = 0; k < RING_ROWS; k++) begin : g_bank
    logic write;
    logic read;

    assign write = i_we && (i_wslot == RING_W'(k));
    assign read = i_re && ((i_rslot[0] == RING_W'(k)) || (i_rslot[1] == RING_W'(k))
        || (i_rslot[2] == RING_W'(k)));

    fst_ram_1r1w #(
        .WIDTH($bits(fst_raw_vec_t)),
        .DEPTH(MAX_COLS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (write),
        .i_waddr(COL_AW'(i_wcol)),
        .i_wdata(i_wdata),
        .i_re   (read),
        .i_raddr(COL_AW'(i_rcol)),
        .o_rdata(bank_rdata[k])
    );
  end

  // Slot select, one cycle behind the read
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rslot_r <= i_rslot;
    end
  end

  always_comb begin
    for (int p = 0; p < READS; p++) begin
      o_rdata[p] = bank_rdata[rslot_r[p]];
    end
  end

`ifndef SYNTHESIS
  // A row is written only into a slot that is not being read
  a_write_read_apart :
  assert property (@(posedge i_clk) 1'b1 ##1 i_we && i_re |->
      i_wslot != i_rslot[0] && i_wslot != i_rslot[1] && i_wslot != i_rslot[2]);
  a_col_range :
  assert property (@(posedge i_clk) 1'b1 ##1 i_we |-> 32'(i_wcol) < MAX_COLS);
`endif

endmodule
