// Output FIFO and AXI4-Stream video port.
// Beats wait in a RAM-backed FIFO and leave through a register slice, so the stream outputs
// come straight from flops and hold still while the sink stalls. The FIFO level below half
// full raises the tile cache's bus priority.
module fst_out
  import fst_pkg::*;
#(
    parameter int unsigned DEPTH = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beats from the interpolator
    input  logic          i_beat_valid,
    output logic          o_beat_ready,
    input  fst_out_beat_t i_beat,

    // AXI4-Stream
    output logic                   o_vid_tvalid,
    input  logic                   i_vid_tready,
    output logic [AXIS_DATA_W-1:0] o_vid_tdata,
    output logic                   o_vid_tuser,
    output logic                   o_vid_tlast,

    output logic o_below_half
);

  localparam int unsigned BEAT_W = $bits(fst_out_beat_t);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PAD_W = AXIS_DATA_W - PIX_W * PIX_PER_BEAT;

  typedef struct packed {
    logic eof;
    logic tuser;
    logic tlast;
    logic [AXIS_DATA_W-1:0] tdata;
  } stream_t;

  // FIFO
  logic fifo_full;
  logic fifo_empty;
  logic fifo_valid;
  logic fifo_pop;
  logic [LEVEL_W-1:0] fifo_level;
  fst_out_beat_t fifo_beat;
  logic slice_ready;

  // Hold ready low in reset
  logic active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_beat_ready = active_r && !fifo_full;

  fst_fifo #(
      .WIDTH      (BEAT_W),
      .DEPTH      (DEPTH),
      .RAM_STORAGE(1'b1)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_beat_valid && o_beat_ready),
      .i_wdata(i_beat),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_rdata(fifo_beat),
      .o_empty(fifo_empty),
      .o_valid(fifo_valid),
      .o_level(fifo_level)
  );

  assign fifo_pop = fifo_valid && slice_ready;

  // Stream register slice
  stream_t slice_in;
  stream_t slice_out;

  always_comb begin
    slice_in.eof   = fifo_beat.eof;
    slice_in.tuser = fifo_beat.sof;
    slice_in.tlast = fifo_beat.eol;
    slice_in.tdata = {{PAD_W{1'b0}}, fifo_beat.pix};
  end

  fst_axi_slice #(
      .WIDTH($bits(stream_t))
  ) u_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid),
      .o_ready(slice_ready),
      .i_data (slice_in),
      .o_valid(o_vid_tvalid),
      .i_ready(i_vid_tready),
      .o_data (slice_out)
  );

  assign o_vid_tdata = slice_out.tdata;
  assign o_vid_tuser = slice_out.tuser;
  assign o_vid_tlast = slice_out.tlast;

  // Bus priority hint
  logic below_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      below_half_r <= 1'b1;
    end else begin
      below_half_r <= 32'(fifo_level) < DEPTH / 2;
    end
  end

  assign o_below_half = below_half_r;

`ifndef SYNTHESIS
  // Frame shape reference, taken from the first line of each frame
  logic vid_fire;
  logic in_frame_r;
  logic first_line_r;
  logic [31:0] line_count_r;
  logic [31:0] line_length_r;

  assign vid_fire = o_vid_tvalid && i_vid_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r    <= 1'b0;
      first_line_r  <= 1'b1;
      line_count_r  <= '0;
      line_length_r <= '0;
    end else if (vid_fire) begin
      in_frame_r <= !slice_out.eof;
      if (slice_out.eof) begin
        first_line_r <= 1'b1;
      end else if (o_vid_tlast) begin
        first_line_r <= 1'b0;
      end
      if (o_vid_tlast) begin
        line_count_r <= '0;
        if (first_line_r) begin
          line_length_r <= line_count_r + 1'b1;
        end
      end else begin
        line_count_r <= line_count_r + 1'b1;
      end
    end
  end

  a_vid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vid_tvalid && !i_vid_tready |=> o_vid_tvalid && $stable(
      o_vid_tdata
  ) && $stable(
      o_vid_tuser
  ) && $stable(
      o_vid_tlast
  ));
  a_vid_pad_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vid_tvalid |-> o_vid_tdata[AXIS_DATA_W-1:PIX_W*PIX_PER_BEAT] == '0);
  a_sof_opens_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vid_fire |-> o_vid_tuser == !in_frame_r);
  a_eof_on_eol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vid_fire && slice_out.eof |-> o_vid_tlast);
  a_line_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vid_fire && o_vid_tlast && !first_line_r |-> line_count_r + 1'b1 == line_length_r);
  a_line_not_long :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vid_fire && !o_vid_tlast && !first_line_r |-> line_count_r + 1'b1 < line_length_r);
  a_beat_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat
  ));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && o_beat_ready |-> !fifo_full);
  a_pop_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_pop |-> !fifo_empty);
`endif

endmodule
