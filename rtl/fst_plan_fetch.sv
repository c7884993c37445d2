// Field reader of the projection planner. It reads a field in two passes over the same
// lines: the first pass only checks the responses for errors, so that a field that fails
// to read can be replaced by zero vectors before any record of the frame is planned, and the
// second pass delivers one 32-bit block record per cycle in raster order, skipping the row
// padding. Buffer room for both beats of a line is reserved before the line is requested.
module fst_plan_fetch
  import fst_pkg::*;
  import fst_plan_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Field to read
    input logic                  i_start,
    input logic [AXI_ADDR_W-1:0] i_base,
    input logic [    SIZE_W-5:0] i_cols,
    input logic [    SIZE_W-5:0] i_rows,

    // Error check pass
    output logic o_scan_done,
    output logic o_scan_err,
    input  logic i_read,

    // Read client
    output logic         o_req_valid,
    input  logic         i_req_ready,
    output fst_rd_req_t  o_req,
    input  logic         i_resp_valid,
    input  fst_rd_resp_t i_resp,

    // Block records
    output logic        o_blk_valid,
    input  logic        i_blk_ready,
    output logic [31:0] o_blk
);

  localparam int unsigned BUF_BEATS = 2 * CAP_FIELD;
  localparam int unsigned LEVEL_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned OUT_W = $clog2(CAP_FIELD + 1);
  localparam int unsigned LPR_W = SIZE_W - 7;
  localparam int unsigned COL_POS_W = LPR_W + 4;

  typedef enum logic [1:0] {
    IDLE,
    SCAN,
    WAIT,
    READ
  } state_e;

  state_e state_r;
  logic [AXI_ADDR_W-1:0] base_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [LPR_W-1:0] lines_per_row_r;
  logic [LPR_W-1:0] line_r;
  logic [SIZE_W-5:0] row_r;
  logic [SIZE_W-5:0] cols_r;
  logic [SIZE_W-5:0] rows_r;
  logic req_active_r;
  logic [OUT_W-1:0] outstanding_r;
  logic [LEVEL_W-1:0] reserved_r;
  logic scan_err_r;
  logic scan_done_r;
  logic req_hs;
  logic resp_last;
  logic room;
  logic last_line;
  logic [COL_POS_W-1:0] col_r;
  logic [SIZE_W-5:0] out_row_r;
  logic padding;
  logic advance;
  logic row_end;
  logic blk_last;

  // Beat buffer
  logic buf_full;
  logic buf_empty;
  logic buf_valid;
  logic buf_pop;
  logic [LEVEL_W-1:0] buf_level;
  logic [AXI_DATA_W-1:0] buf_data;

  assign req_hs = o_req_valid && i_req_ready;
  assign resp_last = i_resp_valid && i_resp.last;
  assign last_line = line_r == lines_per_row_r - 1'b1 && row_r == rows_r - 1'b1;

  // A read pass keeps room for the beats still to come, so the room never shrinks while a
  // request waits
  assign room = state_r == SCAN || 32'(buf_level) + 32'(reserved_r) + 2 <= BUF_BEATS;
  assign o_req_valid = req_active_r && outstanding_r < OUT_W'(CAP_FIELD) && room;
  assign o_req.addr = addr_r;
  assign o_req.id = AXI_ID_W'(7);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      req_active_r <= 1'b0;
      outstanding_r <= '0;
      reserved_r <= '0;
      scan_err_r <= 1'b0;
      scan_done_r <= 1'b0;
    end else begin
      case ({
        req_hs, resp_last
      })
        2'b10:   outstanding_r <= outstanding_r + 1'b1;
        2'b01:   outstanding_r <= outstanding_r - 1'b1;
        default: ;
      endcase
      scan_done_r <= 1'b0;
      reserved_r <= reserved_r + ((req_hs && state_r == READ) ? LEVEL_W'(2) : '0)
          - ((i_resp_valid && state_r == READ) ? LEVEL_W'(1) : '0);

      case (state_r)
        IDLE: begin
          if (i_start) begin
            state_r <= SCAN;
            req_active_r <= 1'b1;
            scan_err_r <= 1'b0;
          end
        end
        SCAN: begin
          if (i_resp_valid && i_resp.err) begin
            scan_err_r <= 1'b1;
          end
          if (req_hs && last_line) begin
            req_active_r <= 1'b0;
          end
          if (!req_active_r && outstanding_r == '0) begin
            state_r <= WAIT;
            scan_done_r <= 1'b1;
          end
        end
        WAIT: begin
          if (i_read) begin
            state_r <= READ;
            req_active_r <= 1'b1;
          end else if (scan_err_r) begin
            state_r <= IDLE;
          end
        end
        READ: begin
          if (req_hs && last_line) begin
            req_active_r <= 1'b0;
          end
        end
        default: state_r <= IDLE;
      endcase

      // The read pass ends when its last record has been taken
      if (state_r == READ && o_blk_valid && i_blk_ready && blk_last) begin
        state_r <= IDLE;
      end
    end
  end

  // Line addresses, rows back to back at a pitch of whole lines
  always_ff @(posedge i_clk) begin
    if (state_r == IDLE && i_start) begin
      base_r <= i_base;
      addr_r <= i_base;
      cols_r <= i_cols;
      rows_r <= i_rows;
      lines_per_row_r <= LPR_W'((i_cols + 8'd15) >> 4);
      line_r <= '0;
      row_r <= '0;
    end else if (state_r == WAIT && i_read) begin
      addr_r <= base_r;
      line_r <= '0;
      row_r  <= '0;
    end else if (req_hs) begin
      addr_r <= addr_r + AXI_ADDR_W'(LINE_BYTES);
      if (line_r == lines_per_row_r - 1'b1) begin
        line_r <= '0;
        row_r  <= row_r + 1'b1;
      end else begin
        line_r <= line_r + 1'b1;
      end
    end
  end

  assign o_scan_done = scan_done_r;
  assign o_scan_err  = scan_err_r;

  // Beats of the read pass; an errored beat reads as zero records
  fst_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_BEATS)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_resp_valid && state_r == READ),
      .i_wdata(i_resp.err ? '0 : i_resp.data),
      .o_full (buf_full),
      .i_pop  (buf_pop),
      .o_rdata(buf_data),
      .o_empty(buf_empty),
      .o_valid(buf_valid),
      .o_level(buf_level)
  );

  // Records of the head beat, one per cycle

  assign padding = col_r >= COL_POS_W'(cols_r);
  assign row_end = col_r == COL_POS_W'({lines_per_row_r, 4'h0} - 1'b1);
  assign blk_last = col_r == COL_POS_W'(cols_r) - 1'b1 && out_row_r == rows_r - 1'b1;
  assign advance = buf_valid && (padding || i_blk_ready);
  assign buf_pop = advance && (col_r[2:0] == 3'd7 || row_end);
  assign o_blk_valid = buf_valid && !padding;
  assign o_blk = buf_data[32*col_r[2:0]+:32];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_r <= '0;
      out_row_r <= '0;
    end else if (state_r == WAIT && i_read) begin
      col_r <= '0;
      out_row_r <= '0;
    end else if (advance) begin
      if (row_end) begin
        col_r <= '0;
        out_row_r <= out_row_r + 1'b1;
      end else begin
        col_r <= col_r + 1'b1;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The buffer is never full because room is reserved, and the response ID is fixed
  logic unused;
  assign unused = ^{buf_full, buf_empty, i_resp.id};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resp_valid && state_r == READ |-> !buf_full);
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_valid |-> outstanding_r != '0);
  a_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(CAP_FIELD));
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == IDLE);
`endif

endmodule
