// Reference tile cache. Each plan record is split into parts, one per tap beat (two for a
// corner beat). A part shares every tile it has in common with the part before it, so only
// new tiles are looked up, two per side and cycle because the tags are split by row parity.
// Misses go to the fill engine, and the part waits until its tiles have arrived. A tile stays
// pinned from its lookup until the last part of its run of consecutive parts has been read.
// A part needs at most three tiles of one set per side (own lane, neighbour lane and
// co-located pixels, each a window of up to 2x2 tiles that falls into four different sets),
// which is below the four ways, so a lookup that waits for a way is always freed by older
// parts.
module fst_tcache
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 3840,
    parameter int unsigned WAIT_DEPTH = 256
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Plan records
    input  logic          i_rec_valid,
    output logic          o_rec_ready,
    input  fst_plan_rec_t i_rec,

    // Tile read client, IDs 0 to 3
    output logic         o_rd_req_valid,
    input  logic         i_rd_req_ready,
    output fst_rd_req_t  o_rd_req,
    input  logic         i_rd_resp_valid,
    input  fst_rd_resp_t i_rd_resp,

    // Tap beats
    output logic          o_tap_valid,
    input  logic          i_tap_ready,
    output fst_tap_beat_t o_tap,
    output logic          o_ofr_done,
    output logic          o_busy
);

  // Four rows of the widest frame per side, at least four sets
  localparam int unsigned TILE_COLS = (MAX_WIDTH + TILE_PIX - 1) / TILE_PIX;
  localparam int unsigned ROW_TILES = 1 << $clog2(4 * TILE_COLS);
  localparam int unsigned SIDE_TILES = (ROW_TILES < 16) ? 16 : ROW_TILES;
  localparam int unsigned SETS = SIDE_TILES / WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TSLOT_W = SET_W + WAY_W;
  localparam int unsigned LSLOT_W = TSLOT_W - 1;
  localparam int unsigned PIN_W = $clog2(3 * WAIT_DEPTH + 1);
  localparam int unsigned OPEN_W = $clog2(WAIT_DEPTH + 1);
  localparam int unsigned MISS_W = $clog2(MAX_MISSES + 1);
  localparam int unsigned BANK_DEPTH = SETS / 2 * WAYS * TILE_READS;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned SRC_W = $clog2(NUM_POS);

  // One lookup: a tile of one side and row parity
  typedef struct packed {
    logic valid;
    logic [SRC_W-1:0] pos;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    logic [SIZE_W-1:0] row;
    logic [TCOL_W-1:0] col;
    logic [2:0] reads;
  } look_t;

  // Tiles a part shares: with the part before it (carry) or with its own earlier position
  typedef struct packed {
    logic [1:0][NUM_POS-1:0] used;
    logic [1:0][NUM_POS-1:0] owner;
    logic [1:0][NUM_POS-1:0] carry;
    logic [1:0][NUM_POS-1:0][SRC_W-1:0] carry_src;
    logic [1:0][NUM_POS-1:0] twin;
    logic [1:0][NUM_POS-1:0][SRC_W-1:0] twin_src;
  } share_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The set takes only the low bits of row and column
  function automatic logic [SET_W-1:0] tile_set(input logic [SIZE_W-1:0] row,
                                                input logic [TCOL_W-1:0] col);
    logic [SET_W-2:0] sum;
    sum = (SET_W - 1)'(row) + (SET_W - 1)'(col);
    return {sum, row[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame state
  /* verilator lint_off UNUSEDSIGNAL */
  // Height, lone and weight are used by the part generator alone
  fst_plan_frame_t frame_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic drained;
  logic invalidate;
  logic [OPEN_W-1:0] open_r;
  logic [MISS_W-1:0] misses_r;
  logic fill_idle;

  // Records into parts
  fst_part_t part_head;
  logic part_valid;
  logic part_pop;
  logic parts_idle;

  assign drained = parts_idle && open_r == '0;

  fst_tcache_parts u_parts (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rec_valid (i_rec_valid),
      .o_rec_ready (o_rec_ready),
      .i_rec       (i_rec),
      .i_open_zero (open_r == '0),
      .o_idle      (parts_idle),
      .o_invalidate(invalidate),
      .o_frame     (frame_r),
      .o_part_valid(part_valid),
      .i_part_pop  (part_pop),
      .o_part      (part_head)
  );

  // Tile list of the next part and what it shares with the part before it
  logic [1:0][NUM_POS-1:0] head_used;
  logic [1:0][NUM_POS-1:0][TAG_W-1:0] head_tag;
  logic [1:0][NUM_POS-1:0] head_parity;
  share_t head_share;
  logic [1:0][1:0][NUM_POS-1:0] head_fresh;
  logic [1:0][NUM_POS-1:0] head_kept;
  logic head_frame_last;

  logic prev_valid_r;
  logic [1:0][NUM_POS-1:0][TAG_W-1:0] prev_tag_r;
  logic [1:0][NUM_POS-1:0] prev_owner_r;
  logic keep_zero_r;
  logic keep_push;
  logic [1:0][NUM_POS-1:0] keep_in;
  logic keep_full;
  logic keep_valid;
  logic keep_pop;
  logic [1:0][NUM_POS-1:0] keep_head;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int r = 0; r < 2; r++) begin
          for (int c = 0; c < 2; c++) begin
            logic [SIZE_W-1:0] row;
            row = pos_row(part_head.lane[side][l], r);
            head_used[side][4*l+2*r+c] = pos_used(part_head.lane[side][l], r, c);
            head_tag[side][4*l+2*r+c] = {row, pos_col(part_head.lane[side][l], c)};
            head_parity[side][4*l+2*r+c] = row[0];
          end
        end
      end
    end
  end

  always_comb begin
    head_share = '0;
    head_fresh = '0;
    head_kept  = '0;
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < NUM_POS; p++) begin
        logic twin_hit;
        logic carry_hit;
        logic [SRC_W-1:0] twin_src;
        logic [SRC_W-1:0] carry_src;
        twin_hit  = 1'b0;
        carry_hit = 1'b0;
        twin_src  = '0;
        carry_src = '0;
        for (int q = p - 1; q >= 0; q--) begin
          if (head_used[side][q] && head_tag[side][q] == head_tag[side][p]) begin
            twin_hit = 1'b1;
            twin_src = SRC_W'(q);
          end
        end
        for (int q = NUM_POS - 1; q >= 0; q--) begin
          if (prev_valid_r && prev_owner_r[side][q] && prev_tag_r[side][q] == head_tag[side][p])
          begin
            carry_hit = 1'b1;
            carry_src = SRC_W'(q);
          end
        end
        head_share.used[side][p] = head_used[side][p];
        head_share.twin[side][p] = head_used[side][p] && twin_hit;
        head_share.twin_src[side][p] = twin_src;
        head_share.carry[side][p] = head_used[side][p] && !twin_hit && carry_hit;
        head_share.carry_src[side][p] = carry_src;
        head_share.owner[side][p] = head_used[side][p] && !twin_hit;
        if (head_used[side][p] && !twin_hit && !carry_hit) begin
          head_fresh[side][head_parity[side][p]][p] = 1'b1;
        end
        if (head_share.carry[side][p]) begin
          head_kept[side][carry_src] = 1'b1;
        end
      end
    end
  end

  // The last part of a frame keeps nothing, so its release never waits for the next frame
  assign head_frame_last = part_head.eof && !part_head.corner_first;

  // Walker: one new tile per side and row parity per cycle
  logic walk_valid_r;
  fst_part_t walk_r;
  share_t walk_share_r;
  logic [1:0][1:0][NUM_POS-1:0] walk_left_r;
  logic [1:0][1:0][NUM_POS-1:0] walk_rest;
  look_t [1:0][1:0] walk_look;
  logic walk_last;
  logic walk_take;
  logic walk_step;

  logic s0_valid_r;
  fst_fetch_t s0_part_r;
  share_t s0_share_r;
  look_t [1:0][1:0] s0_look_r;
  logic s0_last_r;
  logic s0_take;

  logic s1_valid_r;
  fst_fetch_t s1_part_r;
  share_t s1_share_r;
  look_t [1:0][1:0] s1_look_r;
  logic s1_last_r;
  logic s1_commit;
  logic s1_take;

  always_comb begin
    walk_look = '0;
    walk_rest = '0;
    for (int side = 0; side < 2; side++) begin
      for (int par = 0; par < 2; par++) begin
        logic [SRC_W-1:0] pos;
        /* verilator lint_off UNUSEDSIGNAL */
        // Only the rows and the tile columns of the lane are looked up
        fst_lane_pos_t lane;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [SIZE_W-1:0] row;
        logic [TCOL_W-1:0] col;
        logic [SIZE_W-5:0] col_runs;
        logic [SIZE_W-5:0] left_runs;
        pos = '0;
        for (int p = NUM_POS - 1; p >= 0; p--) begin
          if (walk_left_r[side][par][p]) begin
            pos = SRC_W'(p);
          end
        end
        lane = walk_r.lane[side][pos[SRC_W-1:2]];
        row = pos[1] ? lane.cy1 : lane.cy0;
        col = pos[0] ? lane.cx_hi[SIZE_W-1-:TCOL_W] : lane.cx_lo[SIZE_W-1-:TCOL_W];
        col_runs = {col, 2'b00};
        left_runs = frame_r.width[SIZE_W-1:4] - col_runs;
        walk_look[side][par].valid = walk_left_r[side][par] != '0;
        walk_look[side][par].pos = pos;
        walk_look[side][par].set = tile_set(row, col);
        walk_look[side][par].tag = {row, col};
        walk_look[side][par].row = row;
        walk_look[side][par].col = col;
        walk_look[side][par].reads = (left_runs >= (SIZE_W - 4)'(TILE_READS)) ?
            3'(TILE_READS) : left_runs[2:0];
        walk_rest[side][par] = walk_left_r[side][par] & (walk_left_r[side][par] - 1'b1);
      end
    end
  end

  assign walk_last = walk_rest == '0;
  assign walk_step = walk_valid_r && s0_take;
  assign walk_take = !walk_valid_r || (walk_step && walk_last);
  assign part_pop = walk_take && part_valid && 32'(open_r) < WAIT_DEPTH && !keep_full
      && !keep_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      walk_left_r  <= '0;
      prev_valid_r <= 1'b0;
      keep_zero_r  <= 1'b0;
    end else begin
      if (walk_take) begin
        walk_valid_r <= part_pop;
        walk_left_r  <= part_pop ? head_fresh : '0;
      end else if (walk_step) begin
        walk_left_r <= walk_rest;
      end
      if (part_pop) begin
        prev_valid_r <= !head_frame_last;
      end
      keep_zero_r <= part_pop && head_frame_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (part_pop) begin
      walk_r <= part_head;
      walk_share_r <= head_share;
      prev_tag_r <= head_tag;
      prev_owner_r <= head_share.owner;
    end
  end

  // Keep masks, one per part in order, read by the release of that part
  assign keep_push = (part_pop && prev_valid_r) || keep_zero_r;
  assign keep_in   = keep_zero_r ? '0 : head_kept;

  /* verilator lint_off UNUSEDSIGNAL */
  // Level and empty duplicate o_full and o_valid
  logic [$clog2(WAIT_DEPTH+1)-1:0] keep_level;
  logic keep_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  fst_fifo #(
      .WIDTH(2 * NUM_POS),
      .DEPTH(WAIT_DEPTH),
      .RAM_STORAGE(1'b1)
  ) u_keep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (keep_push),
      .i_wdata(keep_in),
      .o_full (keep_full),
      .i_pop  (keep_pop),
      .o_rdata(keep_head),
      .o_empty(keep_empty),
      .o_valid(keep_valid),
      .o_level(keep_level)
  );

  // Tag read stage
  assign s0_take = !s0_valid_r || s1_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else if (s0_take) begin
      s0_valid_r <= walk_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_step) begin
      s0_part_r  <= part_fetch(walk_r);
      s0_share_r <= walk_share_r;
      s0_look_r  <= walk_look;
      s0_last_r  <= walk_last;
    end
  end

  // Compare stage
  logic [1:0][1:0] hit;
  logic [1:0][1:0][WAY_W-1:0] hit_way;
  logic [1:0][1:0] free;
  logic [1:0][1:0][WAY_W-1:0] victim;
  logic [1:0][1:0] look_ok;
  logic [1:0][1:0] miss;
  logic [1:0][1:0] filled;
  logic [1:0] done;
  logic [TSLOT_W-1:0] done_slot;
  logic done_err;
  logic [1:0] done_r;
  logic [TSLOT_W-1:0] done_slot_r;
  logic done_err_r;
  logic [1:0][1:0] release_tile;
  logic [1:0][1:0][LSLOT_W-1:0] release_slot;
  logic part_closed;
  logic [1:0][NUM_POS-1:0][LSLOT_W-1:0] query_slot;
  logic [1:0][1:0][NUM_POS-1:0] query_ready;
  logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] acc_slot_r;
  logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] slot_now;
  logic [MISS_W-1:0] miss_count;
  logic wait_full;
  logic wait_empty;

  // Committed lookups, handed on one cycle later
  logic s2_push_r;
  fst_fetch_t s2_part_r;
  share_t s2_share_r;
  logic [1:0][1:0] s2_miss_r;
  look_t [1:0][1:0] s2_look_r;
  logic [1:0][1:0][TSLOT_W-1:0] s2_slot_r;

  always_comb begin
    miss_count = '0;
    for (int side = 0; side < 2; side++) begin
      for (int par = 0; par < 2; par++) begin
        look_ok[side][par] = !s1_look_r[side][par].valid || hit[side][par] || free[side][par];
        miss[side][par] = s1_look_r[side][par].valid && !hit[side][par];
        miss_count = miss_count + MISS_W'(miss[side][par]);
      end
    end
  end

  assign s1_commit = s1_valid_r && (&look_ok) && 32'(misses_r) + 32'(miss_count) <= MAX_MISSES;
  assign s1_take   = !s1_valid_r || s1_commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_take) begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r && s1_take) begin
      s1_part_r  <= s0_part_r;
      s1_share_r <= s0_share_r;
      s1_look_r  <= s0_look_r;
      s1_last_r  <= s0_last_r;
    end
  end

  // Fills land in the banks one cycle after the fill engine reports them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      done_r <= done;
    end
  end

  always_ff @(posedge i_clk) begin
    done_slot_r <= done_slot;
    done_err_r  <= done_err;
  end

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar par = 0; par < 2; par++) begin : g_tags
      fst_tcache_tags #(
          .SETS (SETS / 2),
          .PIN_W(PIN_W)
      ) u_tags (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_read        (s0_valid_r && s1_take),
          .i_read_set    (s0_look_r[side][par].set[SET_W-1:1]),
          .i_look_valid  (s1_valid_r && s1_look_r[side][par].valid),
          .i_look_set    (s1_look_r[side][par].set[SET_W-1:1]),
          .i_look_tag    (s1_look_r[side][par].tag),
          .o_hit         (hit[side][par]),
          .o_hit_way     (hit_way[side][par]),
          .o_free        (free[side][par]),
          .o_victim      (victim[side][par]),
          .i_commit      (s1_commit && s1_look_r[side][par].valid),
          .i_commit_reads(s1_look_r[side][par].reads),
          .i_release     (release_tile[side][par]),
          .i_release_slot(release_slot[side][par]),
          .i_done        (done_r[side] && done_slot_r[WAY_W] == 1'(par)),
          .i_done_slot   ({done_slot_r[TSLOT_W-1:WAY_W+1], done_slot_r[WAY_W-1:0]}),
          .i_done_err    (done_err_r),
          .o_filled      (filled[side][par]),
          .i_query_slot  (query_slot[side]),
          .o_query_ready (query_ready[side][par]),
          .i_invalidate  (invalidate)
      );
    end
  end

  // Collect the slots of a part
  always_comb begin
    slot_now = acc_slot_r;
    for (int side = 0; side < 2; side++) begin
      for (int par = 0; par < 2; par++) begin
        if (s1_look_r[side][par].valid) begin
          slot_now[side][s1_look_r[side][par].pos] = {
            s1_look_r[side][par].set, hit[side][par] ? hit_way[side][par] : victim[side][par]
          };
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_commit) begin
      acc_slot_r <= slot_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_push_r <= 1'b0;
      s2_miss_r <= '0;
    end else begin
      s2_push_r <= s1_commit && s1_last_r;
      s2_miss_r <= {4{s1_commit}} & miss;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_commit) begin
      s2_part_r  <= s1_part_r;
      s2_share_r <= s1_share_r;
      s2_look_r  <= s1_look_r;
      for (int side = 0; side < 2; side++) begin
        for (int par = 0; par < 2; par++) begin
          s2_slot_r[side][par] <= slot_now[side][s1_look_r[side][par].pos];
        end
      end
    end
  end

  // Slots of shared tiles: a carried tile from the part pushed before, a twin from its owner
  logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] owner_slot;
  logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] part_slot;
  logic [1:0][NUM_POS-1:0][TSLOT_W-1:0] prev_slot_r;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < NUM_POS; p++) begin
        owner_slot[side][p] = s2_share_r.carry[side][p] ?
            prev_slot_r[side][s2_share_r.carry_src[side][p]] : acc_slot_r[side][p];
      end
      for (int p = 0; p < NUM_POS; p++) begin
        part_slot[side][p] = s2_share_r.twin[side][p] ?
            owner_slot[side][s2_share_r.twin_src[side][p]] : owner_slot[side][p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_push_r) begin
      prev_slot_r <= part_slot;
    end
  end

  // Open parts and misses in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= '0;
      misses_r <= '0;
    end else begin
      open_r   <= open_r + OPEN_W'(part_pop) - OPEN_W'(part_closed);
      misses_r <= misses_r + (s1_commit ? miss_count : '0) - MISS_W'(|filled);
    end
  end

  // Fills
  logic [1:0][AXI_ADDR_W-1:0] side_base;
  logic [1:0][STRIDE_W-1:0] side_stride;
  logic [3:0] miss_valid;
  logic [3:0][TSLOT_W-1:0] miss_slot;
  logic [3:0][SIZE_W-1:0] miss_row;
  logic [3:0][TCOL_W-1:0] miss_col;
  logic [3:0][2:0] miss_reads;
  logic wr_side;
  logic wr_parity;
  logic [1:0] wr_en;
  logic [BANK_AW-1:0] wr_addr;
  logic [1:0][AXI_DATA_W-1:0] wr_data;

  assign side_base   = {frame_r.b_base, frame_r.a_base};
  assign side_stride = {frame_r.b_stride, frame_r.a_stride};

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int par = 0; par < 2; par++) begin
        miss_valid[2*side+par] = s2_miss_r[side][par];
        miss_slot[2*side+par]  = s2_slot_r[side][par];
        miss_row[2*side+par]   = s2_look_r[side][par].row;
        miss_col[2*side+par]   = s2_look_r[side][par].col;
        miss_reads[2*side+par] = s2_look_r[side][par].reads;
      end
    end
  end

  fst_tcache_fill #(
      .SETS(SETS)
  ) u_fill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_base         (side_base),
      .i_stride       (side_stride),
      .i_miss_valid   (miss_valid),
      .i_miss_slot    (miss_slot),
      .i_miss_row     (miss_row),
      .i_miss_col     (miss_col),
      .i_miss_reads   (miss_reads),
      .o_idle         (fill_idle),
      .o_rd_req_valid (o_rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (o_rd_req),
      .i_rd_resp_valid(i_rd_resp_valid),
      .i_rd_resp      (i_rd_resp),
      .o_wr_side      (wr_side),
      .o_wr_parity    (wr_parity),
      .o_wr_en        (wr_en),
      .o_wr_addr      (wr_addr),
      .o_wr_data      (wr_data),
      .o_done         (done),
      .o_done_slot    (done_slot),
      .o_done_err     (done_err)
  );

  // Data
  fst_tcache_data #(
      .SETS      (SETS),
      .WAIT_DEPTH(WAIT_DEPTH)
  ) u_data (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_mode   (i_test_mode),
      .i_gate_en     (i_gate_en),
      .i_part_valid  (s2_push_r),
      .i_part        (s2_part_r),
      .i_part_slot   (part_slot),
      .i_part_used   (s2_share_r.used),
      .i_part_owner  (s2_share_r.owner),
      .i_width       (frame_r.width),
      .o_wait_full   (wait_full),
      .o_wait_empty  (wait_empty),
      .o_query_slot  (query_slot),
      .i_query_ready (query_ready),
      .i_wr_side     (wr_side),
      .i_wr_parity   (wr_parity),
      .i_wr_en       (wr_en),
      .i_wr_addr     (wr_addr),
      .i_wr_data     (wr_data),
      .i_keep_valid  (keep_valid),
      .i_keep        (keep_head),
      .o_keep_pop    (keep_pop),
      .o_release     (release_tile),
      .o_release_slot(release_slot),
      .o_part_closed (part_closed),
      .o_tap_valid   (o_tap_valid),
      .i_tap_ready   (i_tap_ready),
      .o_tap         (o_tap),
      .o_ofr_done    (o_ofr_done)
  );

  assign o_busy = !drained || o_tap_valid;

