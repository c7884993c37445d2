// Write side of the AXI master.
// The decimator and the post-processor each hand over whole 64-byte lines, taken by round
// robin. A line goes to the AW slice and the line FIFO at once, so AW and W run
// independently. Every write uses AWID 0, and a FIFO of client and address in issue order
// matches each B response to its write.
module fst_axi_wr
  import fst_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Clients
    input  logic        [NUM_WR_CLIENTS-1:0] i_req_valid,
    output logic        [NUM_WR_CLIENTS-1:0] o_req_ready,
    input  fst_wr_req_t [NUM_WR_CLIENTS-1:0] i_req,
    output logic        [NUM_WR_CLIENTS-1:0] o_done_valid,
    output logic        [NUM_WR_CLIENTS-1:0] o_done_err,
    output logic                             o_beat,

    // AW, W and B channels
    output logic                  o_mem_awvalid,
    input  logic                  i_mem_awready,
    output logic [  AXI_ID_W-1:0] o_mem_awid,
    output logic [AXI_ADDR_W-1:0] o_mem_awaddr,
    output logic [           7:0] o_mem_awlen,
    output logic [           2:0] o_mem_awsize,
    output logic [           1:0] o_mem_awburst,
    output logic                  o_mem_wvalid,
    input  logic                  i_mem_wready,
    output logic [AXI_DATA_W-1:0] o_mem_wdata,
    output logic [AXI_STRB_W-1:0] o_mem_wstrb,
    output logic                  o_mem_wlast,
    input  logic                  i_mem_bvalid,
    output logic                  o_mem_bready,
    input  logic [  AXI_ID_W-1:0] i_mem_bid,
    input  logic [           1:0] i_mem_bresp,

    // Failed writes, held until taken
    output logic                  o_err_valid,
    input  logic                  i_err_ready,
    output logic [AXI_ADDR_W-1:0] o_err_addr,
    output logic [  AXI_ID_W-1:0] o_err_id
);

  localparam int unsigned CLIENT_W = $clog2(NUM_WR_CLIENTS);
  localparam int unsigned OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - OFS_W;

  // Read errors take the error port first, so failed writes queue here. In any N cycles at
  // most N/2 + 4 reads can finish (one open burst per ID) and N/2 + 9 writes (eight
  // outstanding, one line half sent), so the queue stays below about 14 entries and bready
  // can stay high.
  localparam int unsigned ERR_DEPTH = 16;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LINE_ADDR_W-1:0] line;
  } tag_t;

  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Arbitration
  logic aw_ready;
  logic track_full;
  logic line_full;
  logic [NUM_WR_CLIENTS-1:0] eligible;
  logic grant_any;
  logic [CLIENT_W-1:0] grant_idx;
  logic [CLIENT_W-1:0] last_r;
  fst_wr_req_t grant_req;

  always_comb begin
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      eligible[c] = run_r && aw_ready && !track_full && !line_full && i_req_valid[c];
    end
  end

  always_comb begin
    logic [CLIENT_W-1:0] idx;
    grant_any = 1'b0;
    grant_idx = '0;
    idx = last_r;
    for (int k = 0; k < NUM_WR_CLIENTS; k++) begin
      idx = (idx == CLIENT_W'(NUM_WR_CLIENTS - 1)) ? '0 : idx + 1'b1;
      if (!grant_any && eligible[idx]) begin
        grant_any = 1'b1;
        grant_idx = idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= CLIENT_W'(NUM_WR_CLIENTS - 1);
    end else if (grant_any) begin
      last_r <= grant_idx;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      o_req_ready[c] = grant_any && (grant_idx == CLIENT_W'(c));
    end
  end

  assign grant_req = i_req[grant_idx];

  // AW channel
  fst_axi_slice #(
      .WIDTH(AXI_ADDR_W)
  ) u_aw_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_any),
      .o_ready(aw_ready),
      .i_data (grant_req.addr),
      .o_valid(o_mem_awvalid),
      .i_ready(i_mem_awready),
      .o_data (o_mem_awaddr)
  );

  assign o_mem_awid = '0;
  assign o_mem_awlen = 8'd1;
  assign o_mem_awsize = 3'd5;
  assign o_mem_awburst = 2'b01;

  // Line data
  logic line_valid;
  logic line_pop;
  logic [LINE_W-1:0] line_data;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only full and valid are needed
  fst_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(2)
  ) u_lines (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (grant_any),
      .i_wdata(grant_req.data),
      .o_full (line_full),
      .i_pop  (line_pop),
      .o_rdata(line_data),
      .o_empty(),
      .o_valid(line_valid),
      .o_level()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W channel, low half of the line first
  logic wvalid_r;
  logic wlast_r;
  logic upper_r;
  logic w_free;
  logic w_load;
  logic beat_r;

  assign w_free   = !wvalid_r || i_mem_wready;
  assign w_load   = w_free && line_valid;
  assign line_pop = w_load && upper_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r <= 1'b0;
      wlast_r  <= 1'b0;
      upper_r  <= 1'b0;
      beat_r   <= 1'b0;
    end else begin
      if (w_free) begin
        wvalid_r <= line_valid;
        wlast_r  <= upper_r;
      end
      if (w_load) begin
        upper_r <= !upper_r;
      end
      beat_r <= wvalid_r && i_mem_wready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      o_mem_wdata <= upper_r ? line_data[LINE_W-1:AXI_DATA_W] : line_data[AXI_DATA_W-1:0];
    end
  end

  assign o_mem_wvalid = wvalid_r;
  assign o_mem_wlast = wlast_r;
  assign o_mem_wstrb = '1;
  assign o_beat = beat_r;

  // Issued writes
  tag_t grant_tag;
  tag_t track_head;
  logic track_valid;
  logic [$clog2(MAX_WRITES+1)-1:0] track_level;
  logic b1_valid_r;
  logic b1_err_r;

  assign grant_tag.client = grant_idx;
  assign grant_tag.line   = grant_req.addr[AXI_ADDR_W-1:OFS_W];

  /* verilator lint_off PINCONNECTEMPTY */
  // o_empty duplicates o_valid
  fst_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(MAX_WRITES)
  ) u_track (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (grant_any),
      .i_wdata(grant_tag),
      .o_full (track_full),
      .i_pop  (b1_valid_r),
      .o_rdata(track_head),
      .o_empty(),
      .o_valid(track_valid),
      .o_level(track_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // B channel
  logic bready_r;
  logic err_push;
  logic err_full;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_level;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
      b1_valid_r <= 1'b0;
      o_done_valid <= '0;
    end else begin
      bready_r   <= 1'b1;
      b1_valid_r <= i_mem_bvalid && bready_r;
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        o_done_valid[c] <= b1_valid_r && (track_head.client == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_bvalid && bready_r) begin
      b1_err_r <= (i_mem_bresp == RESP_SLVERR) || (i_mem_bresp == RESP_DECERR);
    end
    if (b1_valid_r) begin
      o_done_err <= {NUM_WR_CLIENTS{b1_err_r}};
    end
  end

  assign o_mem_bready = bready_r;
  assign err_push = b1_valid_r && b1_err_r;

  // Failed writes
  tag_t err_tag;

  /* verilator lint_off PINCONNECTEMPTY */
  // o_empty duplicates o_valid
  fst_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(ERR_DEPTH)
  ) u_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (err_push),
      .i_wdata(track_head),
      .o_full (err_full),
      .i_pop  (o_err_valid && i_err_ready),
      .o_rdata(err_tag),
      .o_empty(),
      .o_valid(o_err_valid),
      .o_level(err_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_err_addr = {err_tag.line, OFS_W'(0)};
  assign o_err_id   = AXI_ID_W'(err_tag.client);

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_client_checks
    a_req_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] |-> i_req[c].addr[OFS_W-1:0] == '0);
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req[c]
    ));
  end

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(track_level) <= MAX_WRITES);
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b1_valid_r |-> track_valid);
  a_bid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_bvalid && bready_r |-> i_mem_bid == '0);
  a_err_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_push |-> !err_full);
  a_err_headroom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(err_level) < ERR_DEPTH);
  a_bready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_mem_bready);
  a_done_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_done_valid));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_awvalid && !i_mem_awready |=> o_mem_awvalid && $stable(
      o_mem_awaddr
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_wvalid && !i_mem_wready |=> o_mem_wvalid && $stable(
      {o_mem_wdata, o_mem_wlast}
  ));
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_mem_awvalid && !o_mem_wvalid
                   && !o_mem_bready && o_req_ready == '0 && o_done_valid == '0);
`endif

endmodule
