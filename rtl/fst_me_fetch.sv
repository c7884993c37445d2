// Row fetch of the estimator on ID 7. For every block row it reads B's block statistics and,
// with a valid previous field, the temporal rows of A's fields into two-row buffers, up to one
// row ahead of the search. Beats are written as they arrive, so the buffers are the reserved
// space and no response ever waits.
module fst_me_fetch
  import fst_pkg::*;
  import fst_me_pkg::*;
  import fst_me_op_pkg::*;
#(
    parameter bit BIDIR_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pair settings
    input logic                  i_start,
    input logic [AXI_ADDR_W-1:0] i_stat_base,
    input logic [AXI_ADDR_W-1:0] i_temp_base,
    input logic [    SIZE_W-1:0] i_stat_pitch,
    input logic [    SIZE_W-1:0] i_temp_pitch,
    input logic [           3:0] i_stat_lines,
    input logic [           3:0] i_temp_lines,
    input logic [    BROW_W-1:0] i_rows,
    input logic                  i_temporal_valid,

    // Row being searched and rows fetched so far
    input  logic [BROW_W-1:0] i_cur_row,
    output logic [  BROW_W:0] o_rows_done,

    // Read client
    output logic         o_req_valid,
    input  logic         i_req_ready,
    output fst_rd_req_t  o_req,
    input  logic         i_resp_valid,
    input  fst_rd_resp_t i_resp,

    // Block reads of each field, data one cycle later
    input  logic      [NUM_FIELDS-1:0] i_rd,
    input  logic      [    BCOL_W-1:0] i_rd_col  [NUM_FIELDS],
    input  logic                       i_rd_par,
    output logic      [          15:0] o_stat    [NUM_FIELDS],
    output fst_ofs2_t                  o_temporal[NUM_FIELDS],

    output logic o_err,
    output logic o_idle
);

  localparam int unsigned NUM_ENG = BIDIR_EN ? 2 : 1;
  localparam int unsigned OUT_W = $clog2(CAP_FIELD + 1);
  localparam logic [AXI_ADDR_W-1:0] BWD_DELTA = WS_BWD_OFS - WS_FWD_OFS;

  typedef enum logic [1:0] {
    KIND_STAT,
    KIND_FWD,
    KIND_BWD
  } kind_e;

  typedef struct packed {
    kind_e kind;
    logic par;
    logic [3:0] line;
    logic row_last;
  } read_t;

  // Request side
  logic active_r;
  kind_e kind_r;
  logic [3:0] line_r;
  logic [BROW_W-1:0] row_r;
  logic [AXI_ADDR_W-1:0] stat_row_r;
  logic [AXI_ADDR_W-1:0] temp_row_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [OUT_W-1:0] outstanding_r;
  logic req_hs;
  logic resp_last;
  logic row_ok;
  logic phase_last;
  logic row_last;
  kind_e kind_next;
  logic [3:0] lines;

  assign req_hs = o_req_valid && i_req_ready;
  assign resp_last = i_resp_valid && i_resp.last;
  assign row_ok = {1'b0, row_r} <= {1'b0, i_cur_row} + 1'b1;
  assign lines = (kind_r == KIND_STAT) ? i_stat_lines : i_temp_lines;
  assign phase_last = line_r == lines - 1'b1;

  // Phase after the current one; temporal rows only with a valid previous field
  always_comb begin
    kind_next = KIND_STAT;
    if (kind_r == KIND_STAT && i_temporal_valid) begin
      kind_next = KIND_FWD;
    end else if (kind_r == KIND_FWD && BIDIR_EN) begin
      kind_next = KIND_BWD;
    end
  end
  assign row_last = phase_last && kind_next == KIND_STAT;

  assign o_req_valid = active_r && row_ok && outstanding_r < OUT_W'(CAP_FIELD);
  assign o_req.addr = addr_r;
  assign o_req.id = AXI_ID_W'(7);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      kind_r <= KIND_STAT;
      line_r <= '0;
      row_r <= '0;
      outstanding_r <= '0;
    end else begin
      case ({
        req_hs, resp_last
      })
        2'b10:   outstanding_r <= outstanding_r + 1'b1;
        2'b01:   outstanding_r <= outstanding_r - 1'b1;
        default: ;
      endcase

      if (i_start) begin
        active_r <= 1'b1;
        kind_r <= KIND_STAT;
        line_r <= '0;
        row_r <= '0;
      end else if (req_hs) begin
        if (!phase_last) begin
          line_r <= line_r + 1'b1;
        end else begin
          line_r <= '0;
          kind_r <= kind_next;
          if (row_last) begin
            row_r <= row_r + 1'b1;
            if (row_r == i_rows - 1'b1) begin
              active_r <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Line addresses
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      stat_row_r <= i_stat_base;
      temp_row_r <= i_temp_base;
      addr_r <= i_stat_base;
    end else if (req_hs) begin
      addr_r <= addr_r + AXI_ADDR_W'(LINE_BYTES);
      if (phase_last) begin
        case (kind_next)
          KIND_FWD: addr_r <= temp_row_r;
          KIND_BWD: addr_r <= temp_row_r + BWD_DELTA;
          default: begin
            addr_r <= stat_row_r + AXI_ADDR_W'(i_stat_pitch);
            stat_row_r <= stat_row_r + AXI_ADDR_W'(i_stat_pitch);
            temp_row_r <= temp_row_r + AXI_ADDR_W'(i_temp_pitch);
          end
        endcase
      end
    end
  end

  // Kind of each outstanding read
  read_t rd_in;
  read_t rd_head;
  logic rd_full;
  logic rd_empty;
  logic rd_valid;
  logic [$clog2(CAP_FIELD+1)-1:0] rd_level;

  assign rd_in = '{kind: kind_r, par: row_r[0], line: line_r, row_last: row_last};

  fst_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(CAP_FIELD)
  ) u_reads (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (req_hs),
      .i_wdata(rd_in),
      .o_full (rd_full),
      .i_pop  (resp_last),
      .o_rdata(rd_head),
      .o_empty(rd_empty),
      .o_valid(rd_valid),
      .o_level(rd_level)
  );

  // Beats into the row buffers; a beat with an error is written as zero
  logic beat_r;
  logic [AXI_DATA_W-1:0] beat_data;
  logic stat_we;
  logic [STAT_BEAT_W:0] stat_waddr;
  logic [TEMP_BEAT_W:0] temp_waddr;
  logic [BROW_W:0] rows_done_r;
  logic err_r;

  assign beat_data = i_resp.err ? '0 : i_resp.data;
  assign stat_we = i_resp_valid && rd_head.kind == KIND_STAT;
  assign stat_waddr = {rd_head.par, rd_head.line[2:0], beat_r};
  assign temp_waddr = {rd_head.par, rd_head.line, beat_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
      rows_done_r <= '0;
      err_r <= 1'b0;
    end else begin
      err_r <= i_resp_valid && i_resp.err;
      if (i_resp_valid) begin
        beat_r <= !i_resp.last;
      end
      if (i_start) begin
        rows_done_r <= '0;
      end else if (resp_last && rd_head.row_last) begin
        rows_done_r <= rows_done_r + 1'b1;
      end
    end
  end

  assign o_rows_done = rows_done_r;
  assign o_err = err_r;
  assign o_idle = !active_r && outstanding_r == '0;

  // Row buffers of each field
  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
    if (f < NUM_ENG) begin : g_used
      logic [AXI_DATA_W-1:0] stat_beat;
      logic [AXI_DATA_W-1:0] temp_beat;
      logic [3:0] col_r;
      logic [15:0] record;
      logic temp_we;

      assign temp_we = i_resp_valid && rd_head.kind == ((f == 0) ? KIND_FWD : KIND_BWD);

      fst_ram_1r1w #(
          .WIDTH(AXI_DATA_W),
          .DEPTH(2 * STAT_BEATS)
      ) u_stat (
          .i_clk  (i_clk),
          .i_we   (stat_we),
          .i_waddr(stat_waddr),
          .i_wdata(beat_data),
          .i_re   (i_rd[f]),
          .i_raddr({i_rd_par, i_rd_col[f][BCOL_W-1:4]}),
          .o_rdata(stat_beat)
      );

      fst_ram_1r1w #(
          .WIDTH(AXI_DATA_W),
          .DEPTH(2 * TEMP_BEATS)
      ) u_temp (
          .i_clk  (i_clk),
          .i_we   (temp_we),
          .i_waddr(temp_waddr),
          .i_wdata(beat_data),
          .i_re   (i_rd[f]),
          .i_raddr({i_rd_par, i_rd_col[f][BCOL_W-1:3]}),
          .o_rdata(temp_beat)
      );

      always_ff @(posedge i_clk) begin
        if (i_rd[f]) begin
          col_r <= i_rd_col[f][3:0];
        end
      end

      assign o_stat[f] = stat_beat[16*col_r[3:0]+:16];
      assign record = temp_beat[32*col_r[2:0]+:16];
      assign o_temporal[f].x = record[7:0];
      assign o_temporal[f].y = record[15:8];
    end else begin : g_none
      assign o_stat[f] = '0;
      assign o_temporal[f] = '0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The response ID is fixed, and the read FIFO never fills because reads are capped
  logic unused;
  assign unused = ^{rd_full, rd_empty, rd_level, i_resp.id, i_rd};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_outstanding_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(CAP_FIELD));
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_valid |-> rd_valid);
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_row_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_hs |-> {1'b0, row_r} <= {1'b0, i_cur_row} + 1'b1);
`endif

endmodule
