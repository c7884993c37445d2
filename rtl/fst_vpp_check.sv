// Consistency check and records of one block row. The median rows of both fields, each block
// with its raw SAD, are kept in one ring RAM per field. A block takes two cycles. On an even
// cycle we read the block's own medians, and three cycles later, on an odd cycle, each field's
// median at the block where the other field's vector lands. The class, confidences and both
// records follow.
module fst_vpp_check
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    parameter  bit          BIDIR_EN  = 1'b1,
    parameter  int unsigned MAX_WIDTH = 3840,
    parameter  int unsigned RING_ROWS = 8,
    localparam int unsigned RING_W    = $clog2(RING_ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pair
    input logic [BCOL_W-1:0] i_last_col,
    input logic [BROW_W-1:0] i_last_row,

    // Median rows
    input logic                    i_med_valid,
    input logic       [RING_W-1:0] i_med_slot,
    input logic       [BCOL_W-1:0] i_med_col,
    input fst_vcomp_t              i_fwd_vx,
    input fst_vcomp_t              i_fwd_vy,
    input fst_raw_cost_t           i_fwd_raw,
    input fst_vcomp_t              i_bwd_vx,
    input fst_vcomp_t              i_bwd_vy,
    input fst_raw_cost_t           i_bwd_raw,

    // Record row
    input  logic              i_row_start,
    input  logic [BROW_W-1:0] i_row,
    input  logic              i_line_ok,
    output logic              o_line_open,

    // Records
    output logic                        o_rec_valid,
    output logic           [BCOL_W-1:0] o_rec_col,
    output fst_field_rec_t              o_fwd_rec,
    output fst_field_rec_t              o_bwd_rec,
    output logic                        o_busy
);

  localparam int unsigned MAX_COLS = MAX_WIDTH / BLOCK_SIZE;
  localparam int unsigned MED_DEPTH = RING_ROWS * MAX_COLS;
  localparam int unsigned MED_AW = $clog2(MED_DEPTH);
  localparam int unsigned LINE_RECS = LINE_BYTES / 4;
  localparam int unsigned REC_IDX_W = $clog2(LINE_RECS);
  localparam int unsigned STEP_W = VEC_W - 3;
  localparam int unsigned POS_W = BCOL_W + 2;
  localparam int unsigned REACH_ROWS = (MAX_RANGE_Y + BLOCK_SIZE / 2) / BLOCK_SIZE;

  typedef struct packed {
    fst_vcomp_t vy;
    fst_vcomp_t vx;
  } vec_t;

  typedef struct packed {
    fst_raw_cost_t raw;
    vec_t vec;
  } entry_t;

  typedef struct packed {
    logic [BROW_W-1:0] row;
    logic [BCOL_W-1:0] col;
  } block_t;

  function automatic logic [MED_AW-1:0] med_addr(input logic [RING_W-1:0] slot,
                                                 input logic [BCOL_W-1:0] col);
    return MED_AW'(slot) * MED_AW'(MAX_COLS) + MED_AW'(col);
  endfunction

  // Block position plus (v + 8) >> 4, clamped to 0..last
  function automatic logic [BCOL_W-1:0] land(input logic [BCOL_W-1:0] pos, input fst_vcomp_t v,
                                             input logic [BCOL_W-1:0] last);
    logic signed [VEC_W:0] rounded;
    logic signed [STEP_W-1:0] step;
    logic signed [POS_W-1:0] target;
    rounded = (VEC_W + 1)'(v) + (VEC_W + 1)'(BLOCK_SIZE / 2);
    step = STEP_W'(rounded >>> 4);
    target = $signed(POS_W'(pos)) + POS_W'(step);
    if (target < 0) begin
      return '0;
    end else if (target > $signed(POS_W'(last))) begin
      return last;
    end
    return BCOL_W'(target);
  endfunction

  // |own + other| <= 4 under L1
  function automatic logic agrees(input vec_t own, input vec_t other);
    logic signed [VEC_W:0] sum_x;
    logic signed [VEC_W:0] sum_y;
    logic [VEC_W:0] mag_x;
    logic [VEC_W:0] mag_y;
    sum_x = (VEC_W + 1)'(own.vx) + (VEC_W + 1)'(other.vx);
    sum_y = (VEC_W + 1)'(own.vy) + (VEC_W + 1)'(other.vy);
    mag_x = sum_x[VEC_W] ? -sum_x : sum_x;
    mag_y = sum_y[VEC_W] ? -sum_y : sum_y;
    return ((VEC_W + 2)'(mag_x) + (VEC_W + 2)'(mag_y)) <= (VEC_W + 2)'(CONS_TOL);
  endfunction

  // 255 - min(255, sad >> 4)
  function automatic logic [7:0] base_confidence(input logic [SAD_W-5:0] scaled);
    return (scaled >= (SAD_W - 4)'(255)) ? 8'd0 : 8'd255 - scaled[7:0];
  endfunction

  // Issue, one block every other cycle
  logic run_r;
  logic phase_r;
  logic [BROW_W-1:0] row_r;
  logic [BCOL_W-1:0] col_r;
  logic issue;

  assign issue = run_r && !phase_r && ((col_r[REC_IDX_W-1:0] != '0) || i_line_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b0;
      phase_r <= 1'b0;
      col_r   <= '0;
    end else begin
      phase_r <= !phase_r;
      if (i_row_start) begin
        run_r <= 1'b1;
        col_r <= '0;
      end else if (issue) begin
        col_r <= col_r + 1'b1;
        if (col_r == i_last_col) begin
          run_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_start) begin
      row_r <= i_row;
    end
  end

  assign o_line_open = issue && (col_r[REC_IDX_W-1:0] == '0);

  // Median rings
  logic valid1_r;
  logic valid2_r;
  logic valid3_r;
  logic valid4_r;
  logic valid5_r;
  block_t fwd_land3_r;
  block_t bwd_land3_r;
  logic [MED_AW-1:0] own_addr;
  logic [MED_AW-1:0] med_waddr;
  entry_t fwd_rdata;
  entry_t bwd_rdata;

  assign own_addr  = med_addr(RING_W'(row_r), col_r);
  assign med_waddr = med_addr(i_med_slot, i_med_col);

  fst_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(MED_DEPTH)
  ) u_fwd_ring (
      .i_clk  (i_clk),
      .i_we   (i_med_valid),
      .i_waddr(med_waddr),
      .i_wdata({i_fwd_raw, i_fwd_vy, i_fwd_vx}),
      .i_re   (issue || (BIDIR_EN && valid3_r)),
      .i_raddr(valid3_r ? med_addr(RING_W'(bwd_land3_r.row), bwd_land3_r.col) : own_addr),
      .o_rdata(fwd_rdata)
  );

  if (BIDIR_EN) begin : g_bwd_ring
    fst_ram_1r1w #(
        .WIDTH($bits(entry_t)),
        .DEPTH(MED_DEPTH)
    ) u_bwd_ring (
        .i_clk  (i_clk),
        .i_we   (i_med_valid),
        .i_waddr(med_waddr),
        .i_wdata({i_bwd_raw, i_bwd_vy, i_bwd_vx}),
        .i_re   (issue || valid3_r),
        .i_raddr(valid3_r ? med_addr(RING_W'(fwd_land3_r.row), fwd_land3_r.col) : own_addr),
        .o_rdata(bwd_rdata)
    );
  end else begin : g_no_bwd_ring
    logic unused;
    assign unused = ^{i_bwd_vx, i_bwd_vy, i_bwd_raw, fwd_land3_r};
    assign bwd_rdata = '0;
  end

  // Own medians and confidences
  logic [BCOL_W-1:0] col1_r;
  logic [BCOL_W-1:0] col2_r;
  vec_t fwd2_r;
  vec_t bwd2_r;
  logic [7:0] fwd_conf2_r;
  logic [7:0] bwd_conf2_r;
  logic static2_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      col1_r <= col_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      fwd2_r <= fwd_rdata.vec;
      bwd2_r <= bwd_rdata.vec;
      fwd_conf2_r <= base_confidence(fwd_rdata.raw.sad[SAD_W-1:4]);
      bwd_conf2_r <= base_confidence(bwd_rdata.raw.sad[SAD_W-1:4]);
      static2_r <= fwd_rdata.raw.static_block;
      col2_r <= col1_r;
    end
  end

  // Landing blocks of both medians in the other field
  logic [BCOL_W-1:0] col3_r;
  vec_t fwd3_r;
  vec_t bwd3_r;
  logic [7:0] fwd_conf3_r;
  logic [7:0] bwd_conf3_r;
  logic static3_r;

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      fwd_land3_r.col <= land(col2_r, fwd2_r.vx, i_last_col);
      fwd_land3_r.row <= land(row_r, fwd2_r.vy, i_last_row);
      bwd_land3_r.col <= land(col2_r, bwd2_r.vx, i_last_col);
      bwd_land3_r.row <= land(row_r, bwd2_r.vy, i_last_row);
      fwd3_r <= fwd2_r;
      bwd3_r <= bwd2_r;
      fwd_conf3_r <= fwd_conf2_r;
      bwd_conf3_r <= bwd_conf2_r;
      static3_r <= static2_r;
      col3_r <= col2_r;
    end
  end

  // Landing reads, block carried along
  logic [BCOL_W-1:0] col4_r;
  vec_t fwd4_r;
  vec_t bwd4_r;
  logic [7:0] fwd_conf4_r;
  logic [7:0] bwd_conf4_r;
  logic static4_r;

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      fwd4_r <= fwd3_r;
      bwd4_r <= bwd3_r;
      fwd_conf4_r <= fwd_conf3_r;
      bwd_conf4_r <= bwd_conf3_r;
      static4_r <= static3_r;
      col4_r <= col3_r;
    end
  end

  // Landing medians
  logic [BCOL_W-1:0] col5_r;
  vec_t fwd5_r;
  vec_t bwd5_r;
  vec_t fwd_at_bwd5_r;
  vec_t bwd_at_fwd5_r;
  logic [7:0] fwd_conf5_r;
  logic [7:0] bwd_conf5_r;
  logic static5_r;

  always_ff @(posedge i_clk) begin
    if (valid4_r) begin
      fwd_at_bwd5_r <= fwd_rdata.vec;
      bwd_at_fwd5_r <= bwd_rdata.vec;
      fwd5_r <= fwd4_r;
      bwd5_r <= bwd4_r;
      fwd_conf5_r <= fwd_conf4_r;
      bwd_conf5_r <= bwd_conf4_r;
      static5_r <= static4_r;
      col5_r <= col4_r;
    end
  end

  // Both fields carry the static bit of B's statistics, so the forward copy is used
  logic unused_raw;
  assign unused_raw = ^{fwd_rdata.raw.sad[3:0], bwd_rdata.raw.sad[3:0], bwd_rdata.raw.static_block};

  // Class and records
  logic fwd_ok;
  logic bwd_ok;
  fst_class_e cls;

  assign fwd_ok = agrees(fwd5_r, bwd_at_fwd5_r);
  assign bwd_ok = agrees(bwd5_r, fwd_at_bwd5_r);

  always_comb begin
    if (!BIDIR_EN || (fwd_ok && bwd_ok)) begin
      cls = CLASS_NORMAL;
    end else if (bwd_ok) begin
      cls = CLASS_COVERED;
    end else if (fwd_ok) begin
      cls = CLASS_UNCOVERED;
    end else begin
      cls = CLASS_UNRELIABLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid5_r) begin
      o_fwd_rec.vx <= fwd5_r.vx;
      o_fwd_rec.vy <= fwd5_r.vy;
      o_fwd_rec.cls <= cls;
      o_fwd_rec.zero <= '0;
      o_fwd_rec.static_block <= static5_r;
      o_fwd_rec.confidence <= (cls == CLASS_UNRELIABLE) ? fwd_conf5_r >> 1 : fwd_conf5_r;
      o_bwd_rec.vx <= bwd5_r.vx;
      o_bwd_rec.vy <= bwd5_r.vy;
      o_bwd_rec.cls <= cls;
      o_bwd_rec.zero <= '0;
      o_bwd_rec.static_block <= static5_r;
      o_bwd_rec.confidence <= (cls == CLASS_UNRELIABLE) ? bwd_conf5_r >> 1 : bwd_conf5_r;
      o_rec_col <= col5_r;
    end
  end

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
      valid5_r <= 1'b0;
      o_rec_valid <= 1'b0;
    end else begin
      valid1_r <= issue;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
      valid5_r <= valid4_r;
      o_rec_valid <= valid5_r;
    end
  end

  assign o_busy = run_r || valid1_r || valid2_r || valid3_r || valid4_r || valid5_r || o_rec_valid;

`ifndef SYNTHESIS
  a_row_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_start |-> !o_busy);
  a_med_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_med_valid |-> !o_busy);
  // Own reads take even cycles and landing reads odd ones, so the ring ports never collide
  a_read_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && valid3_r));
  a_one_block_per_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |=> !issue);
  if (BIDIR_EN) begin : g_bidir_checks
    // Landing rows stay within the median rows kept in the ring
    a_landing_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid3_r |-> fwd_land3_r.row + BROW_W'(REACH_ROWS) >= row_r
            && fwd_land3_r.row <= row_r + BROW_W'(REACH_ROWS)
            && bwd_land3_r.row + BROW_W'(REACH_ROWS) >= row_r
            && bwd_land3_r.row <= row_r + BROW_W'(REACH_ROWS));
  end else begin : g_fwd_checks
    a_normal_without_bwd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rec_valid |-> o_fwd_rec.cls == CLASS_NORMAL);
  end
`endif

endmodule
