// Search-window buffer: a ring of 64 half-resolution lines of both luma planes of a pair.
// Line v lives in bank v mod 8, and each bank is split into even and odd 16-byte words, so a
// read of any 8 consecutive lines touches every bank once and gets 32 contiguous bytes from
// it. While the estimator searches one block row, the loader fills the lines of the next row
// into the ring positions that have just left the window.
module fst_swin
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 3840,
    parameter int unsigned MAX_HEIGHT = 2160
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Pair and block rows
    input  logic                       i_start,
    input  fst_swin_ctx_t              i_ctx,
    input  logic          [BROW_W-1:0] i_row,
    output logic                       o_row_ready,
    input  logic                       i_row_release,

    // Window reads
    input  logic           i_rd_valid,
    input  fst_swin_req_t  i_rd_req,
    output logic           o_rd_valid,
    output fst_swin_data_t o_rd_data,

    // Memory client, ID 6
    output logic         o_req_valid,
    input  logic         i_req_ready,
    output fst_rd_req_t  o_req,
    input  logic         i_resp_valid,
    input  fst_rd_resp_t i_resp,

    output logic o_err,
    output logic o_busy
);

  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned LINES_PER_BANK = WIN_LINES / NUM_BANKS;
  localparam int unsigned WORD_W = 128;
  localparam int unsigned LINE_MAX = (MAX_WIDTH / 2 + LINE_BYTES - 1) / LINE_BYTES * LINE_BYTES;
  localparam int unsigned PAIRS_PER_LINE = LINE_MAX / 32;
  localparam int unsigned RAM_DEPTH = LINES_PER_BANK * PAIRS_PER_LINE;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned LINE_CNT_W = $clog2(MAX_HEIGHT / 2 + 2 * WIN_LINES);

  typedef logic [LINE_CNT_W-1:0] line_t;

  // Pair size
  logic [SIZE_W-1:0] width2_r;
  logic [SIZE_W-1:0] height2_r;
  line_t height_lines;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      width2_r  <= i_ctx.width2;
      height2_r <= i_ctx.height2;
    end
  end

  assign height_lines = line_t'(height2_r);

  // Block row in search
  logic busy_r;
  logic [BROW_W-1:0] row_r;
  logic [BROW_W-1:0] row_last_r;
  line_t need_r;
  line_t limit_r;
  line_t row_line_nxt;
  line_t need_nxt;
  line_t limit_nxt;
  logic last_release;

  // The window of row r needs lines up to 8r + 31 and may overwrite lines below 8r - 24
  assign row_line_nxt = line_t'({row_r + 1'b1, 3'b000});
  assign need_nxt = line_t'(row_line_nxt + line_t'(WIN_BELOW + 1));
  assign limit_nxt = (row_line_nxt >= line_t'(WIN_ABOVE))
      ? line_t'(row_line_nxt + line_t'(WIN_LINES - WIN_ABOVE)) : line_t'(WIN_LINES);
  assign last_release = i_row_release && (row_r == row_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      row_r <= '0;
      row_last_r <= '0;
      need_r <= '0;
      limit_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      row_r <= '0;
      row_last_r <= BROW_W'((i_ctx.height2 - 1'b1) >> 3);
      need_r <= (i_ctx.height2 < SIZE_W'(WIN_BELOW + 1)) ? line_t'(i_ctx.height2)
          : line_t'(WIN_BELOW + 1);
      limit_r <= (i_ctx.height2 < SIZE_W'(WIN_LINES)) ? line_t'(i_ctx.height2) : line_t'(WIN_LINES);
    end else if (i_row_release) begin
      busy_r  <= !last_release;
      row_r   <= row_r + 1'b1;
      need_r  <= (need_nxt < height_lines) ? need_nxt : height_lines;
      limit_r <= (limit_nxt < height_lines) ? limit_nxt : height_lines;
    end
  end

  // Row ready, held until the release and cleared in the cycle after it
  line_t loaded;
  logic  ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= busy_r && !i_start && !i_row_release && (loaded >= need_r);
    end
  end

  assign o_row_ready = ready_r && (i_row == row_r);

  // Loader
  logic wr_valid;
  fst_plane_e wr_plane;
  logic [2:0] wr_bank;
  logic [NUM_BANKS-1:0][RAM_ADDR_W-1:0] wr_addr;
  logic [AXI_DATA_W-1:0] wr_data;
  line_t wr_line;
  logic load_idle;

  fst_swin_load #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_load (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_a_plane   (i_ctx.a_plane),
      .i_b_plane   (i_ctx.b_plane),
      .i_pitch     (i_ctx.pitch),
      .i_height2   (i_ctx.height2),
      .i_limit     (limit_r),
      .o_req_valid (o_req_valid),
      .i_req_ready (i_req_ready),
      .o_req       (o_req),
      .i_resp_valid(i_resp_valid),
      .i_resp      (i_resp),
      .o_wr_valid  (wr_valid),
      .o_wr_plane  (wr_plane),
      .o_wr_bank   (wr_bank),
      .o_wr_addr   (wr_addr),
      .o_wr_data   (wr_data),
      .o_wr_line   (wr_line),
      .o_loaded    (loaded),
      .o_err       (o_err),
      .o_idle      (load_idle)
  );

  assign o_busy = busy_r || !load_idle;

  // Bank clock gate
  logic read_active;
  logic gate_en;
  logic bank_clk;

  assign gate_en = read_active || wr_valid || !i_gate_en;

  fst_clkgate u_clkgate (
      .i_clk    (i_clk),
      .i_en     (gate_en),
      .i_test_en(i_test_mode),
      .o_gclk   (bank_clk)
  );

  // Read pipeline
  logic [1:0] ram_re;
  logic [1:0][NUM_BANKS-1:0][1:0][RAM_ADDR_W-1:0] ram_addr;
  logic [1:0][NUM_BANKS-1:0][1:0][WORD_W-1:0] ram_rdata;

  fst_swin_read #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_read (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_data_clk (bank_clk),
      .i_width2   (width2_r),
      .i_height2  (height2_r),
      .i_rd_valid (i_rd_valid),
      .i_rd_req   (i_rd_req),
      .o_rd_valid (o_rd_valid),
      .o_rd_data  (o_rd_data),
      .o_ram_re   (ram_re),
      .o_ram_addr (ram_addr),
      .i_ram_rdata(ram_rdata),
      .o_active   (read_active)
  );

  // Line banks: plane, bank, even and odd words
  for (genvar p = 0; p < 2; p++) begin : g_plane
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      for (genvar h = 0; h < 2; h++) begin : g_half
        logic write;

        assign write = wr_valid && (wr_plane == fst_plane_e'(p)) && (wr_bank == 3'(b));

        fst_ram_1r1w #(
            .WIDTH(WORD_W),
            .DEPTH(RAM_DEPTH)
        ) u_ram (
            .i_clk  (bank_clk),
            .i_we   (write),
            .i_waddr(wr_addr[b]),
            .i_wdata(wr_data[WORD_W*h+:WORD_W]),
            .i_re   (ram_re[p]),
            .i_raddr(ram_addr[p][b][h]),
            .o_rdata(ram_rdata[p][b][h])
        );
      end
    end
  end

