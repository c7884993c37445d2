// Forestay-FRC top level
module fst_frc_top
  import fst_pkg::*;
#(
    parameter bit CADENCE_EN = 1'b1,
    parameter bit BIDIR_EN = 1'b1,
    parameter bit CMF_EN = 1'b1,
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned MAX_HEIGHT = 2160
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // AXI4-Lite slave
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [           2:0] i_csr_awprot,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [          31:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [           2:0] i_csr_arprot,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [          31:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,
    output logic                  o_irq,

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
    input  logic [           1:0] i_mem_bresp,

    // AXI4-Stream video out
    output logic                   o_vid_tvalid,
    input  logic                   i_vid_tready,
    output logic [AXIS_DATA_W-1:0] o_vid_tdata,
    output logic [            0:0] o_vid_tuser,
    output logic                   o_vid_tlast
);

endmodule
