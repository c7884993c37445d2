// Record builder of the planner. It keeps the plans of four output block rows, walks the
// output frame in raster order one 16-pixel run at a time, and builds each record from the
// run's block, its left and right neighbours and, in the two rows next to a block edge, the
// block above or below. A neighbour whose displacements equal the block's own is left out,
// because blending with it would change nothing.
module fst_plan_emit
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter int unsigned MAX_COLS = 240,
    localparam int unsigned COL_W = $clog2(MAX_COLS),
    localparam int unsigned CNT_W = SIZE_W - 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame
    input  logic            i_start,
    input  fst_plan_frame_t i_frame,
    output logic            o_busy,

    // Plan rows
    input  logic      [CNT_W-1:0] i_finished,
    output logic      [CNT_W-1:0] o_emitted,
    input  logic                  i_plan_we,
    input  logic      [      1:0] i_plan_slot,
    input  logic      [COL_W-1:0] i_plan_col,
    input  fst_vec_t              i_plan_vec,
    input  fst_mode_e             i_plan_mode,
    input  fst_side_e             i_plan_side,
    input  logic                  i_plan_colo,
    input  logic                  i_plan_copy,

    // Plan records
    output logic          o_rec_valid,
    input  logic          i_rec_ready,
    output fst_plan_rec_t o_rec
);

  typedef struct packed {
    fst_vec_t vec;
    fst_mode_e mode;
    fst_side_e side;
    logic colo;
    logic copy;
  } plan_t;

  logic run_r;
  fst_plan_frame_t frame_r;
  logic [CNT_W-1:0] cols_r;
  logic [CNT_W-1:0] rows_r;
  logic [SIZE_W-1:0] y_r;
  logic [COL_W-1:0] col_r;
  logic pre_r;
  logic first_r;
  logic [CNT_W-1:0] emitted_r;
  logic [CNT_W-1:0] block_row;
  logic [3:0] line_in_block;
  logic last_col;
  logic last_line;
  logic row_ready;
  logic issue;
  logic rec_valid_r;
  fst_plan_rec_t rec_r;
  logic rec_hs;

  // Read in flight
  logic inflight_r;
  logic inflight_pre_r;
  logic [COL_W-1:0] inflight_col_r;
  logic [SIZE_W-1:0] inflight_y_r;
  logic inflight_first_r;
  logic inflight_vert_r;
  logic [3:0] inflight_weight_r;
  logic [1:0] own_slot_r;
  logic [1:0] vert_slot_r;

  // Window of the current line
  fst_vec_t own_vec_r;
  plan_t right_r;

  // Vertical zone of the line
  logic vert_up;
  logic vert_down;
  logic [3:0] vert_weight;
  logic [1:0] vert_slot;

  assign block_row = CNT_W'(y_r >> 4);
  assign line_in_block = y_r[3:0];
  assign last_col = col_r == COL_W'(cols_r - 1'b1);
  assign last_line = y_r == frame_r.height - 1'b1;
  assign rec_hs = rec_valid_r && i_rec_ready;
  assign row_ready = (CNT_W + 1)'(i_finished) >= (CNT_W + 1)'(block_row) + (CNT_W + 1)'(2)
      || i_finished == rows_r;
  assign issue = run_r && row_ready && !inflight_r && (pre_r || !rec_valid_r || rec_hs);
  assign o_busy = run_r || inflight_r || rec_valid_r;
  assign o_emitted = emitted_r;

  assign vert_up = line_in_block < 4'd2 && block_row != '0;
  assign vert_down = line_in_block >= 4'd14 && block_row + 1'b1 < rows_r;
  assign vert_weight = (line_in_block == 4'd0 || line_in_block == 4'd15) ? 4'd3 : 4'd1;
  assign vert_slot = vert_up ? block_row[1:0] - 1'b1 : block_row[1:0] + 1'b1;

  // Walk: a lead-in read of column 0 at each line start, then one read per run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      inflight_r <= 1'b0;
      rec_valid_r <= 1'b0;
      emitted_r <= '0;
    end else begin
      if (i_start) begin
        run_r <= 1'b1;
        emitted_r <= '0;
      end else if (issue && !pre_r && last_col && last_line) begin
        run_r <= 1'b0;
      end
      inflight_r <= issue;
      if (inflight_r && !inflight_pre_r) begin
        rec_valid_r <= 1'b1;
      end else if (rec_hs) begin
        rec_valid_r <= 1'b0;
      end
      if (issue && !pre_r && last_col && (line_in_block == 4'hF || last_line)) begin
        emitted_r <= emitted_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      frame_r <= i_frame;
      cols_r <= CNT_W'(i_frame.width >> 4);
      rows_r <= CNT_W'((i_frame.height + 12'd15) >> 4);
      y_r <= '0;
      col_r <= '0;
      pre_r <= 1'b1;
      first_r <= 1'b1;
    end else if (issue) begin
      if (pre_r) begin
        pre_r <= 1'b0;
      end else begin
        first_r <= 1'b0;
        if (last_col) begin
          col_r <= '0;
          y_r   <= y_r + 1'b1;
          pre_r <= 1'b1;
        end else begin
          col_r <= col_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      inflight_pre_r <= pre_r;
      inflight_col_r <= col_r;
      inflight_y_r <= y_r;
      inflight_first_r <= first_r;
      inflight_vert_r <= vert_up || vert_down;
      inflight_weight_r <= vert_weight;
      own_slot_r <= block_row[1:0];
      vert_slot_r <= vert_slot;
    end
  end

  // Plan rows, one RAM per slot so the own and vertical rows are read together
  plan_t [3:0] slot_rdata;
  logic [COL_W-1:0] own_addr;
  plan_t own_rdata;
  fst_vec_t vert_vec;
  plan_t plan_wdata;

  assign own_addr   = pre_r ? col_r : col_r + 1'b1;
  assign plan_wdata = '{
      vec: i_plan_vec,
      mode: i_plan_mode,
      side: i_plan_side,
      colo: i_plan_colo,
      copy: i_plan_copy
  };

  for (genvar s = 0; s < 4; s++) begin : g_slot
    logic re;
    logic [COL_W-1:0] raddr;
    assign re = issue && ((block_row[1:0] == 2'(s) && (pre_r || !last_col))
        || ((vert_up || vert_down) && !pre_r && vert_slot == 2'(s)));
    assign raddr = (block_row[1:0] == 2'(s)) ? own_addr : col_r;

    fst_ram_1r1w #(
        .WIDTH($bits(plan_t)),
        .DEPTH(MAX_COLS)
    ) u_plan (
        .i_clk  (i_clk),
        .i_we   (i_plan_we && i_plan_slot == 2'(s)),
        .i_waddr(i_plan_col),
        .i_wdata(plan_wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(slot_rdata[s])
    );
  end

  assign own_rdata = slot_rdata[own_slot_r];


  assign vert_vec  = slot_rdata[vert_slot_r].vec;

  // Record of the run read last cycle
  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      right_r <= own_rdata;
      if (!inflight_pre_r) begin
        own_vec_r <= right_r.vec;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_r && !inflight_pre_r) begin
      logic has_right;
      logic last;
      has_right = inflight_col_r != COL_W'(cols_r - 1'b1);
      last = !has_right && inflight_y_r == frame_r.height - 1'b1;
      rec_r <= '0;
      rec_r.frame <= frame_r;
      rec_r.sof <= inflight_first_r;
      rec_r.eol <= !has_right;
      rec_r.eof <= last;
      rec_r.x <= SIZE_W'({inflight_col_r, 4'h0});
      rec_r.y <= inflight_y_r;
      rec_r.own <= right_r.vec;
      rec_r.mode <= right_r.mode;
      rec_r.side <= right_r.side;
      rec_r.colo_en <= right_r.colo;
      rec_r.copy <= right_r.copy;

      // A copied block has no zones of its own, its neighbours blend with it as usual
      if (inflight_col_r != '0 && own_vec_r != right_r.vec && !right_r.copy) begin
        rec_r.left_en <= 1'b1;
        rec_r.left <= own_vec_r;
      end
      if (has_right && own_rdata.vec != right_r.vec && !right_r.copy) begin
        rec_r.right_en <= 1'b1;
        rec_r.right <= own_rdata.vec;
      end
      if (inflight_vert_r && vert_vec != right_r.vec && !right_r.copy) begin
        rec_r.vert_en <= 1'b1;
        rec_r.vert_weight <= inflight_weight_r;
        rec_r.vert <= vert_vec;
      end
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec = rec_r;

`ifndef SYNTHESIS
  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inflight_r && !inflight_pre_r |-> !rec_valid_r || rec_hs);
  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !pre_r && (vert_up || vert_down) |-> vert_slot != block_row[1:0]);
`endif

endmodule