`ifndef SYNTHESIS
  // Window of a block row, computed apart from the row registers
  function automatic int window_first(input int row);
    return (8 * row > int'(WIN_ABOVE)) ? 8 * row - int'(WIN_ABOVE) : 0;
  endfunction

  function automatic int window_end(input int row, input int height);
    return (8 * row + int'(WIN_BELOW) + 1 < height) ? 8 * row + int'(WIN_BELOW) + 1 : height;
  endfunction

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_size_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> 32'(i_ctx.width2) <= MAX_WIDTH / 2 && 32'(i_ctx.height2) <= MAX_HEIGHT / 2
      && i_ctx.width2 != '0 && i_ctx.height2 != '0);
  a_release_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_release |-> o_row_ready);
  a_ready_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_ready |-> int'(loaded) >= window_end(
      int'(i_row), int'(height2_r)
  ));
  a_ready_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_ready |-> int'(loaded) <= window_first(
      int'(i_row)
  ) + int'(WIN_LINES));
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid && busy_r |-> int'(wr_line) < window_first(
      int'(row_r)
  ) + int'(WIN_LINES));
  a_write_in_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid |-> int'(wr_line) < int'(height2_r));
  a_idle_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_release |=> !o_busy);
  a_bank_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid || read_active |-> gate_en);
`endif

endmodule
