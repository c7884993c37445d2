// Descriptor post checks and queue of the register block.
// A post is checked against the descriptor registers, the frame settings and the queue
// level at the start of its cycle. An accepted post pushes the descriptor with every frame
// setting and the next sequence number, and a rejected one returns each cause it met.
module fst_regs_desc
  import fst_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned MAX_HEIGHT = 2160,
    localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Post
    input  logic                            i_post,
    input  logic           [AXI_ADDR_W-1:0] i_base,
    input  logic           [  STRIDE_W-1:0] i_stride,
    input  logic           [     PTS_W-1:0] i_pts,
    input  fst_frame_cfg_t                  i_cfg,
    output logic           [           3:0] o_post_err,
    output logic                            o_push,

    // Queue
    output logic                    o_desc_valid,
    output fst_desc_t               o_desc,
    input  logic                    i_desc_pop,
    input  logic                    i_retire,
    output logic      [LEVEL_W-1:0] o_level,
    output logic      [  SEQ_W-1:0] o_next_seq,
    output logic      [        7:0] o_unretired
);

  logic queue_full;
  logic base_misaligned;
  logic stride_misaligned;
  logic undersized;
  logic width_bad;
  logic height_bad;
  logic [SEQ_W-1:0] next_seq_r;
  logic [7:0] unretired_r;
  fst_desc_t push_desc;

  // Checks
  assign base_misaligned = |i_base[5:0];
  assign stride_misaligned = |i_stride[5:0];
  assign undersized = i_stride < STRIDE_W'({i_cfg.width, 2'b00});
  assign width_bad = (|i_cfg.width[3:0]) || (32'(i_cfg.width) < MIN_WIDTH) ||
      (32'(i_cfg.width) > MAX_WIDTH);
  assign height_bad = (|i_cfg.height[1:0]) || (32'(i_cfg.height) < MIN_HEIGHT) ||
      (32'(i_cfg.height) > MAX_HEIGHT);

  always_comb begin
    o_post_err = '0;
    o_post_err[ERR_QUEUE_FULL] = queue_full;
    o_post_err[ERR_MISALIGNED] = base_misaligned || stride_misaligned;
    o_post_err[ERR_UNDERSIZED] = undersized;
    o_post_err[ERR_BAD_SIZE] = width_bad || height_bad;
  end

  assign o_push = i_post && !(|o_post_err);

  // Queue
  always_comb begin
    push_desc.base = i_base;
    push_desc.stride = i_stride;
    push_desc.pts = i_pts;
    push_desc.seq = next_seq_r;
    push_desc.cfg = i_cfg;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The level and valid outputs cover emptiness
  fst_fifo #(
      .WIDTH($bits(fst_desc_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (o_push),
      .i_wdata(push_desc),
      .o_full (queue_full),
      .i_pop  (i_desc_pop),
      .o_rdata(o_desc),
      .o_empty(),
      .o_valid(o_desc_valid),
      .o_level(o_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Sequence numbers and unretired descriptors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r  <= '0;
      unretired_r <= '0;
    end else begin
      if (o_push) begin
        next_seq_r <= next_seq_r + 1'b1;
      end
      if (o_push && !i_retire) begin
        unretired_r <= unretired_r + 1'b1;
      end else if (i_retire && !o_push) begin
        unretired_r <= unretired_r - 1'b1;
      end
    end
  end

  assign o_next_seq  = next_seq_r;
  assign o_unretired = unretired_r;

`ifndef SYNTHESIS
  a_queue_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_level) <= QUEUE_DEPTH);
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop |-> o_desc_valid);
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> !queue_full);
  a_seq_follows_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |=> next_seq_r == $past(
      next_seq_r
  ) + 1'b1);
  a_retire_unretired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_retire |-> unretired_r != '0 || o_push);
`endif

endmodule
