// DRAM master for every client of the engine.
// Reads and writes run in their own halves (fst_axi_rd, fst_axi_wr) on the one AXI4 port.
// Read beats go back to the client that issued them, and failed reads and writes are
// reported one event each. A read error wins a cycle in which both occur, and write errors
// wait in a short queue, because read data can never be held back.
module fst_axi_master
  import fst_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tile_priority,

    // Read clients
    input  logic         [NUM_RD_CLIENTS-1:0] i_rd_req_valid,
    output logic         [NUM_RD_CLIENTS-1:0] o_rd_req_ready,
    input  fst_rd_req_t  [NUM_RD_CLIENTS-1:0] i_rd_req,
    output logic         [NUM_RD_CLIENTS-1:0] o_rd_resp_valid,
    output fst_rd_resp_t [NUM_RD_CLIENTS-1:0] o_rd_resp,

    // Write clients
    input  logic        [NUM_WR_CLIENTS-1:0] i_wr_req_valid,
    output logic        [NUM_WR_CLIENTS-1:0] o_wr_req_ready,
    input  fst_wr_req_t [NUM_WR_CLIENTS-1:0] i_wr_req,
    output logic        [NUM_WR_CLIENTS-1:0] o_wr_done_valid,
    output logic        [NUM_WR_CLIENTS-1:0] o_wr_done_err,

    // Bus errors
    output logic         o_bus_err_valid,
    output fst_bus_err_t o_bus_err,

    // Traffic counting
    output logic [NUM_RD_CLIENTS-1:0] o_rd_beat,
    output logic                      o_wr_beat,

    // AXI4 master
    output logic                  o_mem_arvalid,
    input  logic                  i_mem_arready,
    output logic [  AXI_ID_W-1:0] o_mem_arid,
    output logic [AXI_ADDR_W-1:0] o_mem_araddr,
    output logic [           7:0] o_mem_arlen,
    output logic [           2:0] o_mem_arsize,
    output logic [           1:0] o_mem_arburst,
    input  logic                  i_mem_rvalid,
    output logic                  o_mem_rready,
    input  logic [  AXI_ID_W-1:0] i_mem_rid,
    input  logic [AXI_DATA_W-1:0] i_mem_rdata,
    input  logic [           1:0] i_mem_rresp,
    input  logic                  i_mem_rlast,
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
    input  logic [           1:0] i_mem_bresp
);

  // Read side
  fst_rd_resp_t rd_resp;
  logic rd_err_valid;
  logic [AXI_ADDR_W-1:0] rd_err_addr;
  logic [AXI_ID_W-1:0] rd_err_id;

  fst_axi_rd u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tile_priority(i_tile_priority),
      .i_req_valid    (i_rd_req_valid),
      .o_req_ready    (o_rd_req_ready),
      .i_req          (i_rd_req),
      .o_resp_valid   (o_rd_resp_valid),
      .o_resp         (rd_resp),
      .o_mem_arvalid  (o_mem_arvalid),
      .i_mem_arready  (i_mem_arready),
      .o_mem_arid     (o_mem_arid),
      .o_mem_araddr   (o_mem_araddr),
      .o_mem_arlen    (o_mem_arlen),
      .o_mem_arsize   (o_mem_arsize),
      .o_mem_arburst  (o_mem_arburst),
      .i_mem_rvalid   (i_mem_rvalid),
      .o_mem_rready   (o_mem_rready),
      .i_mem_rid      (i_mem_rid),
      .i_mem_rdata    (i_mem_rdata),
      .i_mem_rresp    (i_mem_rresp),
      .i_mem_rlast    (i_mem_rlast),
      .o_err_valid    (rd_err_valid),
      .o_err_addr     (rd_err_addr),
      .o_err_id       (rd_err_id)
  );

  // Every client sees the same beat, qualified by its own valid
  assign o_rd_resp = {NUM_RD_CLIENTS{rd_resp}};
  assign o_rd_beat = o_rd_resp_valid;

  // Write side
  logic wr_err_valid;
  logic wr_err_ready;
  logic [AXI_ADDR_W-1:0] wr_err_addr;
  logic [AXI_ID_W-1:0] wr_err_id;

  fst_axi_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_wr_req_valid),
      .o_req_ready  (o_wr_req_ready),
      .i_req        (i_wr_req),
      .o_done_valid (o_wr_done_valid),
      .o_done_err   (o_wr_done_err),
      .o_beat       (o_wr_beat),
      .o_mem_awvalid(o_mem_awvalid),
      .i_mem_awready(i_mem_awready),
      .o_mem_awid   (o_mem_awid),
      .o_mem_awaddr (o_mem_awaddr),
      .o_mem_awlen  (o_mem_awlen),
      .o_mem_awsize (o_mem_awsize),
      .o_mem_awburst(o_mem_awburst),
      .o_mem_wvalid (o_mem_wvalid),
      .i_mem_wready (i_mem_wready),
      .o_mem_wdata  (o_mem_wdata),
      .o_mem_wstrb  (o_mem_wstrb),
      .o_mem_wlast  (o_mem_wlast),
      .i_mem_bvalid (i_mem_bvalid),
      .o_mem_bready (o_mem_bready),
      .i_mem_bid    (i_mem_bid),
      .i_mem_bresp  (i_mem_bresp),
      .o_err_valid  (wr_err_valid),
      .i_err_ready  (wr_err_ready),
      .o_err_addr   (wr_err_addr),
      .o_err_id     (wr_err_id)
  );

  // Error events
  assign wr_err_ready = !rd_err_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bus_err_valid <= 1'b0;
    end else begin
      o_bus_err_valid <= rd_err_valid || wr_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_err_valid) begin
      o_bus_err.addr  <= rd_err_addr;
      o_bus_err.id    <= rd_err_id;
      o_bus_err.write <= 1'b0;
    end else if (wr_err_valid) begin
      o_bus_err.addr  <= wr_err_addr;
      o_bus_err.id    <= wr_err_id;
      o_bus_err.write <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_err_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_bus_err_valid && o_wr_done_valid == '0);
`endif

endmodule
