// AXI4-Lite register port
interface fst_axil_if
  import fst_pkg::*;
  import fst_tb_log_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                  awvalid;
  logic                  awready;
  logic [CSR_ADDR_W-1:0] awaddr;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic                  wready;
  logic [          31:0] wdata;
  logic [           3:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [           1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [CSR_ADDR_W-1:0] araddr;
  logic [           2:0] arprot;
  logic                  rvalid;
  logic                  rready;
  logic [          31:0] rdata;
  logic [           1:0] rresp;
  logic                  irq;


  // Outputs are checked once a reset edge has been seen
  logic                  in_reset_r = 1'b0;
  always @(posedge clk) in_reset_r <= !rst_n;

  // Slave side
  property p_stable_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_bvalid_stable :
  assert property (p_stable_until_ready(bvalid, bready, bresp))
  else tb_error($sformatf("axil: bvalid dropped or bresp changed before bready"));
  a_rvalid_stable :
  assert property (p_stable_until_ready(rvalid, rready, {rdata, rresp}))
  else tb_error($sformatf("axil: rvalid dropped or payload changed before rready"));

  // No transfer while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && in_reset_r |-> !awready && !wready && !arready && !bvalid && !rvalid
                   && !irq)
  else tb_error($sformatf("axil: ready, valid or irq high during reset"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid, irq}
  ))
  else tb_error($sformatf("axil: unknown handshake output"));
endinterface
