// Tile cache part generator: splits each plan record into its tap beats, two parts for a
// corner beat, and turns the displacements of every lane into clamped tap rows and columns.
// It takes a frame's first record only once every part of the previous frame has been
// released, and invalidates the tags in that cycle.
module fst_tcache_parts
  import fst_pkg::*;
  import fst_plan_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Plan records
    input  logic          i_rec_valid,
    output logic          o_rec_ready,
    input  fst_plan_rec_t i_rec,

    // Frame start
    input  logic            i_open_zero,
    output logic            o_idle,
    output logic            o_invalidate,
    output fst_plan_frame_t o_frame,

    // Parts
    output logic      o_part_valid,
    input  logic      i_part_pop,
    output fst_part_t o_part
);

  localparam int unsigned RAW_W = POS_W + 4;
  localparam int unsigned PART_DEPTH = 4;

  typedef logic signed [RAW_W-1:0] raw_t;

  // Unclamped 1/16-pixel positions of one lane
  typedef struct packed {
    logic en;
    raw_t x;
    raw_t y;
  } raw_lane_t;

  typedef struct packed {
    logic sof;
    logic eol;
    logic eof;
    logic lone;
    logic corner_first;
    logic corner_second;
    logic [PIX_PER_BEAT-1:0][3:0] nbr_weight;
    logic [8:0] temporal_weight;
    fst_mode_e mode;
    fst_side_e side;
    logic nbr_en;
    logic [1:0] colo_sep;
    raw_lane_t [1:0][NUM_LANES-1:0] lane;
  } raw_part_t;

  function automatic logic [SIZE_W-1:0] clamp(input logic signed [POS_W-1:0] value,
                                              input logic [SIZE_W-1:0] size);
    if (value < 0) begin
      return '0;
    end else if (value >= $signed({2'b00, size})) begin
      return size - 1'b1;
    end
    return value[SIZE_W-1:0];
  endfunction

  // Frame settings
  fst_plan_frame_t frame_r;
  logic drained;

  // Record stage
  logic g1_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The frame settings of a record go to frame_r at its first record
  fst_plan_rec_t rec_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] beat_r;
  logic corner_second_r;
  logic g1_take;
  logic g1_emit;
  logic g1_done;
  logic g2_valid_r;
  raw_part_t g2_r;
  logic g2_take;
  raw_part_t raw;
  logic corner;
  logic part_full;
  logic part_empty;

  assign drained = !g1_valid_r && !g2_valid_r && part_empty && i_open_zero;
  assign o_rec_ready = i_rst_n && g1_take && (!i_rec.sof || drained);
  assign o_invalidate = i_rec_valid && o_rec_ready && i_rec.sof;
  assign o_idle = !g1_valid_r && !g2_valid_r && part_empty;
  assign o_frame = frame_r;

  always_ff @(posedge i_clk) begin
    if (o_invalidate) begin
      frame_r <= i_rec.frame;
    end
  end

  // Beats and corner halves of the record
  always_comb begin
    logic h_zone;
    logic v_zone;
    logic use_h;
    fst_vec_t nbr;
    logic [SIZE_W-1:0] px;
    px = rec_r.x + SIZE_W'({beat_r, 2'b00});
    h_zone = (beat_r == 2'd0 && rec_r.left_en) || (beat_r == 2'd3 && rec_r.right_en);
    v_zone = rec_r.vert_en;
    corner = h_zone && v_zone;
    use_h = h_zone && !(corner && corner_second_r);
    nbr = use_h ? ((beat_r == 2'd0) ? rec_r.left : rec_r.right) : rec_r.vert;

    raw = '0;
    raw.sof = rec_r.sof && beat_r == 2'd0;
    raw.eol = rec_r.eol && beat_r == 2'd3;
    raw.eof = rec_r.eof && beat_r == 2'd3;
    raw.lone = frame_r.lone || rec_r.copy;
    raw.corner_first = corner && !corner_second_r;
    raw.corner_second = corner && corner_second_r;
    raw.temporal_weight = frame_r.temporal_weight;
    raw.mode = rec_r.mode;
    raw.side = rec_r.side;
    raw.nbr_en = h_zone || v_zone;
    if (use_h) begin
      raw.nbr_weight = (beat_r == 2'd0) ? {4'd0, 4'd0, 4'd1, 4'd3} : {4'd3, 4'd1, 4'd0, 4'd0};
    end else if (v_zone) begin
      raw.nbr_weight = {4{rec_r.vert_weight}};
    end

    for (int side = 0; side < 2; side++) begin
      fst_disp_t own_x;
      fst_disp_t own_y;
      fst_disp_t nbr_x;
      fst_disp_t nbr_y;
      logic side_en;
      logic own_at_colo;
      own_x = (side == 1) ? rec_r.own.bx : rec_r.own.ax;
      own_y = (side == 1) ? rec_r.own.by : rec_r.own.ay;
      nbr_x = (side == 1) ? nbr.bx : nbr.ax;
      nbr_y = (side == 1) ? nbr.by : nbr.ay;
      side_en = (side == 0) || !raw.lone;
      own_at_colo = own_x >= 0 && own_x < 16 && own_y >= 0 && own_y < 16;
      raw.colo_sep[side] = side_en && (rec_r.colo_en || raw.lone) && !own_at_colo;

      raw.lane[side][LANE_OWN].en = side_en;
      raw.lane[side][LANE_OWN].x = raw_t'({px, 4'h0}) + raw_t'(own_x);
      raw.lane[side][LANE_OWN].y = raw_t'({rec_r.y, 4'h0}) + raw_t'(own_y);
      raw.lane[side][LANE_NBR].en = side_en && raw.nbr_en;
      raw.lane[side][LANE_NBR].x = raw_t'({px, 4'h0}) + raw_t'(nbr_x);
      raw.lane[side][LANE_NBR].y = raw_t'({rec_r.y, 4'h0}) + raw_t'(nbr_y);
      raw.lane[side][LANE_COLO].en = raw.colo_sep[side];
      raw.lane[side][LANE_COLO].x = raw_t'({px, 4'h0});
      raw.lane[side][LANE_COLO].y = raw_t'({rec_r.y, 4'h0});
    end
  end

  assign g1_emit = g1_valid_r && g2_take;
  assign g1_done = g1_emit && beat_r == 2'd3 && !(corner && !corner_second_r);
  assign g1_take = !g1_valid_r || g1_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_valid_r <= 1'b0;
      beat_r <= '0;
      corner_second_r <= 1'b0;
    end else begin
      if (g1_take) begin
        g1_valid_r <= i_rec_valid && o_rec_ready;
        beat_r <= '0;
        corner_second_r <= 1'b0;
      end else if (g1_emit) begin
        if (corner && !corner_second_r) begin
          corner_second_r <= 1'b1;
        end else begin
          corner_second_r <= 1'b0;
          beat_r <= beat_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rec_valid && o_rec_ready) begin
      rec_r <= i_rec;
    end
  end

  // Clamp stage
  fst_part_t part;

  assign g2_take = !g2_valid_r || !part_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g2_valid_r <= 1'b0;
    end else if (g2_take) begin
      g2_valid_r <= g1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (g1_emit) begin
      g2_r <= raw;
    end
  end

  always_comb begin
    part.sof = g2_r.sof;
    part.eol = g2_r.eol;
    part.eof = g2_r.eof;
    part.lone = g2_r.lone;
    part.corner_first = g2_r.corner_first;
    part.corner_second = g2_r.corner_second;
    part.nbr_weight = g2_r.nbr_weight;
    part.temporal_weight = g2_r.temporal_weight;
    part.mode = g2_r.mode;
    part.side = g2_r.side;
    part.nbr_en = g2_r.nbr_en;
    part.colo_sep = g2_r.colo_sep;
    for (int side = 0; side < 2; side++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        raw_lane_t src;
        logic signed [POS_W-1:0] x0;
        logic signed [POS_W-1:0] y0;
        logic [3:0] fx;
        logic [3:0] fy;
        src = g2_r.lane[side][l];
        x0 = POS_W'(src.x >>> 4);
        y0 = POS_W'(src.y >>> 4);
        fx = src.x[3:0];
        fy = src.y[3:0];
        part.lane[side][l].en = src.en;
        part.lane[side][l].x0 = x0;
        part.lane[side][l].fx = fx;
        part.lane[side][l].fy = fy;
        part.lane[side][l].cy0 = clamp(y0, frame_r.height);
        part.lane[side][l].cy1 = (fy != '0) ? clamp(y0 + 1'b1, frame_r.height) :
            clamp(y0, frame_r.height);
        part.lane[side][l].cx_lo = clamp(x0, frame_r.width);
        part.lane[side][l].cx_hi = clamp(x0 + ((fx != '0) ? POS_W'(4) : POS_W'(3)), frame_r.width);
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The level duplicates o_full and o_empty
  logic [$clog2(PART_DEPTH+1)-1:0] part_level;
  /* verilator lint_on UNUSEDSIGNAL */

  fst_fifo #(
      .WIDTH($bits(fst_part_t)),
      .DEPTH(PART_DEPTH)
  ) u_parts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (g2_valid_r && !part_full),
      .i_wdata(part),
      .o_full (part_full),
      .i_pop  (i_part_pop),
      .o_rdata(o_part),
      .o_empty(part_empty),
      .o_valid(o_part_valid),
      .o_level(part_level)
  );

`ifndef SYNTHESIS
  a_part_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    g2_valid_r && part_full |=> g2_valid_r && $stable(
      g2_r
  ));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_part_pop |-> o_part_valid);
  a_lane_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    g2_valid_r && !part_full |-> part.lane[0][LANE_OWN].cx_hi < frame_r.width
    && part.lane[0][LANE_OWN].cy1 < frame_r.height);
`endif

endmodule