`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rec_ready);
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rd_req_valid && !o_tap_valid && !o_ofr_done);
  // Tiles of one set needed by one part on one side
  logic [1:0] set_overbooked;
  always_comb begin
    set_overbooked = '0;
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < NUM_POS; p++) begin
        int unsigned   same;
        fst_lane_pos_t lane_p;
        lane_p = walk_r.lane[side][p/4];
        same   = 0;
        for (int k = 0; k < NUM_POS; k++) begin
          fst_lane_pos_t lane_k;
          lane_k = walk_r.lane[side][k/4];
          if (walk_share_r.used[side][p] && walk_share_r.used[side][k] && tile_set(
                  pos_row(lane_p, (p / 2) % 2), pos_col(lane_p, p % 2)
              ) == tile_set(
                  pos_row(lane_k, (k / 2) % 2), pos_col(lane_k, k % 2)
              ) && {pos_row(
                  lane_p, (p / 2) % 2
              ), pos_col(
                  lane_p, p % 2
              )} != {pos_row(
                  lane_k, (k / 2) % 2
              ), pos_col(
                  lane_k, k % 2
              )}) begin
            same++;
          end
        end
        if (walk_share_r.used[side][p] && same + 1 > NUM_LANES) begin
          set_overbooked[side] = 1'b1;
        end
      end
    end
  end

  a_part_sets_within_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r |-> set_overbooked == '0 && NUM_LANES < WAYS);
  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && !o_rec_ready |=> i_rec_valid && $stable(
      i_rec
  ));
  a_rec_first_is_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && o_rec_ready && i_rec.sof |-> drained);
  a_misses_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(misses_r) <= MAX_MISSES);
  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(open_r) <= WAIT_DEPTH);
  a_wait_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_push_r |-> !wait_full);
  a_invalidate_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    invalidate |-> fill_idle && misses_r == '0 && wait_empty);
  a_one_fill_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(filled));
  a_keep_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep_push |-> !keep_full);
  a_carry_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    part_pop |-> (head_share.carry & head_share.twin) == '0);
  a_part_closed_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_closed |-> open_r != '0);
  a_not_lone_b_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r && walk_r.lone |-> walk_share_r.used[1] == '0);
`endif

endmodule
