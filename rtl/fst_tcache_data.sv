// Tile cache data stage: waits for the tiles of the oldest looked-up part, reads all of its
// taps in one cycle and hands one tap beat to the interpolator per part. The data array is
// kept in three copies per side, one for the own lane, one for the neighbour lane and one for
// the co-located pixels, and every fill writes all three. Within a copy the four banks are
// split by row parity and word parity, so the two rows and the two words of a lane always
// fall into different banks, and each lane reads only its own copy, so no two reads of one
// beat ever meet on a bank.
module fst_tcache_data
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter  int unsigned SETS       = 64,
    parameter  int unsigned WAIT_DEPTH = 256,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned TSLOT_W    = SET_W + WAY_W,
    localparam int unsigned LSLOT_W    = TSLOT_W - 1,
    localparam int unsigned BANK_DEPTH = SETS / 2 * WAYS * TILE_READS,
    localparam int unsigned BANK_AW    = $clog2(BANK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Looked-up parts
    input  logic                                              i_part_valid,
    input  fst_fetch_t                                        i_part,
    input  logic       [       1:0][NUM_POS-1:0][TSLOT_W-1:0] i_part_slot,
    input  logic       [       1:0][NUM_POS-1:0]              i_part_used,
    input  logic       [       1:0][NUM_POS-1:0]              i_part_owner,
    input  logic       [SIZE_W-1:0]                           i_width,
    output logic                                              o_wait_full,
    output logic                                              o_wait_empty,

    // Ready query, per side and row parity
    output logic [1:0][NUM_POS-1:0][LSLOT_W-1:0] o_query_slot,
    input  logic [1:0][        1:0][NUM_POS-1:0] i_query_ready,

    // Bank writes
    input logic                               i_wr_side,
    input logic                               i_wr_parity,
    input logic [        1:0]                 i_wr_en,
    input logic [BANK_AW-1:0]                 i_wr_addr,
    input logic [        1:0][AXI_DATA_W-1:0] i_wr_data,

    // Tiles kept by the following part
    input  logic                    i_keep_valid,
    input  logic [1:0][NUM_POS-1:0] i_keep,
    output logic                    o_keep_pop,

    // Pin release, per side and row parity
    output logic [1:0][1:0]              o_release,
    output logic [1:0][1:0][LSLOT_W-1:0] o_release_slot,
    output logic                         o_part_closed,

    // Tap beats
    output logic          o_tap_valid,
    input  logic          i_tap_ready,
    output fst_tap_beat_t o_tap,
    output logic          o_ofr_done
);

  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned REL_DEPTH = 4;
  localparam int unsigned PIX_BITS = 32;
  localparam int unsigned COPIES = 3;
  localparam int unsigned COPY_OWN = 0;
  localparam int unsigned COPY_NBR = 1;
  localparam int unsigned COPY_COLO = 2;

  // The co-located window is one row of four aligned pixels, so it never uses the last three
  // tile positions, and the clamped columns are recomputed from x0 after the wait FIFO.
  localparam int unsigned KEPT_POS = 4 * LANE_COLO + 1;

  typedef struct packed {
    logic en;
    logic signed [POS_W-1:0] x0;
    logic [3:0] fx;
    logic [3:0] fy;
    logic row_parity;
    logic two_rows;
  } lane_short_t;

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
    lane_short_t [1:0][NUM_LANES-1:0] lane;
    logic [1:0][KEPT_POS-1:0][TSLOT_W-1:0] slot;
    logic [1:0][KEPT_POS-1:0] used;
    logic [1:0][KEPT_POS-1:0] owner;
  } wait_t;

  typedef struct packed {
    fst_fetch_t part;
    logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] slot;
    logic [1:0][NUM_POS-1:0] used;
    logic [1:0][NUM_POS-1:0] owner;
  } check_t;

  function automatic logic [SIZE_W-1:0] clamp_col(input logic signed [POS_W-1:0] value,
                                                  input logic [SIZE_W-1:0] width);
    if (value < 0) begin
      return '0;
    end else if (value >= $signed({2'b00, width})) begin
      return width - 1'b1;
    end
    return value[SIZE_W-1:0];
  endfunction

  function automatic wait_t pack_part(
      input fst_fetch_t part, input logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] slot,
      input logic [1:0][NUM_POS-1:0] used, input logic [1:0][NUM_POS-1:0] owner);
    wait_t entry;
    entry.sof = part.sof;
    entry.eol = part.eol;
    entry.eof = part.eof;
    entry.lone = part.lone;
    entry.corner_first = part.corner_first;
    entry.corner_second = part.corner_second;
    entry.nbr_weight = part.nbr_weight;
    entry.temporal_weight = part.temporal_weight;
    entry.mode = part.mode;
    entry.side = part.side;
    entry.nbr_en = part.nbr_en;
    entry.colo_sep = part.colo_sep;
    for (int side = 0; side < 2; side++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        entry.lane[side][l].en = part.lane[side][l].en;
        entry.lane[side][l].x0 = part.lane[side][l].x0;
        entry.lane[side][l].fx = part.lane[side][l].fx;
        entry.lane[side][l].fy = part.lane[side][l].fy;
        entry.lane[side][l].row_parity = part.lane[side][l].row_parity;
        entry.lane[side][l].two_rows = part.lane[side][l].two_rows;
      end
      entry.slot[side]  = slot[side][KEPT_POS-1:0];
      entry.used[side]  = used[side][KEPT_POS-1:0];
      entry.owner[side] = owner[side][KEPT_POS-1:0];
    end
    return entry;
  endfunction

  function automatic check_t unpack_part(input wait_t entry, input logic [SIZE_W-1:0] width);
    check_t part;
    part = '0;
    part.part.sof = entry.sof;
    part.part.eol = entry.eol;
    part.part.eof = entry.eof;
    part.part.lone = entry.lone;
    part.part.corner_first = entry.corner_first;
    part.part.corner_second = entry.corner_second;
    part.part.nbr_weight = entry.nbr_weight;
    part.part.temporal_weight = entry.temporal_weight;
    part.part.mode = entry.mode;
    part.part.side = entry.side;
    part.part.nbr_en = entry.nbr_en;
    part.part.colo_sep = entry.colo_sep;
    for (int side = 0; side < 2; side++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_short_t lane;
        lane = entry.lane[side][l];
        part.part.lane[side][l].en = lane.en;
        part.part.lane[side][l].x0 = lane.x0;
        part.part.lane[side][l].fx = lane.fx;
        part.part.lane[side][l].fy = lane.fy;
        part.part.lane[side][l].row_parity = lane.row_parity;
        part.part.lane[side][l].two_rows = lane.two_rows;
        part.part.lane[side][l].cx_lo = clamp_col(lane.x0, width);
        part.part.lane[side][l].cx_hi =
            clamp_col(lane.x0 + ((lane.fx != '0) ? POS_W'(4) : POS_W'(3)), width);
      end
      part.slot[side][KEPT_POS-1:0]  = entry.slot[side];
      part.used[side][KEPT_POS-1:0]  = entry.used[side];
      part.owner[side][KEPT_POS-1:0] = entry.owner[side];
    end
    return part;
  endfunction

  typedef struct packed {
    logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] slot;
    logic [1:0][NUM_POS-1:0] owner;
  } release_t;

  // Per lane row: bank parity and, per column, word parity and pixel in the word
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

  assign wait_in = pack_part(i_part, i_part_slot, i_part_used, i_part_owner);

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

  // Next part, registered off the FIFO RAM, and the part under check. The ready bits are
  // looked up one cycle ahead for the part that will be under check, which is safe because
  // a pinned tile never turns from ready back to not ready.
  logic p_valid_r;
  wait_t p_r;
  logic c_valid_r;
  check_t p_part;
  check_t c_r;
  logic [1:0][NUM_POS-1:0] ready_r;
  logic tiles_ready;
  logic issue;
  logic out_room;
  logic release_room;
  logic c_take;
  logic p_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the slots of the next part are looked up
  check_t c_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tiles_ready = (ready_r | ~c_r.used) == '1;
  assign issue = c_valid_r && tiles_ready && out_room && release_room;
  assign c_take = !c_valid_r || issue;
  assign p_take = !p_valid_r || c_take;
  assign wait_pop = p_take && wait_valid;
  assign p_part = unpack_part(p_r, i_width);
  assign c_next = c_take ? p_part : c_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      if (p_take) begin
        p_valid_r <= wait_valid;
      end
      if (c_take) begin
        c_valid_r <= p_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wait_pop) begin
      p_r <= head;
    end
    if (c_take) begin
      c_r <= p_part;
    end
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < NUM_POS; p++) begin
        o_query_slot[side][p] = {
          c_next.slot[side][p][TSLOT_W-1:WAY_W+1], c_next.slot[side][p][WAY_W-1:0]
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < NUM_POS; p++) begin
        ready_r[side][p] <= i_query_ready[side][c_next.slot[side][p][WAY_W]][p];
      end
    end
  end

  // Bank addresses and tap selects, every lane of both sides at once
  logic read_en;
  logic [1:0][COPIES-1:0][1:0][1:0] bank_re;
  logic [1:0][COPIES-1:0][1:0][1:0][BANK_AW-1:0] bank_raddr;
  select_t [1:0][1:0][1:0] select;
  logic [1:0] colo_parity;
  logic [1:0] colo_word;
  logic [1:0][2:0] colo_pixel;

  // Reads depend on registered state only; a part that waits for output room reads again
  assign read_en = c_valid_r && tiles_ready;

  always_comb begin
    bank_re = '0;
    bank_raddr = '0;
    select = '0;
    colo_parity = '0;
    colo_word = '0;
    colo_pixel = '0;
    for (int side = 0; side < 2; side++) begin
      for (int l = 0; l < 2; l++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        // Fractions are taken at assembly, the set parity is implied by the bank, and only the
        // low four bits of a clamped column select a tap
        fst_lane_fetch_t lane;
        logic [SIZE_W-4:0] word_lo;
        logic [SIZE_W-4:0] word_hi;
        /* verilator lint_on UNUSEDSIGNAL */
        int unsigned lane_idx;
        lane_idx = (l == 0) ? LANE_OWN : LANE_NBR;
        lane = c_r.part.lane[side][lane_idx];
        word_lo = lane.cx_lo[SIZE_W-1:3];
        word_hi = lane.cx_hi[SIZE_W-1:3];
        for (int p = 0; p < 2; p++) begin
          int unsigned row;
          row = (1'(p) == lane.row_parity) ? 0 : 1;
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
            slot = c_r.slot[side][pos];
            bank_raddr[side][l][p][q] = {slot[TSLOT_W-1:WAY_W+1], slot[WAY_W-1:0], word[2:1]};
            bank_re[side][l][p][q] = read_en && lane.en && (row == 0 || lane.two_rows);
          end
        end
        for (int r = 0; r < 2; r++) begin
          select[side][l][r].parity = (lane.two_rows && r == 1) ? !lane.row_parity :
              lane.row_parity;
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
            select[side][l][r].word[c]  = clamped[3];
            select[side][l][r].pixel[c] = clamped[2:0];
          end
        end
      end

      // Co-located pixels: one row, four pixels in one word
      begin
        /* verilator lint_off UNUSEDSIGNAL */
        fst_lane_fetch_t lane;
        logic [TSLOT_W-1:0] slot;
        /* verilator lint_on UNUSEDSIGNAL */
        lane = c_r.part.lane[side][LANE_COLO];
        slot = c_r.slot[side][4*LANE_COLO];
        colo_parity[side] = lane.row_parity;
        colo_word[side] = lane.cx_lo[3];
        colo_pixel[side] = lane.cx_lo[2:0];
        for (int p = 0; p < 2; p++) begin
          for (int q = 0; q < 2; q++) begin
            bank_raddr[side][COPY_COLO][p][q] = {
              slot[TSLOT_W-1:WAY_W+1], slot[WAY_W-1:0], lane.cx_lo[5:4]
            };
            bank_re[side][COPY_COLO][p][q] = read_en && lane.en && 1'(p) == lane.row_parity
                && 1'(q) == lane.cx_lo[3];
          end
        end
      end
    end
  end

  // Bank writes, registered per copy so that no register drives every macro
  logic [1:0][COPIES-1:0][1:0][1:0] wr_en_r;
  logic [1:0][COPIES-1:0][1:0][1:0][BANK_AW-1:0] wr_addr_r;
  logic [1:0][COPIES-1:0][1:0][AXI_DATA_W-1:0] wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      for (int side = 0; side < 2; side++) begin
        for (int copy = 0; copy < COPIES; copy++) begin
          for (int p = 0; p < 2; p++) begin
            for (int q = 0; q < 2; q++) begin
              wr_en_r[side][copy][p][q] <= i_wr_en[q] && i_wr_side == 1'(side)
                  && i_wr_parity == 1'(p);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int side = 0; side < 2; side++) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int p = 0; p < 2; p++) begin
          for (int q = 0; q < 2; q++) begin
            wr_addr_r[side][copy][p][q] <= i_wr_addr;
          end
        end
        wr_data_r[side][copy] <= i_wr_data;
      end
    end
  end

  // Banks on their own clock gate
  logic bank_clk;
  logic bank_active;
  logic [1:0][COPIES-1:0][1:0][1:0][AXI_DATA_W-1:0] bank_rdata;

  assign bank_active = (|bank_re) || (|wr_en_r) || !i_gate_en;

  fst_clkgate u_bank_gate (
      .i_clk    (i_clk),
      .i_en     (bank_active),
      .i_test_en(i_test_mode),
      .o_gclk   (bank_clk)
  );

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      for (genvar p = 0; p < 2; p++) begin : g_row
        for (genvar q = 0; q < 2; q++) begin : g_word
          fst_ram_1r1w #(
              .WIDTH(AXI_DATA_W),
              .DEPTH(BANK_DEPTH)
          ) u_bank (
              .i_clk  (bank_clk),
              .i_we   (wr_en_r[side][copy][p][q]),
              .i_waddr(wr_addr_r[side][copy][p][q]),
              .i_wdata(wr_data_r[side][copy][q]),
              .i_re   (bank_re[side][copy][p][q]),
              .i_raddr(bank_raddr[side][copy][p][q]),
              .o_rdata(bank_rdata[side][copy][p][q])
          );
        end
      end
    end
  end

  // Read data is registered before any selection, so no macro output feeds logic directly
  logic r_valid_r;
  logic [1:0][1:0] r_lane_en_r;
  logic [1:0] r_colo_en_r;
  select_t [1:0][1:0][1:0] r_select_r;
  logic [1:0] r_colo_parity_r;
  logic [1:0] r_colo_word_r;
  logic [1:0][2:0] r_colo_pixel_r;
  fst_fetch_t r_part_r;

  logic d1_valid_r;
  logic [1:0][1:0] d1_lane_en_r;
  logic [1:0] d1_colo_en_r;
  select_t [1:0][1:0][1:0] d1_select_r;
  logic [1:0][2:0] d1_colo_pixel_r;
  fst_fetch_t d1_part_r;
  logic [1:0][1:0][1:0][1:0][AXI_DATA_W-1:0] d1_lane_data_r;
  logic [1:0][AXI_DATA_W-1:0] d1_colo_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r  <= 1'b0;
      d1_valid_r <= 1'b0;
    end else begin
      r_valid_r  <= issue;
      d1_valid_r <= r_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      for (int side = 0; side < 2; side++) begin
        r_lane_en_r[side][0] <= c_r.part.lane[side][LANE_OWN].en;
        r_lane_en_r[side][1] <= c_r.part.lane[side][LANE_NBR].en;
        r_colo_en_r[side] <= c_r.part.lane[side][LANE_COLO].en;
      end
      r_select_r <= select;
      r_colo_parity_r <= colo_parity;
      r_colo_word_r <= colo_word;
      r_colo_pixel_r <= colo_pixel;
      r_part_r <= c_r.part;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_valid_r) begin
      d1_lane_en_r <= r_lane_en_r;
      d1_colo_en_r <= r_colo_en_r;
      d1_select_r <= r_select_r;
      d1_colo_pixel_r <= r_colo_pixel_r;
      d1_part_r <= r_part_r;
      for (int side = 0; side < 2; side++) begin
        d1_lane_data_r[side][0] <= bank_rdata[side][COPY_OWN];
        d1_lane_data_r[side][1] <= bank_rdata[side][COPY_NBR];
        d1_colo_data_r[side] <= bank_rdata[side][COPY_COLO][r_colo_parity_r[side]][r_colo_word_r[side]];
      end
    end
  end

  // Tap assembly
  fst_side_taps_t [1:0][1:0] taps;
  fst_pix_t [1:0][PIX_PER_BEAT-1:0] colo_sep;
  fst_tap_beat_t beat;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int l = 0; l < 2; l++) begin
        int unsigned lane_idx;
        lane_idx = (l == 0) ? LANE_OWN : LANE_NBR;
        taps[side][l].frac_x = d1_part_r.lane[side][lane_idx].fx;
        taps[side][l].frac_y = d1_part_r.lane[side][lane_idx].fy;
        for (int r = 0; r < 2; r++) begin
          select_t sel;
          sel = d1_select_r[side][l][r];
          for (int c = 0; c < TAP_COLS; c++) begin
            logic [AXI_DATA_W-1:0] word;
            word = d1_lane_data_r[side][l][sel.parity][sel.word[c]];
            taps[side][l].pix[r][c] = d1_lane_en_r[side][l] ?
                word[PIX_BITS*sel.pixel[c]+:PIX_W] : '0;
          end
        end
      end
      for (int k = 0; k < PIX_PER_BEAT; k++) begin
        colo_sep[side][k] = d1_colo_en_r[side] ?
            d1_colo_data_r[side][PIX_BITS*(32'(d1_colo_pixel_r[side])+k)+:PIX_W] : '0;
      end
    end
  end

  always_comb begin
    beat = '0;
    beat.sof = d1_part_r.sof;
    beat.eol = d1_part_r.eol;
    beat.eof = d1_part_r.eof;
    beat.lone = d1_part_r.lone;
    beat.corner_first = d1_part_r.corner_first;
    beat.corner_second = d1_part_r.corner_second;
    beat.nbr_weight = d1_part_r.nbr_weight;
    beat.temporal_weight = d1_part_r.temporal_weight;
    beat.own.a = taps[0][0];
    beat.own.b = taps[1][0];
    beat.own.mode = d1_part_r.mode;
    beat.own.side = d1_part_r.side;
    if (d1_part_r.nbr_en) begin
      beat.nbr.a = taps[0][1];
      beat.nbr.b = taps[1][1];
      beat.nbr.mode = d1_part_r.mode;
      beat.nbr.side = d1_part_r.side;
    end
    beat.colo_a = d1_part_r.colo_sep[0] ? colo_sep[0] : taps[0][0].pix[0][PIX_PER_BEAT-1:0];
    beat.colo_b = d1_part_r.colo_sep[1] ? colo_sep[1] : taps[1][0].pix[0][PIX_PER_BEAT-1:0];
  end

  // Output FIFO, with room kept for the two beats in the read pipeline
  logic out_full;
  /* verilator lint_off UNUSEDSIGNAL */
  // Empty duplicates o_valid
  logic out_empty;
  logic release_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH+1)-1:0] out_level;
  logic tap_hs;

  assign out_room = 32'(out_level) + 32'(r_valid_r) + 32'(d1_valid_r) < OUT_DEPTH;
  assign tap_hs   = o_tap_valid && i_tap_ready;

  fst_fifo #(
      .WIDTH($bits(fst_tap_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (d1_valid_r),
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

  // Pin release, one tile per side, row parity and cycle. A tile that the next part keeps
  // stays pinned, so the release of a part waits for the keep mask of its successor.
  release_t release_in;
  release_t release_head;
  logic release_pop;
  logic release_valid;
  logic release_full;
  logic [$clog2(REL_DEPTH+1)-1:0] release_level;
  logic releasing_r;
  logic [1:0][1:0][NUM_POS-1:0] release_mask_r;
  logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] release_slot_r;
  logic [1:0][1:0][NUM_POS-1:0] release_rest;
  logic [1:0][1:0][NUM_POS-1:0] release_load;
  logic release_finish;
  logic release_next;

  assign release_room = !release_full;
  assign release_in   = '{slot: c_r.slot, owner: c_r.owner};

  fst_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(REL_DEPTH)
  ) u_release (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (issue),
      .i_wdata(release_in),
      .o_full (release_full),
      .i_pop  (release_pop),
      .o_rdata(release_head),
      .o_empty(release_empty),
      .o_valid(release_valid),
      .o_level(release_level)
  );

  always_comb begin
    release_rest = '0;
    o_release = '0;
    o_release_slot = '0;
    for (int side = 0; side < 2; side++) begin
      for (int par = 0; par < 2; par++) begin
        for (int p = NUM_POS - 1; p >= 0; p--) begin
          if (release_mask_r[side][par][p]) begin
            o_release[side][par] = releasing_r;
            o_release_slot[side][par] = {
              release_slot_r[side][p][TSLOT_W-1:WAY_W+1], release_slot_r[side][p][WAY_W-1:0]
            };
          end
        end
        release_rest[side][par] = release_mask_r[side][par] & (release_mask_r[side][par] - 1'b1);
      end
    end
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int par = 0; par < 2; par++) begin
        for (int p = 0; p < NUM_POS; p++) begin
          release_load[side][par][p] = release_head.owner[side][p] && !i_keep[side][p]
              && release_head.slot[side][p][WAY_W] == 1'(par);
        end
      end
    end
  end

  assign release_finish = releasing_r && release_rest == '0;
  assign release_next = !releasing_r || release_finish;
  assign release_pop = release_next && release_valid && i_keep_valid;
  assign o_keep_pop = release_pop;
  assign o_part_closed = release_finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      releasing_r <= 1'b0;
      release_mask_r <= '0;
    end else begin
      if (release_next) begin
        releasing_r <= release_pop;
        release_mask_r <= release_pop ? release_load : '0;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d1_valid_r |-> !out_full);
  a_colo_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_part_valid |-> i_part_used[0][NUM_POS-1:KEPT_POS] == '0
    && i_part_used[1][NUM_POS-1:KEPT_POS] == '0);
  a_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_part_valid |-> !o_wait_full);
  a_own_tile_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> c_r.used[0][4*LANE_OWN]);
  a_owner_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_valid_r |-> (c_r.owner & ~c_r.used) == '0);
  a_keep_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_pop |-> (i_keep & ~release_head.owner) == '0);
  a_wait_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_level) <= WAIT_DEPTH);
  a_release_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(release_level) <= REL_DEPTH);
`endif

endmodule
