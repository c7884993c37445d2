// Clock, reset and cycle count seen by the testbench classes
interface fst_ctl_if (
    input logic clk
);
  logic            rst_n;
  logic            test_mode;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
