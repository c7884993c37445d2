// Ingest reader: requests the even rows of the new frame and the previous luma plane, and
// turns the returned beats into plane bytes and previous-plane beats in two FIFOs. Every
// request first reserves its two FIFO entries, because the master has no read-data
// backpressure. The previous stream starts with the previous frame's histogram line.
module fst_decim_reader
  import fst_pkg::*;
#(
    localparam int unsigned PLANE_DEPTH = 2 * CAP_INGEST,
    localparam int unsigned PREV_DEPTH  = 2 * CAP_PREV
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame setup, held for the whole frame
    input logic                  i_start,
    input logic [AXI_ADDR_W-1:0] i_base,
    input logic [  STRIDE_W-1:0] i_stride,
    input logic [AXI_ADDR_W-1:0] i_prev_base,
    input logic                  i_prev_en,
    input logic [    SIZE_W-5:0] i_read_last,
    input logic [    SIZE_W-2:0] i_row_last,
    input logic [    SIZE_W-1:0] i_plane_pitch,
    input logic [    SIZE_W-8:0] i_line_last,
    input logic [    SIZE_W-6:0] i_prev_beats,

    // read clients
    output logic         o_new_req_valid,
    input  logic         i_new_req_ready,
    output fst_rd_req_t  o_new_req,
    input  logic         i_new_resp_valid,
    input  fst_rd_resp_t i_new_resp,
    output logic         o_prev_req_valid,
    input  logic         i_prev_req_ready,
    output fst_rd_req_t  o_prev_req,
    input  logic         i_prev_resp_valid,
    input  fst_rd_resp_t i_prev_resp,

    // plane bytes and previous-plane beats
    output logic                        o_plane_valid,
    output logic [          31:0]       o_plane_data,
    input  logic                        i_plane_pop,
    output logic                        o_prev_valid,
    output logic [AXI_DATA_W-1:0]       o_prev_data,
    input  logic                        i_prev_pop,
    output logic [ HIST_BINS-1:0][31:0] o_hist_prev,
    output logic                        o_read_err,
    output logic                        o_idle
);

  localparam logic [AXI_ID_W-1:0] ID_NEW = 3'd4;
  localparam logic [AXI_ID_W-1:0] ID_PREV = 3'd5;
  localparam logic [AXI_ADDR_W-1:0] HIST_OFS = WS_FREC_OFS + AXI_ADDR_W'(LINE_BYTES);
  localparam int unsigned PLANE_RES_W = $clog2(PLANE_DEPTH + 1);
  localparam int unsigned PREV_RES_W = $clog2(PREV_DEPTH + 1);

  // New-frame requests
  logic new_active_r;
  logic [SIZE_W-5:0] new_read_r;
  logic [SIZE_W-2:0] new_row_r;
  logic [AXI_ADDR_W-1:0] new_addr_r;
  logic [AXI_ADDR_W-1:0] new_next_row_r;
  logic [PLANE_RES_W-1:0] plane_res_r;
  logic new_load;
  logic new_slot_free;

  assign new_slot_free = !o_new_req_valid || i_new_req_ready;
  assign new_load = new_slot_free && new_active_r && (plane_res_r <= PLANE_RES_W'(PLANE_DEPTH - 2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_new_req_valid <= 1'b0;
      new_active_r <= 1'b0;
      new_read_r <= '0;
      new_row_r <= '0;
    end else begin
      if (new_slot_free) begin
        o_new_req_valid <= new_load;
      end
      if (i_start) begin
        new_active_r <= 1'b1;
        new_read_r <= '0;
        new_row_r <= '0;
      end else if (new_load) begin
        if (new_read_r == i_read_last) begin
          new_read_r <= '0;
          new_row_r  <= new_row_r + 1'b1;
          if (new_row_r == i_row_last) begin
            new_active_r <= 1'b0;
          end
        end else begin
          new_read_r <= new_read_r + 1'b1;
        end
      end
    end
  end

  // Row y = 2v starts 2 strides after row 2v - 2
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      new_addr_r <= i_base;
      new_next_row_r <= i_base + {7'd0, i_stride, 1'b0};
    end else if (new_load) begin
      if (new_read_r == i_read_last) begin
        new_addr_r <= new_next_row_r;
        new_next_row_r <= new_next_row_r + {7'd0, i_stride, 1'b0};
      end else begin
        new_addr_r <= new_addr_r + AXI_ADDR_W'(LINE_BYTES);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_load) begin
      o_new_req.addr <= new_addr_r;
      o_new_req.id   <= ID_NEW;
    end
  end

  // New-frame beats to plane bytes
  logic luma_valid;
  logic [31:0] luma_data;
  logic [AXI_DATA_W-1:0] new_pixels;
  logic plane_full;
  logic plane_empty;
  logic [$clog2(PLANE_DEPTH+1)-1:0] plane_level;

  assign new_pixels = i_new_resp.err ? '0 : i_new_resp.data;

  fst_decim_luma u_luma (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_new_resp_valid),
      .i_data (new_pixels),
      .o_valid(luma_valid),
      .o_luma (luma_data)
  );

  fst_fifo #(
      .WIDTH(32),
      .DEPTH(PLANE_DEPTH),
      .RAM_STORAGE(1'b1)
  ) u_plane_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (luma_valid),
      .i_wdata(luma_data),
      .o_full (plane_full),
      .i_pop  (i_plane_pop),
      .o_rdata(o_plane_data),
      .o_empty(plane_empty),
      .o_valid(o_plane_valid),
      .o_level(plane_level)
  );

  // Entries reserved for requests not yet popped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plane_res_r <= '0;
    end else begin
      plane_res_r <= plane_res_r + (new_load ? PLANE_RES_W'(2) : '0)
          - (i_plane_pop ? PLANE_RES_W'(1) : '0);
    end
  end

  // Previous-plane requests
  logic prev_active_r;
  logic prev_hist_r;
  logic [SIZE_W-8:0] prev_line_r;
  logic [SIZE_W-2:0] prev_row_r;
  logic [AXI_ADDR_W-1:0] prev_addr_r;
  logic [AXI_ADDR_W-1:0] prev_next_row_r;
  logic [AXI_ADDR_W-1:0] prev_hist_addr_r;
  logic [PREV_RES_W-1:0] prev_res_r;
  logic prev_load;
  logic prev_slot_free;

  assign prev_slot_free = !o_prev_req_valid || i_prev_req_ready;
  assign prev_load = prev_slot_free && prev_active_r && (prev_res_r <= PREV_RES_W'(PREV_DEPTH - 2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_prev_req_valid <= 1'b0;
      prev_active_r <= 1'b0;
      prev_hist_r <= 1'b0;
      prev_line_r <= '0;
      prev_row_r <= '0;
    end else begin
      if (prev_slot_free) begin
        o_prev_req_valid <= prev_load;
      end
      if (i_start) begin
        prev_active_r <= i_prev_en;
        prev_hist_r <= i_prev_en;
        prev_line_r <= '0;
        prev_row_r <= '0;
      end else if (prev_load) begin
        if (prev_hist_r) begin
          prev_hist_r <= 1'b0;
        end else if (prev_line_r == i_line_last) begin
          prev_line_r <= '0;
          prev_row_r  <= prev_row_r + 1'b1;
          if (prev_row_r == i_row_last) begin
            prev_active_r <= 1'b0;
          end
        end else begin
          prev_line_r <= prev_line_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      prev_addr_r <= i_prev_base + AXI_ADDR_W'(WS_LUMA_OFS);
      prev_next_row_r <= i_prev_base + {20'd0, i_plane_pitch};
      prev_hist_addr_r <= i_prev_base + HIST_OFS;
    end else if (prev_load && !prev_hist_r) begin
      if (prev_line_r == i_line_last) begin
        prev_addr_r <= prev_next_row_r;
        prev_next_row_r <= prev_next_row_r + {20'd0, i_plane_pitch};
      end else begin
        prev_addr_r <= prev_addr_r + AXI_ADDR_W'(LINE_BYTES);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prev_load) begin
      o_prev_req.addr <= prev_hist_r ? prev_hist_addr_r : prev_addr_r;
      o_prev_req.id   <= ID_PREV;
    end
  end

  // Previous-plane beats: histogram first, then plane beats, where a row's last read may
  // end in a beat wholly past width/2 that nobody uses.
  logic [1:0] hist_beats_r;
  logic [SIZE_W-6:0] prev_beat_r;
  logic hist_beat;
  logic prev_push;
  logic prev_drop;
  logic prev_full;
  logic prev_empty;
  logic [$clog2(PREV_DEPTH+1)-1:0] prev_level;
  logic [AXI_DATA_W-1:0] prev_beat_data;

  assign prev_beat_data = i_prev_resp.err ? '0 : i_prev_resp.data;
  assign hist_beat = i_prev_resp_valid && !hist_beats_r[1];
  assign prev_push = i_prev_resp_valid && hist_beats_r[1] && (prev_beat_r < i_prev_beats);
  assign prev_drop = i_prev_resp_valid && hist_beats_r[1] && (prev_beat_r >= i_prev_beats);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_beats_r <= 2'd2;
      prev_beat_r  <= '0;
    end else if (i_start) begin
      hist_beats_r <= i_prev_en ? 2'd0 : 2'd2;
      prev_beat_r  <= '0;
    end else if (i_prev_resp_valid) begin
      if (hist_beat) begin
        hist_beats_r <= hist_beats_r + 1'b1;
      end else if (prev_beat_r == {1'b0, i_line_last, 1'b1}) begin
        prev_beat_r <= '0;
      end else begin
        prev_beat_r <= prev_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_hist_prev <= '0;
    end else if (hist_beat) begin
      for (int b = 0; b < HIST_BINS / 2; b++) begin
        o_hist_prev[HIST_BINS/2*hist_beats_r[0]+b] <= prev_beat_data[32*b+:32];
      end
    end
  end

  fst_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(PREV_DEPTH),
      .RAM_STORAGE(1'b1)
  ) u_prev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (prev_push),
      .i_wdata(prev_beat_data),
      .o_full (prev_full),
      .i_pop  (i_prev_pop),
      .o_rdata(o_prev_data),
      .o_empty(prev_empty),
      .o_valid(o_prev_valid),
      .o_level(prev_level)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_res_r <= '0;
    end else begin
      prev_res_r <= prev_res_r + (prev_load ? PREV_RES_W'(2) : '0) - PREV_RES_W'(i_prev_pop)
          - PREV_RES_W'(hist_beat || prev_drop);
    end
  end

  // Errors and outstanding reads
  logic [$clog2(CAP_INGEST+1)-1:0] new_out_r;
  logic [$clog2(CAP_PREV+1)-1:0] prev_out_r;
  logic new_issue;
  logic prev_issue;
  logic new_last;
  logic prev_last;

  assign new_issue  = o_new_req_valid && i_new_req_ready;
  assign prev_issue = o_prev_req_valid && i_prev_req_ready;
  assign new_last   = i_new_resp_valid && i_new_resp.last;
  assign prev_last  = i_prev_resp_valid && i_prev_resp.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_out_r  <= '0;
      prev_out_r <= '0;
      o_read_err <= 1'b0;
    end else begin
      new_out_r  <= new_out_r + $bits(new_out_r)'(new_issue) - $bits(new_out_r)'(new_last);
      prev_out_r <= prev_out_r + $bits(prev_out_r)'(prev_issue) - $bits(prev_out_r)'(prev_last);
      o_read_err <= (i_new_resp_valid && i_new_resp.err) || (i_prev_resp_valid && i_prev_resp.err);
    end
  end

  assign o_idle = !new_active_r && !prev_active_r && !o_new_req_valid && !o_prev_req_valid
      && (new_out_r == '0) && (prev_out_r == '0);

`ifndef SYNTHESIS
  a_new_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_new_req_valid && !i_new_req_ready |=> o_new_req_valid && $stable(
      o_new_req
  ));
  a_prev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prev_req_valid && !i_prev_req_ready |=> o_prev_req_valid && $stable(
      o_prev_req
  ));
  a_new_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(new_out_r) <= CAP_INGEST);
  a_prev_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(prev_out_r) <= CAP_PREV);
  a_new_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_new_resp_valid |-> new_out_r != '0 && i_new_resp.id == ID_NEW);
  a_prev_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prev_resp_valid |-> prev_out_r != '0 && i_prev_resp.id == ID_PREV);
  a_plane_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(plane_res_r) <= PLANE_DEPTH && !(luma_valid && plane_full));
  a_prev_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(prev_res_r) <= PREV_DEPTH && !(prev_push && prev_full));
  a_plane_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_plane_pop |-> !plane_empty);
  a_prev_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prev_pop |-> !prev_empty);
  a_reserve_covers_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) plane_level <= plane_res_r);
  a_reserve_covers_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prev_level <= prev_res_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
`endif

endmodule
