// Issue arbiter of the estimator. It takes one operation per cycle from the two field
// engines, alternating between them whenever both have work, so that one field issues while
// the other waits for the results of its round. Every operation flows down one fixed pipeline
// past the window read, where source blocks and refinement regions are captured and
// candidates enter the SAD array, and results return to their field in issue order.
module fst_me_issue
  import fst_pkg::*;
  import fst_me_pkg::*;
  import fst_me_op_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Field engines
    input  logic    [NUM_FIELDS-1:0] i_op_valid,
    input  fst_op_t                  i_op      [NUM_FIELDS],
    output logic    [NUM_FIELDS-1:0] o_op_grant,

    // Search window reads
    output logic           o_swin_rd_valid,
    output fst_swin_req_t  o_swin_rd_req,
    input  logic           i_swin_rd_valid,
    input  fst_swin_data_t i_swin_rd_data,

    // SAD array
    output logic                     o_sad_valid,
    output fst_blk_t                 o_sad_cur,
    output fst_blk_t                 o_sad_cand,
    output fst_sad_tag_t             o_sad_tag,
    input  logic                     i_sad_valid,
    input  logic         [SAD_W-1:0] i_sad,
    input  fst_sad_tag_t             i_sad_tag,

    // Results to the fields
    output logic          [NUM_FIELDS-1:0] o_res_valid,
    output fst_cand_res_t                  o_res,

    output logic o_busy
);

  localparam int unsigned RES_DEPTH = 8;
  localparam int unsigned RES_LEVEL_W = $clog2(RES_DEPTH + 1);

  typedef struct packed {
    logic valid;
    fst_field_e field;
    fst_op_t op;
  } stage_t;

  typedef struct packed {
    fst_sad_tag_t tag;
    fst_field_e field;
    fst_ofs2_t vec;
  } pending_t;

  // Arbiter
  logic prio_r;
  fst_field_e pick;
  logic pick_valid;

  always_comb begin
    pick = fst_field_e'(prio_r);
    if (!i_op_valid[prio_r]) begin
      pick = fst_field_e'(!prio_r);
    end
  end

  assign pick_valid = |i_op_valid;
  always_comb begin
    o_op_grant = '0;
    o_op_grant[pick] = pick_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= 1'b0;
    end else if (pick_valid) begin
      prio_r <= !pick;
    end
  end

  // Issue register and the window read
  stage_t issue_r;
  stage_t pipe_r[SWIN_RD_LAT];
  stage_t data_stage;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r.valid <= 1'b0;
    end else begin
      issue_r.valid <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      issue_r.field <= pick;
      issue_r.op <= i_op[pick];
    end
  end

  assign o_swin_rd_valid = issue_r.valid && issue_r.op.kind != OP_HALF;
  assign o_swin_rd_req.plane = issue_r.op.plane;
  assign o_swin_rd_req.x = issue_r.op.x;
  assign o_swin_rd_req.y = issue_r.op.y;

  // Operations wait out the read latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SWIN_RD_LAT; s++) begin
        pipe_r[s] <= '0;
      end
    end else begin
      pipe_r[0] <= issue_r;
      for (int s = 1; s < SWIN_RD_LAT; s++) begin
        pipe_r[s] <= pipe_r[s-1];
      end
    end
  end

  assign data_stage = pipe_r[SWIN_RD_LAT-1];

  // Source blocks
  fst_blk_t src_r[NUM_FIELDS];
  fst_blk_t window_block;

  always_comb begin
    for (int j = 0; j < BLK; j++) begin
      for (int i = 0; i < BLK; i++) begin
        window_block[BLK*j+i] = i_swin_rd_data[j][i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_stage.valid && data_stage.op.kind == OP_SRC) begin
      src_r[data_stage.field] <= window_block;
    end
  end

  // Refinement regions and half-sample candidates
  fst_blk_t half_block;

  fst_me_refine u_refine (
      .i_clk      (i_clk),
      .i_wr_top   (data_stage.valid && data_stage.op.kind == OP_REGION_TOP),
      .i_wr_bottom(data_stage.valid && data_stage.op.kind == OP_REGION_BOTTOM),
      .i_wr_field (data_stage.field),
      .i_wr_data  (i_swin_rd_data),
      .i_field    (data_stage.field),
      .i_shift_x  (data_stage.op.shift_x),
      .i_shift_y  (data_stage.op.shift_y),
      .i_frac_x   (data_stage.op.frac_x),
      .i_frac_y   (data_stage.op.frac_y),
      .o_cand     (half_block)
  );

  // Candidates into the SAD array
  logic cand_now;
  logic sad_valid_r;
  fst_blk_t sad_cur_r;
  fst_blk_t sad_cand_r;
  fst_sad_tag_t tag_r;

  assign cand_now = data_stage.valid
      && (data_stage.op.kind == OP_CAND || data_stage.op.kind == OP_HALF);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sad_valid_r <= 1'b0;
      tag_r <= '0;
    end else begin
      sad_valid_r <= cand_now;
      if (cand_now) begin
        tag_r <= tag_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_now) begin
      sad_cur_r  <= src_r[data_stage.field];
      sad_cand_r <= (data_stage.op.kind == OP_HALF) ? half_block : window_block;
    end
  end

  // The tag of a candidate is taken when it enters the array
  fst_sad_tag_t sad_tag_r;
  fst_ofs2_t sad_vec_r;
  fst_field_e sad_field_r;

  always_ff @(posedge i_clk) begin
    if (cand_now) begin
      sad_tag_r   <= tag_r;
      sad_vec_r   <= data_stage.op.vec;
      sad_field_r <= data_stage.field;
    end
  end

  assign o_sad_valid = sad_valid_r;
  assign o_sad_cur   = sad_cur_r;
  assign o_sad_cand  = sad_cand_r;
  assign o_sad_tag   = sad_tag_r;

  // Candidates in the array, oldest first
  pending_t pend_in;
  pending_t pend_head;
  logic pend_full;
  logic pend_empty;
  logic pend_valid;
  logic [RES_LEVEL_W-1:0] pend_level;

  assign pend_in = '{tag: sad_tag_r, field: sad_field_r, vec: sad_vec_r};

  fst_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(RES_DEPTH)
  ) u_pending (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (sad_valid_r),
      .i_wdata(pend_in),
      .o_full (pend_full),
      .i_pop  (i_sad_valid),
      .o_rdata(pend_head),
      .o_empty(pend_empty),
      .o_valid(pend_valid),
      .o_level(pend_level)
  );

  // Results go straight to their field so the next round can start a cycle earlier
  always_comb begin
    o_res_valid = '0;
    o_res_valid[pend_head.field] = i_sad_valid;
  end
  assign o_res.vec = pend_head.vec;
  assign o_res.sad = i_sad;

  logic in_flight;
  always_comb begin
    in_flight = issue_r.valid || sad_valid_r;
    for (int s = 0; s < SWIN_RD_LAT; s++) begin
      in_flight = in_flight || pipe_r[s].valid;
    end
  end
  assign o_busy = in_flight || !pend_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{pend_level, pend_full};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  logic swin_expected;
  logic [SAD_LAT-1:0] sad_sent_r;
  assign swin_expected = data_stage.valid && data_stage.op.kind != OP_HALF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sad_sent_r <= '0;
    end else begin
      sad_sent_r <= {sad_sent_r[SAD_LAT-2:0], o_sad_valid};
    end
  end

  a_sad_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sad_valid == sad_sent_r[SAD_LAT-1]);

  a_swin_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swin_rd_valid == swin_expected);
  a_sad_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sad_valid |-> pend_valid);
  a_sad_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sad_valid |-> i_sad_tag == pend_head.tag);
  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sad_valid_r |-> !pend_full);
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_op_grant));
`endif

endmodule
