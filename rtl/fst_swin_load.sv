// Search-window loader: reads the two luma planes line by line into the window banks.
// Each line is read in 64-byte requests up to the pitch, plane A and then plane B, and a line
// is only requested once its ring position has left the current window. Responses come back
// in order on one ID, so a second set of counters walks the same sequence to place each beat.
module fst_swin_load
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned MAX_HEIGHT = 2160,
    localparam int unsigned LINE_MAX = (MAX_WIDTH / 2 + LINE_BYTES - 1) / LINE_BYTES * LINE_BYTES,
    localparam int unsigned PAIRS_PER_LINE = LINE_MAX / 32,
    localparam int unsigned LINES_PER_BANK = WIN_LINES / 8,
    localparam int unsigned RAM_DEPTH = LINES_PER_BANK * PAIRS_PER_LINE,
    localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH),
    localparam int unsigned LINE_CNT_W = $clog2(MAX_HEIGHT / 2 + 2 * WIN_LINES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pair setup and ring room
    input logic                  i_start,
    input logic [AXI_ADDR_W-1:0] i_a_plane,
    input logic [AXI_ADDR_W-1:0] i_b_plane,
    input logic [    SIZE_W-1:0] i_pitch,
    input logic [    SIZE_W-1:0] i_height2,
    input logic [LINE_CNT_W-1:0] i_limit,

    // Memory client, ID 6
    output logic         o_req_valid,
    input  logic         i_req_ready,
    output fst_rd_req_t  o_req,
    input  logic         i_resp_valid,
    input  fst_rd_resp_t i_resp,

    // Bank writes, one 32-byte beat per cycle
    output logic                                        o_wr_valid,
    output fst_plane_e                                  o_wr_plane,
    output logic       [           2:0]                 o_wr_bank,
    output logic       [           7:0][RAM_ADDR_W-1:0] o_wr_addr,
    output logic       [AXI_DATA_W-1:0]                 o_wr_data,
    output logic       [LINE_CNT_W-1:0]                 o_wr_line,

    output logic [LINE_CNT_W-1:0] o_loaded,
    output logic                  o_err,
    output logic                  o_idle
);

  localparam logic [AXI_ID_W-1:0] ID_SWIN = 3'd6;
  localparam int unsigned READS_MAX = LINE_MAX / LINE_BYTES;
  localparam int unsigned READ_W = (READS_MAX > 1) ? $clog2(READS_MAX) : 1;
  localparam int unsigned CHUNK_W = $clog2(PAIRS_PER_LINE);
  localparam int unsigned INFLIGHT_W = $clog2(CAP_SWIN + 1);

  function automatic logic [RAM_ADDR_W-1:0] slot_base(input logic [2:0] slot);
    return RAM_ADDR_W'(slot) * RAM_ADDR_W'(PAIRS_PER_LINE);
  endfunction

  // Pair constants
  logic [LINE_CNT_W-1:0] line_last_r;
  logic [READ_W-1:0] read_last_r;
  logic [CHUNK_W-1:0] chunk_last_r;
  logic [AXI_ADDR_W-1:0] pitch_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      line_last_r <= LINE_CNT_W'(i_height2 - 1'b1);
      read_last_r <= READ_W'((i_pitch >> 6) - 1'b1);
      chunk_last_r <= CHUNK_W'((i_pitch >> 5) - 1'b1);
      pitch_r <= AXI_ADDR_W'(i_pitch);
    end
  end

  // Request sequence
  logic active_r;
  logic [LINE_CNT_W-1:0] line_r;
  fst_plane_e plane_r;
  logic [READ_W-1:0] read_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [AXI_ADDR_W-1:0] a_line_r;
  logic [AXI_ADDR_W-1:0] b_line_r;
  logic [INFLIGHT_W-1:0] inflight_r;
  logic slot_free;
  logic load;
  logic read_done;

  assign slot_free = !o_req_valid || i_req_ready;
  assign load = slot_free && active_r && (line_r < i_limit) && (inflight_r < INFLIGHT_W'(CAP_SWIN));
  assign read_done = i_resp_valid && i_resp.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_req_valid <= 1'b0;
      active_r <= 1'b0;
      line_r <= '0;
      plane_r <= PLANE_A;
      read_r <= '0;
    end else begin
      if (slot_free) begin
        o_req_valid <= load;
      end
      if (i_start) begin
        active_r <= 1'b1;
        line_r   <= '0;
        plane_r  <= PLANE_A;
        read_r   <= '0;
      end else if (load) begin
        if (read_r != read_last_r) begin
          read_r <= read_r + 1'b1;
        end else begin
          read_r <= '0;
          if (plane_r == PLANE_A) begin
            plane_r <= PLANE_B;
          end else begin
            plane_r <= PLANE_A;
            line_r  <= line_r + 1'b1;
            if (line_r == line_last_r) begin
              active_r <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      addr_r   <= i_a_plane;
      a_line_r <= i_a_plane;
      b_line_r <= i_b_plane;
    end else if (load) begin
      if (read_r != read_last_r) begin
        addr_r <= addr_r + AXI_ADDR_W'(LINE_BYTES);
      end else if (plane_r == PLANE_A) begin
        addr_r <= b_line_r;
      end else begin
        addr_r   <= a_line_r + pitch_r;
        a_line_r <= a_line_r + pitch_r;
        b_line_r <= b_line_r + pitch_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      o_req.addr <= addr_r;
      o_req.id   <= ID_SWIN;
    end
  end

  // Reads requested and not yet returned, including the one waiting in o_req
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(load) - INFLIGHT_W'(read_done);
    end
  end

  // Response sequence
  logic [LINE_CNT_W-1:0] resp_line_r;
  fst_plane_e resp_plane_r;
  logic [CHUNK_W-1:0] resp_chunk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_line_r  <= '0;
      resp_plane_r <= PLANE_A;
      resp_chunk_r <= '0;
    end else if (i_start) begin
      resp_line_r  <= '0;
      resp_plane_r <= PLANE_A;
      resp_chunk_r <= '0;
    end else if (i_resp_valid) begin
      if (resp_chunk_r != chunk_last_r) begin
        resp_chunk_r <= resp_chunk_r + 1'b1;
      end else begin
        resp_chunk_r <= '0;
        if (resp_plane_r == PLANE_A) begin
          resp_plane_r <= PLANE_B;
        end else begin
          resp_plane_r <= PLANE_A;
          resp_line_r  <= resp_line_r + 1'b1;
        end
      end
    end
  end

  // A line counts as loaded in the cycle its last beat is registered here, one cycle before
  // the bank write. The window takes another cycle to raise o_row_ready and a read takes two
  // more to reach the banks, so the write always lands first.
  assign o_loaded = resp_line_r;

  // Bank write register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_valid <= 1'b0;
      o_err <= 1'b0;
    end else begin
      o_wr_valid <= i_resp_valid;
      o_err <= i_resp_valid && i_resp.err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_resp_valid) begin
      o_wr_plane <= resp_plane_r;
      o_wr_bank  <= resp_line_r[2:0];
      o_wr_data  <= i_resp.err ? '0 : i_resp.data;
      o_wr_line  <= resp_line_r;
    end
  end

  // One address copy per bank, so that each drives only its own RAMs
  for (genvar b = 0; b < 8; b++) begin : g_wr_addr
    always_ff @(posedge i_clk) begin
      if (i_resp_valid && (resp_line_r[2:0] == 3'(b))) begin
        o_wr_addr[b] <= slot_base(resp_line_r[5:3]) + RAM_ADDR_W'(resp_chunk_r);
      end
    end
  end

  assign o_idle = !active_r && !o_req_valid && (inflight_r == '0);

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_inflight_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r) <= CAP_SWIN);
  a_resp_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resp_valid |-> inflight_r != '0 && !(o_req_valid && inflight_r == INFLIGHT_W'(1))
      && i_resp.id == ID_SWIN);
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resp_valid |-> i_resp.last == resp_chunk_r[0]);
  a_line_in_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> line_r <= line_last_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_pitch_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_pitch != '0 && i_pitch[5:0] == '0 && 32'(i_pitch) <= LINE_MAX);
`endif

endmodule
