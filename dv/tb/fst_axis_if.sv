// AXI4-Stream video port
interface fst_axis_if
  import fst_pkg::*;
  import fst_tb_log_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                   tvalid;
  logic                   tready;
  logic [AXIS_DATA_W-1:0] tdata;
  logic [            0:0] tuser;
  logic                   tlast;

  // Outputs are checked once a reset edge has been seen
  logic                   in_reset_r = 1'b0;
  always @(posedge clk) in_reset_r <= !rst_n;

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tuser, tlast}
  ))
  else tb_error($sformatf("axis: tvalid dropped or payload changed before tready"));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && in_reset_r |-> !tvalid)
  else tb_error($sformatf("axis: tvalid high during reset"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else tb_error($sformatf("axis: unknown tvalid"));

  a_known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else tb_error($sformatf("axis: unknown payload"));
endinterface
