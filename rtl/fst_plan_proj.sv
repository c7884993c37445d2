// Projector of the planner. Source block rows of the field are projected onto the output
// block grid into a landing buffer of four block rows, keeping per output block the best
// block by confidence, then length, then raster order. An output block row is finalized
// once the next source row has been projected: it takes its winner, or the co-located block
// for a hole, scales the vector to displacements, chooses the mode and writes the plan row.
// Projection and finalization alternate by rows, one block every few cycles, which is far
// ahead of the 64 output beats that every block row of a block costs.
module fst_plan_proj
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter bit BIDIR_EN = 1'b1,
    parameter int unsigned MAX_COLS = 240,
    localparam int unsigned COL_W = $clog2(MAX_COLS),
    localparam int unsigned CNT_W = SIZE_W - 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame
    input  logic                    i_start,
    input  logic      [PHASE_W-1:0] i_phase,
    input  logic      [  PHASE_W:0] i_weight_a,
    input  logic      [  PHASE_W:0] i_weight_b,
    input  logic                    i_backward,
    input  logic      [ SIZE_W-1:0] i_width,
    input  logic      [ SIZE_W-1:0] i_height,
    input  logic      [  CNT_W-1:0] i_cols,
    input  logic      [  CNT_W-1:0] i_rows,
    input  fst_mode_e               i_policy,
    input  logic      [        7:0] i_conf_thresh,
    input  logic                    i_skip_static,
    output logic                    o_busy,

    // Block records in raster order
    input  logic        i_blk_valid,
    output logic        o_blk_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 23:19 of a field record are zero
    input  logic [31:0] i_blk,
    /* verilator lint_on UNUSEDSIGNAL */

    // Plan rows
    input  logic      [CNT_W-1:0] i_emitted,
    output logic      [CNT_W-1:0] o_finished,
    output logic                  o_plan_we,
    output logic      [      1:0] o_plan_slot,
    output logic      [COL_W-1:0] o_plan_col,
    output fst_vec_t              o_plan_vec,
    output fst_mode_e             o_plan_mode,
    output fst_side_e             o_plan_side,
    output logic                  o_plan_colo,
    output logic                  o_plan_copy
);

  // A block lands at most BACK rows above and AHEAD rows below its own row. Without the
  // backward field the forward vectors are scaled by up to a whole alpha, so the reach and the
  // landing buffer double.
  localparam int unsigned BACK = BIDIR_EN ? 1 : 3;
  localparam int unsigned AHEAD = BIDIR_EN ? 2 : 3;
  localparam int unsigned RING_W = BIDIR_EN ? 2 : 3;
  localparam int unsigned SLOT_DEPTH = 1 << COL_W;
  localparam int unsigned LAND_DEPTH = SLOT_DEPTH << RING_W;
  localparam int unsigned LAND_AW = COL_W + RING_W;
  localparam logic signed [8:0] RANGE_X = 9'(MAX_RANGE_X);
  localparam logic signed [8:0] RANGE_Y = 9'(MAX_RANGE_Y);
  localparam logic signed [DISP_W-1:0] COLO_BOUND = DISP_W'(32);

  typedef logic signed [8:0] comp_t;
  typedef logic signed [26:0] prod_t;

  // Block as kept for landing and holes; the vector is already negated for the backward field
  typedef struct packed {
    comp_t vx;
    comp_t vy;
    fst_class_e cls;
    logic [7:0] conf;
    logic static_block;
  } blk_t;

  typedef struct packed {
    logic landed;
    logic [8:0] length;
    blk_t blk;
  } land_t;

  typedef enum logic [3:0] {
    IDLE,
    CLEAR,
    NEXT,
    P_TAKE,
    P_MUL,
    P_LAND,
    P_ADDR,
    P_CMP,
    F_READ,
    F_PICK,
    F_MUL,
    F_SCALE,
    C_SPAN,
    C_GROW,
    C_DECIDE,
    F_MODE
  } state_e;

  // Tile charge of one block row
  localparam int unsigned TCOLS = (MAX_COLS + 3) / 4;
  localparam int unsigned TCOL_IDX_W = (TCOLS > 1) ? $clog2(TCOLS) : 1;
  localparam int unsigned TOTAL_W = SIZE_W + 7;
  localparam int unsigned XPOS_W = SIZE_W + 3;

  typedef logic signed [XPOS_W-1:0] xpos_t;

  typedef struct packed {
    logic [SIZE_W-1:0] top;
    logic [SIZE_W-1:0] bottom;
    logic [TCOL_IDX_W-1:0] first;
    logic [TCOL_IDX_W-1:0] last;
  } span_t;

  function automatic logic [SIZE_W-1:0] clamp_pos(input xpos_t value,
                                                  input logic [SIZE_W-1:0] size);
    if (value < 0) begin
      return '0;
    end else if (value >= $signed(XPOS_W'(size))) begin
      return size - 1'b1;
    end
    return value[SIZE_W-1:0];
  endfunction

  // Growth of a charged row range to take in [top, bottom]; an empty range grows by its rows
  function automatic logic [SIZE_W:0] growth(
      input logic valid, input logic [SIZE_W-1:0] low, input logic [SIZE_W-1:0] high,
      input logic [SIZE_W-1:0] top, input logic [SIZE_W-1:0] bottom);
    logic [SIZE_W:0] above;
    logic [SIZE_W:0] below;
    if (!valid) begin
      return (SIZE_W + 1)'(bottom - top) + 1'b1;
    end
    above = (top < low) ? (SIZE_W + 1)'(low - top) : '0;
    below = (bottom > high) ? (SIZE_W + 1)'(bottom - high) : '0;
    return above + below;
  endfunction

  function automatic comp_t limit(input logic signed [7:0] value, input comp_t range);
    comp_t wide;
    wide = comp_t'(value);
    if (wide > range) begin
      return range;
    end else if (wide < -range) begin
      return -range;
    end
    return wide;
  endfunction

  function automatic logic [8:0] magnitude(input comp_t value);
    return (value < 0) ? 9'(-value) : 9'(value);
  endfunction

  // Product of a vector component and a 17-bit phase weight
  function automatic prod_t scale(input comp_t value, input logic [16:0] weight);
    return prod_t'(value) * prod_t'({1'b0, weight});
  endfunction

  state_e state_r;
  logic [CNT_W-1:0] cols_r;
  logic [CNT_W-1:0] rows_r;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W:0] weight_a_r;
  logic [PHASE_W:0] weight_b_r;
  logic backward_r;
  fst_mode_e policy_r;
  logic [7:0] thresh_r;
  logic skip_static_r;
  logic [CNT_W-1:0] projected_r;
  logic [CNT_W-1:0] finished_r;
  logic [COL_W-1:0] col_r;
  logic [LAND_AW-1:0] clear_addr_r;
  logic last_col;
  logic can_project;
  logic can_finish;

  // Landing buffer and co-located blocks
  logic land_we;
  logic [LAND_AW-1:0] land_waddr;
  land_t land_wdata;
  logic land_re;
  logic [LAND_AW-1:0] land_raddr;
  land_t land_rdata;
  logic colo_we;
  logic colo_re;
  blk_t colo_rdata;

  // Projection path
  blk_t blk_r;
  comp_t land_vx_r;
  comp_t land_vy_r;
  prod_t prod_x_r;
  prod_t prod_y_r;
  logic signed [CNT_W+1:0] out_col_r;
  logic signed [CNT_W+1:0] out_row_r;
  logic land_ok_r;
  logic [LAND_AW-1:0] land_addr_r;
  logic wins;

  // Finalization path
  /* verilator lint_off UNUSEDSIGNAL */
  // Copies take the static bit of the block at the output block's own position, not the winner's
  blk_t pick_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic colo_static_r;
  logic zero_r;
  prod_t prod_ax_r;
  prod_t prod_ay_r;
  prod_t prod_bx_r;
  prod_t prod_by_r;
  fst_vec_t vec_r;
  logic [SIZE_W-1:0] width_r;
  logic [SIZE_W-1:0] height_r;

  // Tile charge state
  logic [1:0] try_r;
  fst_vec_t cand;
  logic cand_zero;
  fst_vec_t left_vec_r;
  logic left_zero_r;
  span_t [1:0] span_r;
  logic [1:0][TCOLS-1:0] charged_r;
  logic [1:0][TCOLS-1:0][SIZE_W-1:0] low_r;
  logic [1:0][TCOLS-1:0][SIZE_W-1:0] high_r;
  logic [1:0][TOTAL_W-1:0] total_r;
  logic [1:0][SIZE_W+1:0] charge_r;
  logic [TOTAL_W-1:0] cap_r;
  logic over;

  assign last_col = col_r == COL_W'(cols_r - 1'b1);
  assign can_project = projected_r < rows_r && (CNT_W + 1)'(finished_r) + (CNT_W + 1)'(
      (1 << RING_W) - 1 - AHEAD) >= (CNT_W + 1)'(projected_r);
  assign can_finish = finished_r < rows_r && ((CNT_W + 1)'(projected_r) >= (CNT_W + 1)'(
      finished_r) + (CNT_W + 1)'(BACK + 1) || projected_r == rows_r) && (CNT_W + 1)'(i_emitted) + (CNT_W + 1)'(2) >= (CNT_W + 1)'(
      finished_r);
  assign o_busy = state_r != IDLE;
  assign o_finished = finished_r;
  assign o_blk_ready = state_r == P_TAKE;

  // Sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
    end else begin
      case (state_r)
        IDLE: if (i_start) state_r <= CLEAR;
        CLEAR: if (clear_addr_r == LAND_AW'(LAND_DEPTH - 1)) state_r <= NEXT;
        NEXT: begin
          if (can_project) begin
            state_r <= P_TAKE;
          end else if (can_finish) begin
            state_r <= F_READ;
          end else if (finished_r == rows_r) begin
            state_r <= IDLE;
          end
        end
        P_TAKE: if (i_blk_valid) state_r <= P_MUL;
        P_MUL: state_r <= P_LAND;
        P_LAND: state_r <= P_ADDR;
        P_ADDR: state_r <= P_CMP;
        P_CMP: state_r <= last_col ? NEXT : P_TAKE;
        F_READ: state_r <= F_PICK;
        F_PICK: state_r <= F_MUL;
        F_MUL: state_r <= F_SCALE;
        F_SCALE: state_r <= C_SPAN;
        C_SPAN: state_r <= C_GROW;
        C_GROW: state_r <= C_DECIDE;
        C_DECIDE: state_r <= (over && try_r != 2'd2) ? C_SPAN : F_MODE;
        F_MODE: state_r <= last_col ? NEXT : F_READ;
        default: state_r <= IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      projected_r <= '0;
      finished_r <= '0;
      col_r <= '0;
      clear_addr_r <= '0;
    end else begin
      if (state_r == IDLE && i_start) begin
        projected_r  <= '0;
        finished_r   <= '0;
        clear_addr_r <= '0;
      end
      if (state_r == CLEAR) begin
        clear_addr_r <= clear_addr_r + 1'b1;
      end
      if (state_r == NEXT) begin
        col_r <= '0;
      end
      if (state_r == P_CMP || state_r == F_MODE) begin
        col_r <= col_r + 1'b1;
      end
      if (state_r == P_CMP && last_col) begin
        projected_r <= projected_r + 1'b1;
      end
      if (state_r == F_MODE && last_col) begin
        finished_r <= finished_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == IDLE && i_start) begin
      cols_r <= i_cols;
      width_r <= i_width;
      height_r <= i_height;
      cap_r <= TOTAL_W'(34 * ((32'(i_width) + 63) >> 6));
      rows_r <= i_rows;
      phase_r <= i_phase;
      weight_a_r <= i_weight_a;
      weight_b_r <= i_weight_b;
      backward_r <= i_backward;
      policy_r <= i_policy;
      thresh_r <= i_conf_thresh;
      skip_static_r <= i_skip_static;
    end
  end

  // Source block, with vectors held inside the largest search range. Under policy 6 every
  // vector is zero and the field gives only the static bits.
  always_ff @(posedge i_clk) begin
    if (state_r == P_TAKE && i_blk_valid) begin
      comp_t vx;
      comp_t vy;
      vx = (policy_r == MODE_BLEND) ? '0 : limit(i_blk[7:0], RANGE_X);
      vy = (policy_r == MODE_BLEND) ? '0 : limit(i_blk[15:8], RANGE_Y);
      land_vx_r  <= vx;
      land_vy_r  <= vy;
      blk_r.vx   <= backward_r ? -vx : vx;
      blk_r.vy   <= backward_r ? -vy : vy;
      blk_r.cls  <= fst_class_e'(i_blk[17:16]);
      blk_r.conf <= i_blk[31:24];
      blk_r.static_block <= i_blk[18];
    end
  end

  // Landing point, with 1 - alpha for the backward field
  always_ff @(posedge i_clk) begin
    logic [16:0] weight;
    logic signed [CNT_W+5:0] land_x;
    logic signed [CNT_W+5:0] land_y;
    weight = backward_r ? 17'h10000 - 17'(phase_r) : 17'(phase_r);
    if (state_r == P_MUL) begin
      prod_x_r <= scale(land_vx_r, weight);
      prod_y_r <= scale(land_vy_r, weight);
    end
    if (state_r == P_LAND) begin
      land_x = (CNT_W + 6)'(signed'({1'b0, col_r, 4'h8})) + (CNT_W + 6)'((prod_x_r + 27'sh8000) >>> 16);
      land_y = (CNT_W + 6)'(signed'({1'b0, projected_r, 4'h8})) + (CNT_W + 6)'((prod_y_r + 27'sh8000) >>> 16);
      out_col_r <= (CNT_W + 2)'(land_x >>> 4);
      out_row_r <= (CNT_W + 2)'(land_y >>> 4);
    end
    if (state_r == P_ADDR) begin
      land_ok_r <= out_col_r >= 0 && out_col_r < $signed(
          (CNT_W + 2)'(cols_r)
      ) && out_row_r >= 0 && out_row_r < $signed(
          (CNT_W + 2)'(rows_r)
      );
      land_addr_r <= {out_row_r[RING_W-1:0], out_col_r[COL_W-1:0]};
    end
  end

  // Earlier blocks keep ties, so a later block needs a strictly better confidence or length
  always_comb begin
    logic [8:0] length;
    length = magnitude(blk_r.vx) + magnitude(blk_r.vy);
    wins = !land_rdata.landed || blk_r.conf > land_rdata.blk.conf
        || (blk_r.conf == land_rdata.blk.conf && length < land_rdata.length);
  end

  // Landing buffer ports
  always_comb begin
    land_we = 1'b0;
    land_waddr = land_addr_r;
    land_wdata = '0;
    land_re = 1'b0;
    land_raddr = land_addr_r;
    case (state_r)
      CLEAR: begin
        land_we = 1'b1;
        land_waddr = clear_addr_r;
      end
      P_ADDR: begin
        land_re = 1'b1;
        land_raddr = {out_row_r[RING_W-1:0], out_col_r[COL_W-1:0]};
      end
      P_CMP: begin
        land_we = land_ok_r && wins;
        land_wdata.landed = 1'b1;
        land_wdata.length = magnitude(blk_r.vx) + magnitude(blk_r.vy);
        land_wdata.blk = blk_r;
      end
      F_READ: begin
        land_re = 1'b1;
        land_raddr = {finished_r[RING_W-1:0], col_r};
      end
      F_PICK: begin
        // Clear behind the read, so the slot is empty when it comes round again
        land_we = 1'b1;
        land_waddr = {finished_r[RING_W-1:0], col_r};
      end
      default: ;
    endcase
  end

  assign colo_we = state_r == P_MUL;
  assign colo_re = state_r == F_READ;

  fst_ram_1r1w #(
      .WIDTH($bits(land_t)),
      .DEPTH(LAND_DEPTH)
  ) u_land (
      .i_clk  (i_clk),
      .i_we   (land_we),
      .i_waddr(land_waddr),
      .i_wdata(land_wdata),
      .i_re   (land_re),
      .i_raddr(land_raddr),
      .o_rdata(land_rdata)
  );

  fst_ram_1r1w #(
      .WIDTH($bits(blk_t)),
      .DEPTH(LAND_DEPTH)
  ) u_colo (
      .i_clk  (i_clk),
      .i_we   (colo_we),
      .i_waddr({projected_r[RING_W-1:0], col_r}),
      .i_wdata(blk_r),
      .i_re   (colo_re),
      .i_raddr({finished_r[RING_W-1:0], col_r}),
      .o_rdata(colo_rdata)
  );

  // Winner or hole, scaled to displacements toward A and B with the faded weights
  always_ff @(posedge i_clk) begin
    if (state_r == F_PICK) begin
      pick_r <= land_rdata.landed ? land_rdata.blk : colo_rdata;
      colo_static_r <= colo_rdata.static_block;
    end
    if (state_r == F_MUL) begin
      prod_ax_r <= scale(pick_r.vx, weight_a_r);
      prod_ay_r <= scale(pick_r.vy, weight_a_r);
      prod_bx_r <= scale(pick_r.vx, weight_b_r);
      prod_by_r <= scale(pick_r.vy, weight_b_r);
    end
    if (state_r == F_SCALE) begin
      vec_r.ax <= -DISP_W'((prod_ax_r + 27'sd2048) >>> 12);
      vec_r.ay <= -DISP_W'((prod_ay_r + 27'sd2048) >>> 12);
      vec_r.bx <= DISP_W'((prod_bx_r + 27'sd2048) >>> 12);
      vec_r.by <= DISP_W'((prod_by_r + 27'sd2048) >>> 12);
    end
    if (state_r == F_SCALE) begin
      zero_r <= pick_r.vx == '0 && pick_r.vy == '0;
    end
    if (state_r == C_DECIDE && !(over && try_r != 2'd2)) begin
      vec_r  <= cand;
      zero_r <= cand_zero;
    end
  end

  // Tile charge: the block's own vector, else its left neighbour's, else zero. The zero
  // vector is always taken.
  always_comb begin
    case (try_r)
      2'd0: begin
        cand = vec_r;
        cand_zero = zero_r;
      end
      2'd1: begin
        cand = left_vec_r;
        cand_zero = left_zero_r;
      end
      default: begin
        cand = '0;
        cand_zero = 1'b1;
      end
    endcase
  end

  always_comb begin
    over = 1'b0;
    for (int side = 0; side < 2; side++) begin
      if (total_r[side] + TOTAL_W'(charge_r[side]) > cap_r) begin
        over = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == NEXT) begin
      try_r <= '0;
    end else if (state_r == C_DECIDE) begin
      try_r <= (over && try_r != 2'd2) ? ((col_r == '0 || try_r == 2'd1) ? 2'd2 : 2'd1) : 2'd0;
    end
    if (state_r == C_SPAN) begin
      for (int side = 0; side < 2; side++) begin
        fst_disp_t dx;
        fst_disp_t dy;
        xpos_t left;
        xpos_t right;
        xpos_t top;
        xpos_t bottom;
        xpos_t last_line;
        dx = (side == 1) ? cand.bx : cand.ax;
        dy = (side == 1) ? cand.by : cand.ay;
        last_line = xpos_t'({1'b0, finished_r, 4'hF});
        if (last_line >= $signed(XPOS_W'(height_r))) begin
          last_line = $signed(XPOS_W'(height_r)) - 1'b1;
        end
        left = xpos_t'({1'b0, col_r, 4'h0}) + (xpos_t'(dx) >>> 4);
        right = xpos_t'({1'b0, col_r, 4'hF}) + (xpos_t'(dx) >>> 4) + xpos_t'(dx[3:0] != '0);
        top = xpos_t'({1'b0, finished_r, 4'h0}) + (xpos_t'(dy) >>> 4);
        bottom = last_line + (xpos_t'(dy) >>> 4) + xpos_t'(dy[3:0] != '0);
        span_r[side].top <= clamp_pos(top, height_r);
        span_r[side].bottom <= clamp_pos(bottom, height_r);
        span_r[side].first <= TCOL_IDX_W'(clamp_pos(left, width_r) >> 6);
        span_r[side].last <= TCOL_IDX_W'(clamp_pos(right, width_r) >> 6);
      end
    end
    if (state_r == C_GROW) begin
      for (int side = 0; side < 2; side++) begin
        span_t sp;
        logic [SIZE_W:0] first_growth;
        logic [SIZE_W:0] last_growth;
        sp = span_r[side];
        first_growth = growth(
          charged_r[side][sp.first],
          low_r[side][sp.first],
          high_r[side][sp.first],
          sp.top,
          sp.bottom
        );
        last_growth = growth(charged_r[side][sp.last], low_r[side][sp.last], high_r[side][sp.last],
                             sp.top, sp.bottom);
        charge_r[side] <= (SIZE_W + 2)'(first_growth) + ((sp.last != sp.first) ? (SIZE_W + 2)'(
            last_growth) : '0);
      end
    end
    if (state_r == F_MODE) begin
      left_vec_r  <= vec_r;
      left_zero_r <= zero_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_r <= '0;
    end else if (state_r == NEXT) begin
      charged_r <= '0;
    end else if (state_r == C_DECIDE && !(over && try_r != 2'd2)) begin
      for (int side = 0; side < 2; side++) begin
        charged_r[side][span_r[side].first] <= 1'b1;
        charged_r[side][span_r[side].last]  <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == NEXT) begin
      total_r <= '0;
    end else if (state_r == C_DECIDE && !(over && try_r != 2'd2)) begin
      for (int side = 0; side < 2; side++) begin
        span_t sp;
        sp = span_r[side];
        total_r[side] <= total_r[side] + TOTAL_W'(charge_r[side]);
        for (int c = 0; c < TCOLS; c++) begin
          if (TCOL_IDX_W'(c) == sp.first || TCOL_IDX_W'(c) == sp.last) begin
            if (!charged_r[side][c] || sp.top < low_r[side][c]) begin
              low_r[side][c] <= sp.top;
            end
            if (!charged_r[side][c] || sp.bottom > high_r[side][c]) begin
              high_r[side][c] <= sp.bottom;
            end
          end
        end
      end
    end
  end

  // Mode and side of the block
  always_comb begin
    fst_mode_e mode;
    fst_side_e side;
    logic near;
    mode = MODE_MCA;
    side = SIDE_BOTH;
    if (policy_r == MODE_AUTO) begin
      case (pick_r.cls)
        CLASS_COVERED: side = SIDE_A;
        CLASS_UNCOVERED: side = SIDE_B;
        CLASS_UNRELIABLE: mode = MODE_DYN_MED;
        default: mode = (pick_r.conf >= thresh_r) ? MODE_MCA : MODE_SOFT;
      endcase
    end else if (policy_r != MODE_BLEND && policy_r != MODE_REPEAT) begin
      mode = policy_r;
    end
    near = vec_r.ay >= -COLO_BOUND && vec_r.ay <= COLO_BOUND && vec_r.by >= -COLO_BOUND
        && vec_r.by <= COLO_BOUND;
    if (!near) begin
      mode = MODE_MCA;
    end
    o_plan_mode = mode;
    o_plan_side = side;
    o_plan_colo = side == SIDE_BOTH && mode != MODE_MCA;
  end

  assign o_plan_we   = state_r == F_MODE;
  assign o_plan_slot = finished_r[1:0];
  assign o_plan_col  = col_r;
  assign o_plan_vec  = vec_r;

  // Skip static blocks: the block at the output block's own position is static and the final
  // vector, not only its faded displacements, is zero
  assign o_plan_copy = skip_static_r && colo_static_r && zero_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == IDLE);
  a_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_cols != '0 && 32'(i_cols) <= MAX_COLS && i_rows != '0);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finished_r <= projected_r);
  a_plan_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_plan_we |-> (CNT_W + 1)'(i_emitted) + (CNT_W + 1)'(2) >= (CNT_W + 1)'(finished_r));
`endif

endmodule
