// Phase divider: restoring division, one quotient bit per cycle
// The caller guarantees that the integer part of the numerator is below the denominator, so
// the quotient fits in PHASE_W bits and the first remainder is the integer part itself.
module fst_sched_div
  import fst_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [  PTS_W-1:0] i_num_int,
    input  logic [ FRAC_W-1:0] i_num_frac,
    input  logic [  PTS_W-1:0] i_den,
    output logic               o_done,
    output logic [PHASE_W-1:0] o_quot
);

  localparam int unsigned COUNT_W = $clog2(PHASE_W + 1);

  logic               busy_r;
  logic [COUNT_W-1:0] count_r;
  logic [  PTS_W-1:0] rem_r;
  logic [ FRAC_W-1:0] bits_r;
  logic [  PTS_W-1:0] den_r;
  logic [PHASE_W-1:0] quot_r;
  logic               done_r;
  logic [    PTS_W:0] shifted;
  logic [  PTS_W+1:0] trial;
  logic               fits;

  // One step
  assign shifted = {rem_r, bits_r[FRAC_W-1]};
  assign trial   = {1'b0, shifted} - {2'b00, den_r};
  assign fits    = !trial[PTS_W+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= COUNT_W'(PHASE_W);
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == COUNT_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // Remainder is always below the denominator, so it fits PTS_W bits after a step
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rem_r  <= i_num_int;
      bits_r <= i_num_frac;
      den_r  <= i_den;
      quot_r <= '0;
    end else if (busy_r) begin
      rem_r  <= fits ? trial[PTS_W-1:0] : shifted[PTS_W-1:0];
      bits_r <= {bits_r[FRAC_W-2:0], 1'b0};
      quot_r <= {quot_r[PHASE_W-2:0], fits};
    end
  end

  assign o_done = done_r;
  assign o_quot = quot_r;

`ifndef SYNTHESIS
  // Quotient must fit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_num_int < i_den);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> rem_r < den_r);
  // Done only ends a division that ran
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> $past(busy_r));
`endif

endmodule
