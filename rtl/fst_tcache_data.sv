// Tile cache data stage: waits for the tiles of the oldest looked-up part, reads its taps
// from the banks and hands one tap beat to the interpolator per part. Each side has four
// banks by row parity and word parity, so the two rows and two words of one lane come in a
// single cycle. The neighbour lane and separate co-located pixels take one more cycle each.
module fst_tcache_data
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter  int unsigned SETS       = 64,
    parameter  int unsigned WAIT_DEPTH = 256,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned TSLOT_W    = SET_W + WAY_W,
    localparam int unsigned BANK_DEPTH = SETS / 2 * WAYS * TILE_READS,
    localparam int unsigned BANK_AW    = $clog2(BANK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Looked-up parts
    input  logic                                       i_part_valid,
    input  fst_fetch_t                                 i_part,
    input  logic       [1:0][NUM_POS-1:0][TSLOT_W-1:0] i_part_slot,
    input  logic       [1:0][NUM_POS-1:0]              i_part_used,
    output logic                                       o_wait_full,
    output logic                                       o_wait_empty,

    // Ready query
    output logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] o_query_slot,
    input  logic [1:0][NUM_POS-1:0]              i_query_ready,

    // Bank writes
    input logic                               i_wr_side,
    input logic                               i_wr_parity,
    input logic [        1:0]                 i_wr_en,
    input logic [BANK_AW-1:0]                 i_wr_addr,
    input logic [        1:0][AXI_DATA_W-1:0] i_wr_data,

    // Pin release
    output logic [1:0]              o_release,
    output logic [1:0][TSLOT_W-1:0] o_release_slot,
    output logic                    o_part_closed,

    // Tap beats
    output logic          o_tap_valid,
    input  logic          i_tap_ready,
    output fst_tap_beat_t o_tap,
    output logic          o_ofr_done
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned REL_DEPTH = 4;
  localparam int unsigned PIX_BITS = 32;

  typedef struct packed {
    fst_fetch_t part;
    logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] slot;
    logic [1:0][NUM_POS-1:0] used;
  } wait_t;

  typedef struct packed {
    logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] slot;
    logic [1:0][NUM_POS-1:0] used;
  } release_t;

  // Per side and row: bank parity and, per column, word parity and pixel in the word
  typedef struct packed {
    logic parity;
    logic [TAP_COLS-1:0] word;
    logic [TAP_COLS-1:0][2:0] pixel;
  } select_t;

  // Wait FIFO
  wait_t wait_in;
  wait_t head;
  logic wait_pop;
  logic wait_valid;
  logic [$clog2(WAIT_DEPTH+1)-1:0] wait_level;

  assign wait_in = '{part: i_part, slot: i_part_slot, used: i_part_used};

  fst_fifo #(
      .WIDTH($bits(wait_t)),
      .DEPTH(WAIT_DEPTH),
      .RAM_STORAGE(1'b1)
  ) u_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_part_valid),
      .i_wdata(wait_in),
      .o_full (o_wait_full),
      .i_pop  (wait_pop),
      .o_rdata(head),
      .o_empty(o_wait_empty),
      .o_valid(wait_valid),
      .o_level(wait_level)
  );

  // Part under fetch
  logic d0_valid_r;
  wait_t d0_r;
  logic [1:0] step_r;
  logic tiles_ready;
  logic last_step;
  logic issue;
  logic out_room;
  logic release_room;
  logic d0_take;

  assign o_query_slot = d0_r.slot;

  always_comb begin
    tiles_ready = 1'b1;
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < NUM_POS; p++) begin
        if (d0_r.used[side][p] && !i_query_ready[side][p]) begin
          tiles_ready = 1'b0;
        end
      end
    end
  end

  // Steps: own lane, then the neighbour lane, then separate co-located pixels
  always_comb begin
    case (step_r)
      2'd0: last_step = !d0_r.part.nbr_en && d0_r.part.colo_sep == '0;
      2'd1: last_step = d0_r.part.colo_sep == '0;
      default: last_step = 1'b1;
    endcase
  end

  assign issue = d0_valid_r && tiles_ready && (!last_step || (out_room && release_room));
  assign d0_take = !d0_valid_r || (issue && last_step);
  assign wait_pop = d0_take && wait_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d0_valid_r <= 1'b0;
      step_r <= '0;
    end else begin
      if (d0_take) begin
        d0_valid_r <= wait_valid;
        step_r <= '0;
      end else if (issue) begin
        step_r <= (step_r == 2'd0 && d0_r.part.nbr_en) ? 2'd1 : 2'd2;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wait_pop) begin
      d0_r <= head;
    end
  end

  // Bank addresses and tap selects of the step's lane
  logic [1:0][1:0][1:0] bank_re;
  logic [1:0][1:0][1:0][BANK_AW-1:0] bank_raddr;
  select_t [1:0][1:0] select;
  logic [1:0] lane_en;

  always_comb begin
    int unsigned lane_idx;
    lane_idx = (step_r == 2'd0) ? LANE_OWN : (step_r == 2'd1) ? LANE_NBR : LANE_COLO;
    bank_re = '0;
    bank_raddr = '0;
    select = '0;
    for (int side = 0; side < 2; side++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // Fractions are taken at assembly, the set parity is implied by the bank, and only the
      // low four bits of a clamped column select a tap
      fst_lane_fetch_t lane;
      logic [SIZE_W-4:0] word_lo;
      logic [SIZE_W-4:0] word_hi;
      logic two_rows;
      logic row0_parity;
      /* verilator lint_on UNUSEDSIGNAL */
      lane = d0_r.part.lane[side][lane_idx];
      lane_en[side] = lane.en;
      word_lo = lane.cx_lo[SIZE_W-1:3];
      word_hi = lane.cx_hi[SIZE_W-1:3];
      two_rows = lane.two_rows;
      row0_parity = lane.row_parity;
      for (int p = 0; p < 2; p++) begin
        int unsigned row;
        row = (1'(p) == row0_parity) ? 0 : 1;
        for (int q = 0; q < 2; q++) begin
          /* verilator lint_off UNUSEDSIGNAL */
          logic [SIZE_W-4:0] word;
          logic [TSLOT_W-1:0] slot;
          /* verilator lint_on UNUSEDSIGNAL */
          logic second_col;
          int unsigned pos;
          word = (word_lo[0] == 1'(q)) ? word_lo : word_hi;
          second_col = word[SIZE_W-4:3] != word_lo[SIZE_W-4:3];
          pos = 4 * lane_idx + 2 * row + (second_col ? 1 : 0);
          slot = d0_r.slot[side][pos];
          bank_raddr[side][p][q] = {slot[TSLOT_W-1:WAY_W+1], slot[WAY_W-1:0], word[2:1]};
          bank_re[side][p][q] = issue && lane.en && (row == 0 || two_rows);
        end
      end
      for (int r = 0; r < 2; r++) begin
        select[side][r].parity = (two_rows && r == 1) ? !row0_parity : row0_parity;
        for (int c = 0; c < TAP_COLS; c++) begin
          logic signed [POS_W-1:0] column;
          /* verilator lint_off UNUSEDSIGNAL */
          logic [SIZE_W-1:0] clamped;
          /* verilator lint_on UNUSEDSIGNAL */
          column = lane.x0 + POS_W'(c);
          if (column < $signed({2'b00, lane.cx_lo})) begin
            clamped = lane.cx_lo;
          end else if (column > $signed({2'b00, lane.cx_hi})) begin
            clamped = lane.cx_hi;
          end else begin
            clamped = column[SIZE_W-1:0];
          end
          select[side][r].word[c]  = clamped[3];
          select[side][r].pixel[c] = clamped[2:0];
        end
      end
    end
  end

  // Banks on their own clock gate
  logic bank_clk;
  logic bank_active;
  logic [1:0][1:0][1:0][AXI_DATA_W-1:0] bank_rdata;

  assign bank_active = (|bank_re) || (|i_wr_en) || !i_gate_en;

  fst_clkgate u_bank_gate (
      .i_clk    (i_clk),
      .i_en     (bank_active),
      .i_test_en(i_test_mode),
      .o_gclk   (bank_clk)
  );

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar p = 0; p < 2; p++) begin : g_row
      for (genvar q = 0; q < 2; q++) begin : g_word
        fst_ram_1r1w #(
            .WIDTH(AXI_DATA_W),
            .DEPTH(BANK_DEPTH)
        ) u_bank (
            .i_clk  (bank_clk),
            .i_we   (i_wr_en[q] && i_wr_side == 1'(side) && i_wr_parity == 1'(p)),
            .i_waddr(i_wr_addr),
            .i_wdata(i_wr_data[q]),
            .i_re   (bank_re[side][p][q]),
            .i_raddr(bank_raddr[side][p][q]),
            .o_rdata(bank_rdata[side][p][q])
        );
      end
    end
  end

  // Tap assembly
  logic d1_valid_r;
  logic d1_last_r;
  logic [1:0] d1_step_r;
  logic [1:0] d1_lane_en_r;
  select_t [1:0][1:0] d1_select_r;
  fst_fetch_t d1_part_r;
  fst_side_taps_t [1:0] taps;
  fst_side_taps_t [1:0] own_r;
  fst_side_taps_t [1:0] nbr_r;
  fst_pix_t [1:0][PIX_PER_BEAT-1:0] colo_r;
  fst_tap_beat_t beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      d1_last_r <= last_step;
      d1_step_r <= step_r;
      d1_lane_en_r <= lane_en;
      d1_select_r <= select;
      d1_part_r <= d0_r.part;
    end
  end

  always_comb begin
    int unsigned lane_idx;
    lane_idx = (d1_step_r == 2'd0) ? LANE_OWN : (d1_step_r == 2'd1) ? LANE_NBR : LANE_COLO;
    for (int side = 0; side < 2; side++) begin
      taps[side].frac_x = d1_part_r.lane[side][lane_idx].fx;
      taps[side].frac_y = d1_part_r.lane[side][lane_idx].fy;
      for (int r = 0; r < 2; r++) begin
        select_t sel;
        sel = d1_select_r[side][r];
        for (int c = 0; c < TAP_COLS; c++) begin
          logic [AXI_DATA_W-1:0] word;
          word = bank_rdata[side][sel.parity][sel.word[c]];
          taps[side].pix[r][c] = d1_lane_en_r[side] ? word[PIX_BITS*sel.pixel[c]+:PIX_W] : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d1_valid_r) begin
      if (d1_step_r == 2'd0) begin
        own_r <= taps;
      end
      if (d1_step_r == 2'd1) begin
        nbr_r <= taps;
      end
      if (d1_step_r == 2'd2) begin
        for (int side = 0; side < 2; side++) begin
          colo_r[side] <= taps[side].pix[0][PIX_PER_BEAT-1:0];
        end
      end
    end
  end

  always_comb begin
    fst_side_taps_t [1:0] own;
    fst_side_taps_t [1:0] nbr;
    fst_pix_t [1:0][PIX_PER_BEAT-1:0] colo;
    own = (d1_step_r == 2'd0) ? taps : own_r;
    nbr = (d1_step_r == 2'd1) ? taps : nbr_r;
    for (int side = 0; side < 2; side++) begin
      if (d1_step_r == 2'd2 && d1_part_r.colo_sep[side]) begin
        colo[side] = taps[side].pix[0][PIX_PER_BEAT-1:0];
      end else if (d1_part_r.colo_sep[side]) begin
        colo[side] = colo_r[side];
      end else begin
        colo[side] = own[side].pix[0][PIX_PER_BEAT-1:0];
      end
    end
    beat = '0;
    beat.sof = d1_part_r.sof;
    beat.eol = d1_part_r.eol;
    beat.eof = d1_part_r.eof;
    beat.lone = d1_part_r.lone;
    beat.corner_first = d1_part_r.corner_first;
    beat.corner_second = d1_part_r.corner_second;
    beat.nbr_weight = d1_part_r.nbr_weight;
    beat.temporal_weight = d1_part_r.temporal_weight;
    beat.own.a = own[0];
    beat.own.b = own[1];
    beat.own.mode = d1_part_r.mode;
    beat.own.side = d1_part_r.side;
    if (d1_part_r.nbr_en) begin
      beat.nbr.a = nbr[0];
      beat.nbr.b = nbr[1];
      beat.nbr.mode = d1_part_r.mode;
      beat.nbr.side = d1_part_r.side;
    end
    beat.colo_a = colo[0];
    beat.colo_b = colo[1];
  end

  // Output FIFO
  logic out_push;
  logic out_full;
  /* verilator lint_off UNUSEDSIGNAL */
  // Empty duplicates o_valid
  logic out_empty;
  logic release_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH+1)-1:0] out_level;
  logic tap_hs;

  assign out_push = d1_valid_r && d1_last_r;
  assign out_room = 32'(out_level) + 32'(out_push) < OUT_DEPTH;
  assign tap_hs   = o_tap_valid && i_tap_ready;

  fst_fifo #(
      .WIDTH($bits(fst_tap_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_wdata(beat),
      .o_full (out_full),
      .i_pop  (tap_hs),
      .o_rdata(o_tap),
      .o_empty(out_empty),
      .o_valid(o_tap_valid),
      .o_level(out_level)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ofr_done <= 1'b0;
    end else begin
      o_ofr_done <= tap_hs && o_tap.eof && !o_tap.corner_first;
    end
  end

  // Pin release, one tile per side and cycle
  release_t release_in;
  release_t release_head;
  logic release_push;
  logic release_pop;
  logic release_valid;
  logic release_full;
  logic [$clog2(REL_DEPTH+1)-1:0] release_level;
  logic releasing_r;
  logic [1:0][NUM_POS-1:0] release_mask_r;
  logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] release_slot_r;
  logic [1:0][NUM_POS-1:0] release_rest;
  logic release_finish;

  assign release_in   = '{slot: d0_r.slot, used: d0_r.used};
  assign release_push = issue && last_step;
  assign release_room = !release_full;

  fst_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(REL_DEPTH)
  ) u_release (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (release_push),
      .i_wdata(release_in),
      .o_full (release_full),
      .i_pop  (release_pop),
      .o_rdata(release_head),
      .o_empty(release_empty),
      .o_valid(release_valid),
      .o_level(release_level)
  );

  always_comb begin
    release_rest = release_mask_r;
    o_release = '0;
    o_release_slot = '0;
    for (int side = 0; side < 2; side++) begin
      for (int p = NUM_POS - 1; p >= 0; p--) begin
        if (release_mask_r[side][p]) begin
          o_release[side] = releasing_r;
          o_release_slot[side] = release_slot_r[side][p];
        end
      end
      release_rest[side] = release_mask_r[side] & (release_mask_r[side] - 1'b1);
    end
  end

  assign release_finish = releasing_r && release_rest == '0;
  assign release_pop = (!releasing_r || release_finish) && release_valid;
  assign o_part_closed = release_finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      releasing_r <= 1'b0;
      release_mask_r <= '0;
    end else begin
      if (!releasing_r || release_finish) begin
        releasing_r <= release_valid;
        release_mask_r <= release_valid ? release_head.used : '0;
      end else begin
        release_mask_r <= release_rest;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_pop) begin
      release_slot_r <= release_head.slot;
    end
  end

`ifndef SYNTHESIS
  a_tap_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_valid && !i_tap_ready |=> o_tap_valid && $stable(
      o_tap
  ));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full);
  a_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_part_valid |-> !o_wait_full);
  a_own_tile_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d0_valid_r |-> d0_r.used[0][4*LANE_OWN]);
  a_release_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) releasing_r |-> release_mask_r != '0);
  a_wait_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_level) <= WAIT_DEPTH);
  a_release_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(release_level) <= REL_DEPTH);
`endif

endmodule
