// AXI4 memory port, with checks on the master side
interface fst_axi_if
  import fst_pkg::*;
  import fst_tb_log_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  rvalid;
  logic                  rready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;


  // Outputs are checked once a reset edge has been seen
  logic                  in_reset_r = 1'b0;
  logic                  run_r = 1'b0;
  always @(posedge clk) begin
    in_reset_r <= !rst_n;
    run_r <= rst_n;
  end

  // Beat position and outstanding counts
  logic       w_second;
  logic [7:0] reads_out;
  logic [7:0] writes_out;
  wire        ar_fire = arvalid && arready;
  wire        r_end = rvalid && rready && rlast;
  wire        aw_fire = awvalid && awready;
  wire        b_fire = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_second   <= 1'b0;
      reads_out  <= '0;
      writes_out <= '0;
    end else begin
      if (wvalid && wready) w_second <= !w_second;
      reads_out  <= reads_out + 8'(ar_fire) - 8'(r_end);
      writes_out <= writes_out + 8'(aw_fire) - 8'(b_fire);
    end
  end

  // Handshake stability
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else tb_error($sformatf("axi: arvalid dropped or AR payload changed before arready"));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else tb_error($sformatf("axi: awvalid dropped or AW payload changed before awready"));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else tb_error($sformatf("axi: wvalid dropped or W payload changed before wready"));

  // Burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> arlen == 8'd1 && arsize == 3'd5 && arburst == 2'b01 && araddr[5:0] == 6'd0)
  else
    tb_error($sformatf(
             "axi: read burst is not one aligned 64-byte INCR burst (addr %h len %0d size %0d burst %0d)",
             araddr,
             arlen,
             arsize,
             arburst
             ));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> awlen == 8'd1 && awsize == 3'd5 && awburst == 2'b01 && awaddr[5:0] == 6'd0
                   && awid == '0)
  else
    tb_error($sformatf(
             "axi: write burst is not one aligned 64-byte INCR burst with ID 0 (addr %h)", awaddr));
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb)
  else tb_error($sformatf("axi: write beat with a strobe clear"));

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == w_second)
  else tb_error($sformatf("axi: wlast not on the second beat of a write"));
  a_reads_cap :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= 8'(MAX_READS))
  else tb_error($sformatf("axi: %0d reads outstanding, more than %0d", reads_out, MAX_READS));
  a_writes_cap :
  assert property (@(posedge clk) disable iff (!rst_n) writes_out <= 8'(MAX_WRITES))
  else tb_error($sformatf("axi: %0d writes outstanding, more than %0d", writes_out, MAX_WRITES));

  // Ready held high outside reset
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n || !run_r) rready)
  else tb_error($sformatf("axi: rready low outside reset"));
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n || !run_r) bready)
  else tb_error($sformatf("axi: bready low outside reset"));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && in_reset_r |-> !arvalid && !awvalid && !wvalid && !rready && !bready)
  else tb_error($sformatf("axi: master valid high during reset"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else tb_error($sformatf("axi: unknown handshake output"));
endinterface
