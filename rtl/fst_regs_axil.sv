// AXI4-Lite slave port of the register block.
// AW, W and AR are each taken into a one-entry buffer, so AW and W may arrive in either
// order. A write is executed in the cycle both buffers are full and a read in the cycle
// after its address was taken, and each channel is held off while its buffer is full or
// its response is still waiting. B and R payloads come straight from flops.
module fst_regs_axil
  import fst_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are whole words, so the two low address bits are ignored
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are whole words, so the two low address bits are ignored
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [CSR_DATA_W-1:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,

    // Register access
    output logic                  o_wr_en,
    output logic [CSR_ADDR_W-1:2] o_wr_addr,
    output logic [CSR_DATA_W-1:0] o_wr_data,
    output logic [           3:0] o_wr_strb,
    input  logic [           1:0] i_wr_resp,
    output logic                  o_rd_en,
    output logic [CSR_ADDR_W-1:2] o_rd_addr,
    input  logic [CSR_DATA_W-1:0] i_rd_data,
    input  logic [           1:0] i_rd_resp
);

  logic aw_full_r;
  logic w_full_r;
  logic ar_full_r;
  logic b_valid_r;
  logic r_valid_r;
  logic [CSR_ADDR_W-1:2] aw_addr_r;
  logic [CSR_DATA_W-1:0] w_data_r;
  logic [3:0] w_strb_r;
  logic [CSR_ADDR_W-1:2] ar_addr_r;
  logic [1:0] b_resp_r;
  logic [CSR_DATA_W-1:0] r_data_r;
  logic [1:0] r_resp_r;

  logic aw_take;
  logic w_take;
  logic ar_take;

  // Readies follow the reset input directly, so the first cycle after reset can take a transfer
  assign o_csr_awready = i_rst_n && !aw_full_r && !b_valid_r;
  assign o_csr_wready = i_rst_n && !w_full_r && !b_valid_r;
  assign o_csr_arready = i_rst_n && !ar_full_r && !r_valid_r;

  assign aw_take = i_csr_awvalid && o_csr_awready;
  assign w_take = i_csr_wvalid && o_csr_wready;
  assign ar_take = i_csr_arvalid && o_csr_arready;

  assign o_wr_en = aw_full_r && w_full_r;
  assign o_wr_addr = aw_addr_r;
  assign o_wr_data = w_data_r;
  assign o_wr_strb = w_strb_r;
  assign o_rd_en = ar_full_r;
  assign o_rd_addr = ar_addr_r;

  // Buffer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      ar_full_r <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_r <= 1'b1;
      end else if (o_wr_en) begin
        aw_full_r <= 1'b0;
      end

      if (w_take) begin
        w_full_r <= 1'b1;
      end else if (o_wr_en) begin
        w_full_r <= 1'b0;
      end

      if (ar_take) begin
        ar_full_r <= 1'b1;
      end else if (o_rd_en) begin
        ar_full_r <= 1'b0;
      end
    end
  end

  // Buffer contents
  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_csr_awaddr[CSR_ADDR_W-1:2];
    end
    if (w_take) begin
      w_data_r <= i_csr_wdata;
      w_strb_r <= i_csr_wstrb;
    end
    if (ar_take) begin
      ar_addr_r <= i_csr_araddr[CSR_ADDR_W-1:2];
    end
  end

  // Responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_resp_r  <= RESP_OKAY;
      r_valid_r <= 1'b0;
      r_resp_r  <= RESP_OKAY;
      r_data_r  <= '0;
    end else begin
      if (o_wr_en) begin
        b_valid_r <= 1'b1;
        b_resp_r  <= i_wr_resp;
      end else if (i_csr_bready) begin
        b_valid_r <= 1'b0;
      end

      if (o_rd_en) begin
        r_valid_r <= 1'b1;
        r_resp_r  <= i_rd_resp;
        r_data_r  <= i_rd_data;
      end else if (i_csr_rready) begin
        r_valid_r <= 1'b0;
      end
    end
  end

  // Valids are also masked by the reset input, so they are low from the first reset cycle
  assign o_csr_bvalid = i_rst_n && b_valid_r;
  assign o_csr_bresp  = b_resp_r;
  assign o_csr_rvalid = i_rst_n && r_valid_r;
  assign o_csr_rdata  = r_data_r;
  assign o_csr_rresp  = r_resp_r;

`ifndef SYNTHESIS
  // Master side
  a_aw_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_csr_awvalid && !o_csr_awready |=> i_csr_awvalid && $stable(
      i_csr_awaddr
  ));
  a_w_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_csr_wvalid && !o_csr_wready |=>
                   i_csr_wvalid && $stable(
      i_csr_wdata
  ) && $stable(
      i_csr_wstrb
  ));
  a_ar_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_csr_arvalid && !o_csr_arready |=> i_csr_arvalid && $stable(
      i_csr_araddr
  ));

  // Slave side
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
      o_csr_bresp
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_csr_rvalid && !i_csr_rready |=>
                   o_csr_rvalid && $stable(
      o_csr_rdata
  ) && $stable(
      o_csr_rresp
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
                   !i_rst_n |-> !o_csr_awready && !o_csr_wready && !o_csr_arready
                   && !o_csr_bvalid && !o_csr_rvalid);
  a_wr_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> !b_valid_r);
  a_rd_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> !r_valid_r);
`endif

endmodule
