// Synchronous first-word fall-through FIFO.
// Storage is flops by default. With RAM_STORAGE set the entries live in fst_ram_1r1w, which
// is read every cycle at the next head pointer, and a word pushed into the slot being read
// is bypassed around the RAM for one cycle.
module fst_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter bit RAM_STORAGE = 1'b0,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic               o_valid,
    output logic [LEVEL_W-1:0] o_level
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic push_ok;
  logic pop_ok;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;

  assign push_ok = i_push && !o_full;
  assign pop_ok  = i_pop && !o_empty;

  // Pointers and level
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    level_nxt  = level_r;
    if (push_ok) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop_ok) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push_ok && !pop_ok) begin
      level_nxt = level_r + 1'b1;
    end else if (pop_ok && !push_ok) begin
      level_nxt = level_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      level_r  <= level_nxt;
    end
  end

  assign o_level = level_r;
  assign o_full  = (level_r == LEVEL_W'(DEPTH));
  assign o_empty = (level_r == '0);
  assign o_valid = !o_empty;

  // Storage
  if (RAM_STORAGE) begin : g_ram
    logic [WIDTH-1:0] ram_rdata;
    logic [WIDTH-1:0] bypass_data_r;
    logic bypass_r;

    fst_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (push_ok),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_wdata),
        .i_re   (1'b1),
        .i_raddr(rd_ptr_nxt),
        .o_rdata(ram_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bypass_r <= 1'b0;
      end else begin
        bypass_r <= push_ok && (wr_ptr_r == rd_ptr_nxt);
      end
    end

    always_ff @(posedge i_clk) begin
      if (push_ok) begin
        bypass_data_r <= i_wdata;
      end
    end

    assign o_rdata = bypass_r ? bypass_data_r : ram_rdata;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (push_ok) begin
        mem_r[wr_ptr_r] <= i_wdata;
      end
    end

    assign o_rdata = mem_r[rd_ptr_r];
  end

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_push);
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !i_pop);
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(level_r) <= DEPTH);
`endif

endmodule
