// Unit testbench of the motion estimator with its search window and SAD array
`include "tb_read_server.svh"

module tb_me
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    parameter bit BIDIR_EN = 1'b1,
    parameter int unsigned MAX_WIDTH = 3840
);

  localparam int unsigned MAX_HEIGHT = 2160;
  localparam logic [31:0] WS_BASE = 32'h1000_0000;

  // Reference model
  import "DPI-C" function void fst_model_init(input int cadence_en, input int bidir_en,
                                              input int cmf_en, input int max_width,
                                              input int max_height);
  import "DPI-C" function void fst_model_mem_write_word(input int unsigned addr,
                                                        input int unsigned data);
  import "DPI-C" function int fst_model_me_pair(
      input int unsigned a_plane, input int unsigned b_plane, input int pitch,
      input int unsigned bstat, input int bstat_pitch, input int prev_valid,
      input int unsigned prev_fwd, input int unsigned prev_bwd, input int field_pitch,
      input int width, input int height, input int range_x, input int range_y,
      input int me_thresh, input int bidir_en, input int pair_bad);
  import "DPI-C" function int fst_model_me_raw(input int field, input int bx, input int by,
                                               output int vx, output int vy, output int sad);
  import "DPI-C" function int fst_model_me_row_candidates(input int field, input int by);
  import "DPI-C" function int fst_model_me_path(input int field, input int bx, input int by);

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  string test_name;
  int errors = 0;
  longint unsigned watchdog = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // ------------------------------------------------------------------
  // Units under test
  // ------------------------------------------------------------------
  logic test_mode = 1'b0;
  logic gate_en = 1'b1;
  logic est_valid = 1'b0;
  logic est_ready;
  fst_est_ctx_t est_ctx = '0;
  logic swin_start;
  fst_swin_ctx_t swin_ctx;
  logic [BROW_W-1:0] swin_row;
  logic swin_row_ready;
  logic swin_row_release;
  logic swin_rd_valid;
  fst_swin_req_t swin_rd_req;
  logic swin_data_valid;
  fst_swin_data_t swin_data;
  logic swin_err;
  logic swin_busy;
  logic sad_in_valid;
  fst_blk_t sad_cur;
  fst_blk_t sad_cand;
  fst_sad_tag_t sad_in_tag;
  logic sad_valid;
  logic [SAD_W-1:0] sad;
  fst_sad_tag_t sad_tag;
  logic sad_clk_en;
  logic win_req_valid;
  logic win_req_ready = 1'b0;
  fst_rd_req_t win_req;
  logic win_resp_valid = 1'b0;
  fst_rd_resp_t win_resp = '0;
  logic fld_req_valid;
  logic fld_req_ready = 1'b0;
  fst_rd_req_t fld_req;
  logic fld_resp_valid = 1'b0;
  fst_rd_resp_t fld_resp = '0;
  logic vec_valid;
  logic vec_ready = 1'b0;
  fst_raw_vec_t vec;
  logic me_err;
  logic me_busy;

  fst_me #(
      .BIDIR_EN (BIDIR_EN),
      .MAX_WIDTH(MAX_WIDTH)
  ) u_me (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_test_mode       (test_mode),
      .i_gate_en         (gate_en),
      .i_est_valid       (est_valid),
      .o_est_ready       (est_ready),
      .i_est_ctx         (est_ctx),
      .o_swin_start      (swin_start),
      .o_swin_ctx        (swin_ctx),
      .o_swin_row        (swin_row),
      .i_swin_row_ready  (swin_row_ready),
      .o_swin_row_release(swin_row_release),
      .o_swin_rd_valid   (swin_rd_valid),
      .o_swin_rd_req     (swin_rd_req),
      .i_swin_rd_valid   (swin_data_valid),
      .i_swin_rd_data    (swin_data),
      .i_swin_err        (swin_err),
      .o_sad_valid       (sad_in_valid),
      .o_sad_cur         (sad_cur),
      .o_sad_cand        (sad_cand),
      .o_sad_tag         (sad_in_tag),
      .i_sad_valid       (sad_valid),
      .i_sad             (sad),
      .i_sad_tag         (sad_tag),
      .o_fld_req_valid   (fld_req_valid),
      .i_fld_req_ready   (fld_req_ready),
      .o_fld_req         (fld_req),
      .i_fld_resp_valid  (fld_resp_valid),
      .i_fld_resp        (fld_resp),
      .o_vec_valid       (vec_valid),
      .i_vec_ready       (vec_ready),
      .o_vec             (vec),
      .o_err             (me_err),
      .o_busy            (me_busy)
  );

  fst_swin #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_swin (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_mode  (test_mode),
      .i_gate_en    (gate_en),
      .i_start      (swin_start),
      .i_ctx        (swin_ctx),
      .i_row        (swin_row),
      .o_row_ready  (swin_row_ready),
      .i_row_release(swin_row_release),
      .i_rd_valid   (swin_rd_valid),
      .i_rd_req     (swin_rd_req),
      .o_rd_valid   (swin_data_valid),
      .o_rd_data    (swin_data),
      .o_req_valid  (win_req_valid),
      .i_req_ready  (win_req_ready),
      .o_req        (win_req),
      .i_resp_valid (win_resp_valid),
      .i_resp       (win_resp),
      .o_err        (swin_err),
      .o_busy       (swin_busy)
  );

  fst_sad_array u_sad (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_test_mode(test_mode),
      .i_gate_en  (gate_en),
      .i_valid    (sad_in_valid),
      .i_cur      (sad_cur),
      .i_cand     (sad_cand),
      .i_tag      (sad_in_tag),
      .o_valid    (sad_valid),
      .o_sad      (sad),
      .o_tag      (sad_tag),
      .o_clk_en   (sad_clk_en)
  );

  // ------------------------------------------------------------------
  // Memory: one image, window reads on ID 6 and field reads on ID 7
  // ------------------------------------------------------------------
  tb_mem mem = new();
  tb_read_server win_server = new("window reads", mem, 3'd6, CAP_SWIN);
  tb_read_server fld_server = new("field reads", mem, 3'd7, CAP_FIELD);

  function automatic void write_word(logic [31:0] addr, logic [31:0] data);
    for (int k = 0; k < 4; k++) mem.write_byte(addr + 32'(k), data[8*k+:8]);
    fst_model_mem_write_word(addr, data);
  endfunction

  logic win_valid_q = 1'b0;
  fst_rd_req_t win_req_q;
  logic fld_valid_q = 1'b0;
  fst_rd_req_t fld_req_q;
  bit in_reset_q = 1'b0;
  int vec_stall_pct = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_server.reset();
      fld_server.reset();
      win_req_ready <= 1'b0;
      fld_req_ready <= 1'b0;
      win_resp_valid <= 1'b0;
      fld_resp_valid <= 1'b0;
      vec_ready <= 1'b0;
      win_valid_q <= 1'b0;
      fld_valid_q <= 1'b0;
      if (in_reset_q && (est_ready || vec_valid || win_req_valid || fld_req_valid || sad_in_valid))
        fail($sformatf("output high in reset: est_ready %0d vec_valid %0d window req %0d field req %0d SAD valid %0d",
                       est_ready, vec_valid, win_req_valid, fld_req_valid, sad_in_valid));
      in_reset_q <= 1'b1;
    end else begin
      fst_rd_resp_t beat;
      in_reset_q <= 1'b0;

      // Requests hold until taken
      if (win_valid_q && !(win_req_valid && win_req == win_req_q)) fail("window read request dropped or changed");
      if (fld_valid_q && !(fld_req_valid && fld_req == fld_req_q)) fail("field read request dropped or changed");
      win_valid_q <= win_req_valid && !win_req_ready;
      win_req_q <= win_req;
      fld_valid_q <= fld_req_valid && !fld_req_ready;
      fld_req_q <= fld_req;

      if (win_req_valid && win_req_ready) win_server.accept(win_req, cycle);
      if (fld_req_valid && fld_req_ready) fld_server.accept(fld_req, cycle);
      win_req_ready <= win_server.next_ready();
      fld_req_ready <= fld_server.next_ready();
      win_resp_valid <= win_server.respond(cycle, beat);
      win_resp <= beat;
      fld_resp_valid <= fld_server.respond(cycle, beat);
      fld_resp <= beat;
      vec_ready <= $urandom_range(99) >= vec_stall_pct;
    end
  end

  // ------------------------------------------------------------------
  // Pair setup
  // ------------------------------------------------------------------
  typedef enum {
    CONTENT_TEXTURE,
    CONTENT_SHIFT,
    CONTENT_HALF,
    CONTENT_SPRITE,
    CONTENT_FLAT,
    CONTENT_NOISE
  } content_e;

  typedef struct {
    int width;
    int height;
    int range_x;
    int range_y;
    int me_thresh;
    content_e content;
    int shift_x;
    int shift_y;
    int static_pct;
    bit prev_valid;
    bit pair_bad;
    int win_errors;
    int fld_errors;
  } pair_cfg_t;

  // Value noise on an 8-pixel lattice with a fine grain, defined for any position
  function automatic int hash(int seed, int i, int j);
    int unsigned h;
    h = 32'(i) * 32'd73856093 ^ 32'(j) * 32'd19349663 ^ 32'(seed) * 32'd83492791;
    h = h ^ (h >> 13);
    h = h * 32'd1274126177;
    h = h ^ (h >> 16);
    return int'(h & 32'hff);
  endfunction

  function automatic int texture(int seed, int u, int v);
    int i = u >>> 3;
    int j = v >>> 3;
    int fx = u & 7;
    int fy = v & 7;
    int value;
    value = ((hash(seed, i, j) * (8 - fx) + hash(seed, i + 1, j) * fx) * (8 - fy)
             + (hash(seed, i, j + 1) * (8 - fx) + hash(seed, i + 1, j + 1) * fx) * fy) >>> 6;
    value += (hash(seed + 7, u, v) & 31) - 16;
    if (value < 0) value = 0;
    if (value > 255) value = 255;
    return value;
  endfunction

  pair_cfg_t cfg;
  logic [31:0] a_slot;
  logic [31:0] b_slot;
  int width2;
  int height2;
  int pitch;
  int cols;
  int rows;
  int bstat_pitch;
  int field_pitch;
  int seed_a;
  int seed_b;
  int flat_a;
  int flat_b;
  int sprite_x;
  int sprite_y;
  int sprite_w;
  int sprite_h;

  function automatic int pixel(bit plane_b, int u, int v);
    case (cfg.content)
      CONTENT_FLAT: return plane_b ? flat_b : flat_a;
      CONTENT_NOISE: return hash(plane_b ? seed_b : seed_a, u, v);
      CONTENT_SHIFT:
        return plane_b ? texture(seed_a, u - cfg.shift_x, v - cfg.shift_y) : texture(seed_a, u, v);
      CONTENT_HALF: begin
        if (!plane_b) return texture(seed_a, u, v);
        return (texture(seed_a, u - cfg.shift_x, v - cfg.shift_y)
                + texture(seed_a, u - cfg.shift_x - 1, v - cfg.shift_y)
                + texture(seed_a, u - cfg.shift_x, v - cfg.shift_y - 1)
                + texture(seed_a, u - cfg.shift_x - 1, v - cfg.shift_y - 1) + 2) >> 2;
      end
      CONTENT_SPRITE: begin
        int sx = sprite_x + (plane_b ? cfg.shift_x : 0);
        int sy = sprite_y + (plane_b ? cfg.shift_y : 0);
        if (u >= sx && u < sx + sprite_w && v >= sy && v < sy + sprite_h)
          return texture(seed_b, u - sx, v - sy);
        return texture(seed_a, u, v);
      end
      default: return plane_b ? texture(seed_b, u, v) : texture(seed_a, u, v);
    endcase
  endfunction

  function automatic int round64(int bytes);
    return ((bytes + 63) / 64) * 64;
  endfunction

  function automatic int rand_vec(int limit);
    return $urandom_range(0, 2 * limit) - limit;
  endfunction

  task automatic setup_pair();
    int slot_a = $urandom_range(0, 4);
    int slot_b = (slot_a + $urandom_range(1, 4)) % 5;
    a_slot = WS_BASE + 32'(slot_a) * WS_SLOT_SIZE;
    b_slot = WS_BASE + 32'(slot_b) * WS_SLOT_SIZE;
    width2 = cfg.width / 2;
    height2 = cfg.height / 2;
    pitch = round64(width2);
    cols = cfg.width / 16;
    rows = (cfg.height + 15) / 16;
    bstat_pitch = round64(2 * cols);
    field_pitch = round64(4 * cols);
    seed_a = $urandom();
    seed_b = $urandom();
    flat_a = $urandom_range(0, 255);
    flat_b = $urandom_range(0, 1) ? flat_a : $urandom_range(0, 255);
    sprite_w = $urandom_range(16, width2 / 2);
    sprite_h = $urandom_range(16, height2 / 2);
    sprite_x = $urandom_range(0, width2 - sprite_w);
    sprite_y = $urandom_range(0, height2 - sprite_h);
    mem.clear();

    // Luma planes, padding included
    for (int p = 0; p < 2; p++) begin
      logic [31:0] base = p == 0 ? a_slot : b_slot;
      for (int v = 0; v < height2; v++) begin
        for (int u = 0; u < pitch; u += 4) begin
          logic [31:0] word;
          for (int k = 0; k < 4; k++) word[8*k+:8] = u + k < width2 ? 8'(pixel(p == 1, u + k, v)) : 8'd0;
          write_word(base + 32'(v * pitch + u), word);
        end
      end
    end

    // Block statistics of B
    for (int by = 0; by < rows; by++) begin
      for (int bx = 0; bx < cols; bx += 2) begin
        logic [31:0] word = '0;
        for (int k = 0; k < 2; k++) begin
          if (bx + k < cols) begin
            word[16*k+:14] = 14'($urandom());
            if ($urandom_range(0, 3) == 0) word[16*k+:14] = 14'($urandom_range(0, 400));
            word[16*k+15] = $urandom_range(0, 99) < cfg.static_pct;
          end
        end
        write_word(b_slot + WS_BSTAT_OFS + 32'(by * bstat_pitch + 2 * bx), word);
      end
      for (int ofs = ((2 * cols + 3) / 4) * 4; ofs < bstat_pitch; ofs += 4)
        write_word(b_slot + WS_BSTAT_OFS + 32'(by * bstat_pitch + ofs), '0);
    end

    // Previous pair's final fields in A's slot
    for (int f = 0; f < 2; f++) begin
      logic [31:0] base = a_slot + (f == 0 ? WS_FWD_OFS : WS_BWD_OFS);
      for (int by = 0; by < rows; by++) begin
        for (int bx = 0; bx < field_pitch / 4; bx++) begin
          logic [31:0] rec = '0;
          if (bx < cols) begin
            rec[7:0] = 8'(rand_vec(96));
            rec[15:8] = 8'(rand_vec(48));
            if ($urandom_range(0, 3) == 0) begin
              rec[7:0] = 8'(2 * cfg.shift_x + rand_vec(1));
              rec[15:8] = 8'(2 * cfg.shift_y + rand_vec(1));
            end
            rec[17:16] = 2'($urandom());
            rec[31:24] = 8'($urandom());
          end
          write_word(base + 32'(by * field_pitch + 4 * bx), rec);
        end
      end
    end

    // Legal reads and errors
    win_server.legal_lo.delete();
    win_server.legal_hi.delete();
    fld_server.legal_lo.delete();
    fld_server.legal_hi.delete();
    win_server.err_line.delete();
    fld_server.err_line.delete();
    win_server.clear_counts();
    fld_server.clear_counts();
    win_server.add_legal(a_slot, a_slot + 32'(height2 * pitch));
    win_server.add_legal(b_slot, b_slot + 32'(height2 * pitch));
    fld_server.add_legal(b_slot + WS_BSTAT_OFS, b_slot + WS_BSTAT_OFS + 32'(rows * bstat_pitch));
    if (cfg.prev_valid) begin
      fld_server.add_legal(a_slot + WS_FWD_OFS, a_slot + WS_FWD_OFS + 32'(rows * field_pitch));
      fld_server.add_legal(a_slot + WS_BWD_OFS, a_slot + WS_BWD_OFS + 32'(rows * field_pitch));
    end
    for (int k = 0; k < cfg.win_errors; k++) begin
      logic [31:0] base = $urandom_range(0, 1) ? a_slot : b_slot;
      win_server.err_line[base + 32'($urandom_range(0, height2 - 1) * pitch)] = 2'b11;
    end
    for (int k = 0; k < cfg.fld_errors; k++) begin
      if (cfg.prev_valid && k % 2 == 1)
        fld_server.err_line[a_slot + WS_FWD_OFS + 32'($urandom_range(0, rows - 1) * field_pitch)] = 2'b01;
      else
        fld_server.err_line[b_slot + WS_BSTAT_OFS + 32'($urandom_range(0, rows - 1) * bstat_pitch)] = 2'b10;
    end
  endtask

  // ------------------------------------------------------------------
  // Expected raw vectors and their checker
  // ------------------------------------------------------------------
  typedef struct {
    int bx;
    int by;
    int vx;
    int vy;
    int sad;
  } raw_t;

  raw_t expected[2][$];
  int vectors_left;
  int vectors_seen[2];
  bit compare_vectors;
  bit err_expected;
  longint unsigned start_cycle;
  longint unsigned last_vec_cycle;
  longint unsigned sad_inputs;
  int path_count[2][4];
  int model_candidates;
  int max_row_candidates;

  function automatic void model_pair();
    int rc;
    int range_x = cfg.range_x > 96 ? 96 : cfg.range_x;
    int range_y = cfg.range_y > 48 ? 48 : cfg.range_y;
    rc = fst_model_me_pair(a_slot, b_slot, pitch, b_slot + WS_BSTAT_OFS, bstat_pitch,
                           int'(cfg.prev_valid), a_slot + WS_FWD_OFS, a_slot + WS_BWD_OFS,
                           field_pitch, cfg.width, cfg.height, cfg.range_x, cfg.range_y,
                           cfg.me_thresh, int'(BIDIR_EN), int'(cfg.pair_bad));
    if (rc != 0) fail($sformatf("model refused the pair (%0d)", rc));
    model_candidates = 0;
    max_row_candidates = 0;
    foreach (path_count[f, p]) path_count[f][p] = 0;
    for (int f = 0; f < (BIDIR_EN ? 2 : 1); f++) begin
      expected[f].delete();
      for (int by = 0; by < rows; by++) begin
        int count = fst_model_me_row_candidates(f, by);
        model_candidates += count;
        if (count > max_row_candidates) max_row_candidates = count;
        if (count > 48 * cols) fail($sformatf("model field %0d row %0d evaluates %0d candidates", f, by, count));
        for (int bx = 0; bx < cols; bx++) begin
          raw_t r;
          int path;
          r.bx = bx;
          r.by = by;
          if (fst_model_me_raw(f, bx, by, r.vx, r.vy, r.sad) != 0) fail("model has no raw vector");
          if (r.vx > range_x || r.vx < -range_x || r.vy > range_y || r.vy < -range_y)
            fail($sformatf("model vector (%0d, %0d) outside the range", r.vx, r.vy));
          expected[f].push_back(r);
          path = fst_model_me_path(f, bx, by);
          if (path >= 0 && path < 4) path_count[f][path]++;
        end
      end
    end
    vectors_left = expected[0].size() + expected[1].size();
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (sad_in_valid) sad_inputs++;
      if (vec_valid && vec_ready) begin
        int f;
        int range_x;
        int range_y;
        int vx;
        int vy;
        f = int'(vec.field);
        range_x = cfg.range_x > 96 ? 96 : cfg.range_x;
        range_y = cfg.range_y > 48 ? 48 : cfg.range_y;
        vx = int'(vec.vx);
        vy = int'(vec.vy);
        if (!BIDIR_EN && f != 0) fail("backward vector in a forward-only build");
        if (vx > range_x || vx < -range_x || vy > range_y || vy < -range_y)
          fail($sformatf("field %0d vector (%0d, %0d) outside +-%0d by +-%0d", f, vx, vy, range_x, range_y));
        if (expected[f].size() == 0) begin
          fail($sformatf("extra vector in field %0d", f));
        end else begin
          raw_t r;
          r = expected[f].pop_front();
          vectors_seen[f]++;
          vectors_left--;
          last_vec_cycle = cycle;
          if (compare_vectors && (vx != r.vx || vy != r.vy || int'(vec.sad) != r.sad))
            fail($sformatf("field %0d block (%0d, %0d): vector (%0d, %0d) SAD %0d, model (%0d, %0d) SAD %0d path %0d",
                           f, r.bx, r.by, vx, vy, vec.sad, r.vx, r.vy, r.sad, fst_model_me_path(f, r.bx, r.by)));
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    est_valid <= 1'b0;
    tick(cycles);
    rst_n <= 1'b1;
  endtask

  task automatic start_pair();
    longint unsigned t0;
    est_ctx.seq_a <= 16'($urandom());
    est_ctx.seq_b <= 16'($urandom());
    est_ctx.a_slot_base <= a_slot;
    est_ctx.b_slot_base <= b_slot;
    est_ctx.prev_field_valid <= cfg.prev_valid;
    est_ctx.pair_bad <= cfg.pair_bad;
    est_ctx.cfg <= fst_frame_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    est_ctx.cfg.width <= SIZE_W'(cfg.width);
    est_ctx.cfg.height <= SIZE_W'(cfg.height);
    est_ctx.cfg.range_x <= 7'(cfg.range_x);
    est_ctx.cfg.range_y <= 6'(cfg.range_y);
    est_ctx.cfg.me_thresh <= 16'(cfg.me_thresh);
    est_valid <= 1'b1;
    t0 = cycle;
    tick();
    while (!est_ready) begin
      if (cycle - t0 > 100000) begin
        fail("estimator never ready");
        break;
      end
      tick();
    end
    est_valid <= 1'b0;
    start_cycle = cycle;
    sad_inputs = 0;
    vectors_seen = '{0, 0};
  endtask

  // Waits for every vector, then checks the error flag, idle and the read counts
  task automatic finish_pair(longint unsigned limit);
    longint unsigned cycles;
    while (vectors_left > 0) begin
      if (cycle - start_cycle > limit) begin
        fail($sformatf("pair stuck with %0d forward and %0d backward vectors left", expected[0].size(),
                       expected[1].size()));
        return;
      end
      tick();
    end
    cycles = last_vec_cycle - start_cycle;
    tick();
    if (me_err != err_expected) fail($sformatf("o_err %0d after the last vector, expected %0d", me_err, err_expected));
    tick(400);
    if (vec_valid) fail("vector after the last one");
    if (me_busy || swin_busy) fail($sformatf("busy after the pair (estimator %0d, window %0d)", me_busy, swin_busy));
    if (!win_server.idle() || !fld_server.idle()) fail("reads in flight after the pair");
    if (me_err != err_expected) fail("o_err changed after the pair");
    if (err_expected && win_server.err_beats + fld_server.err_beats == 0) fail("no error injected");
    if (!est_ready) fail("estimator not ready after the pair");
    $display("pair %0dx%0d range %0dx%0d thresh %0d content %s: %0d cycles, %0d SAD inputs, model %0d candidates (row max %0d of %0d), %0.2f cycles per candidate, %0d window and %0d field reads",
             cfg.width, cfg.height, cfg.range_x, cfg.range_y, cfg.me_thresh, cfg.content.name(), cycles,
             sad_inputs, model_candidates, max_row_candidates, 48 * cols,
             real'(cycles) / real'(sad_inputs == 0 ? 1 : sad_inputs), win_server.accepted, fld_server.accepted);
    $display("  paths forward %0d static %0d predictors %0d step %0d main, backward %0d %0d %0d %0d",
             path_count[0][0], path_count[0][1], path_count[0][2], path_count[0][3],
             path_count[1][0], path_count[1][1], path_count[1][2], path_count[1][3]);
    if (compare_vectors && sad_inputs != longint'(model_candidates))
      fail($sformatf("%0d SAD inputs for %0d model candidates", sad_inputs, model_candidates));
  endtask

  function automatic void default_cfg();
    cfg.width = 16 * $urandom_range(4, 40);
    cfg.height = 4 * $urandom_range(16, 90);
    cfg.range_x = 96;
    cfg.range_y = 48;
    cfg.me_thresh = $urandom_range(0, 600);
    cfg.content = CONTENT_SHIFT;
    cfg.shift_x = rand_vec(12);
    cfg.shift_y = rand_vec(8);
    cfg.static_pct = 10;
    cfg.prev_valid = $urandom_range(0, 1);
    cfg.pair_bad = 1'b0;
    cfg.win_errors = 0;
    cfg.fld_errors = 0;
  endfunction

  task automatic run_pair(longint unsigned limit = 3000000);
    setup_pair();
    model_pair();
    $display("start %0dx%0d range %0dx%0d thresh %0d content %s shift (%0d, %0d) static %0d%% prev %0d errors %0d/%0d",
             cfg.width, cfg.height, cfg.range_x, cfg.range_y, cfg.me_thresh, cfg.content.name(), cfg.shift_x,
             cfg.shift_y, cfg.static_pct, cfg.prev_valid, cfg.win_errors, cfg.fld_errors);
    if (rows <= 8) begin
      for (int f = 0; f < (BIDIR_EN ? 2 : 1); f++) begin
        string line = "";
        for (int by = 0; by < rows; by++) line = {line, $sformatf(" %0d", fst_model_me_row_candidates(f, by))};
        $display("  model candidates per row, field %0d:%s (cap %0d)", f, line, 48 * cols);
      end
    end
    compare_vectors = cfg.win_errors == 0 && cfg.fld_errors == 0 && !cfg.pair_bad;
    err_expected = cfg.win_errors != 0 || cfg.fld_errors != 0;
    start_pair();
    finish_pair(limit);
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "shift";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 20000000;
    fst_model_init(1, int'(BIDIR_EN), 1, 3840, 2160);
    rst_n = 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick();

    case (test_name)
      // Integer and half-pixel motion with vectors off every frame edge
      "shift": begin
        win_server.stall_pct = 10;
        win_server.gap_pct = 10;
        vec_stall_pct = 20;
        default_cfg();
        cfg.width = 320;
        cfg.height = 180;
        run_pair();
        default_cfg();
        cfg.content = CONTENT_HALF;
        run_pair();
        default_cfg();
        cfg.width = 64;
        cfg.height = 64;
        cfg.shift_x = 20;
        cfg.shift_y = -12;
        run_pair();
      end
      "sprite": begin
        vec_stall_pct = 30;
        default_cfg();
        cfg.width = 640;
        cfg.height = 360;
        cfg.content = CONTENT_SPRITE;
        cfg.prev_valid = 1'b1;
        cfg.static_pct = 30;
        run_pair();
      end
      // Ties: flat planes, equal and different
      "flat": begin
        repeat (3) begin
          default_cfg();
          cfg.width = 64;
          cfg.height = 64;
          cfg.content = CONTENT_FLAT;
          cfg.me_thresh = $urandom_range(0, 1) ? 0 : $urandom_range(0, 3000);
          cfg.static_pct = 0;
          run_pair();
        end
      end
      // Noise exhausts the candidate budget
      "noise": begin
        default_cfg();
        cfg.width = 320;
        cfg.height = 180;
        cfg.content = CONTENT_NOISE;
        cfg.me_thresh = 0;
        cfg.static_pct = 0;
        run_pair();
      end
      // Every path: static, predictors only, step search, main path
      "paths": begin
        int seen[4] = '{0, 0, 0, 0};
        default_cfg();
        cfg.width = 320;
        cfg.height = 180;
        cfg.content = CONTENT_SPRITE;
        cfg.shift_x = 30;
        cfg.shift_y = 14;
        cfg.me_thresh = 200;
        cfg.static_pct = 15;
        cfg.prev_valid = 1'b1;
        run_pair();
        foreach (seen[p]) seen[p] += path_count[0][p] + path_count[1][p];
        default_cfg();
        cfg.width = 192;
        cfg.height = 128;
        cfg.content = CONTENT_TEXTURE;
        cfg.me_thresh = 0;
        run_pair();
        foreach (seen[p]) seen[p] += path_count[0][p] + path_count[1][p];
        foreach (seen[p]) if (seen[p] == 0) fail($sformatf("path %0d never taken", p));
      end
      // Search ranges 0, small, odd, largest and above the largest
      "ranges": begin
        int range_x[6] = '{0, 2, 13, 96, 127, 5};
        int range_y[6] = '{0, 1, 7, 48, 63, 0};
        foreach (range_x[k]) begin
          default_cfg();
          cfg.width = 64 + 16 * $urandom_range(0, 4);
          cfg.height = 64;
          cfg.range_x = range_x[k];
          cfg.range_y = range_y[k];
          cfg.shift_x = rand_vec(20);
          cfg.shift_y = rand_vec(12);
          cfg.content = k % 2 ? CONTENT_SPRITE : CONTENT_SHIFT;
          run_pair();
        end
      end
      // Frame sizes, a partial last block row included
      "sizes": begin
        int widths[3] = '{64, 320, 640};
        int heights[3] = '{64, 180, 360};
        foreach (widths[k]) begin
          default_cfg();
          cfg.width = widths[k];
          cfg.height = heights[k];
          cfg.content = k == 1 ? CONTENT_SPRITE : CONTENT_SHIFT;
          run_pair();
        end
      end
      "err": begin
        default_cfg();
        cfg.width = 192;
        cfg.height = 96;
        cfg.win_errors = 1;
        run_pair();
        default_cfg();
        cfg.width = 192;
        cfg.height = 96;
        cfg.prev_valid = 1'b1;
        cfg.fld_errors = 2;
        run_pair();
        default_cfg();
        cfg.width = 128;
        cfg.height = 64;
        cfg.fld_errors = 1;
        cfg.prev_valid = 1'b0;
        run_pair();
        // Error cleared at the next pair
        default_cfg();
        cfg.width = 128;
        cfg.height = 64;
        run_pair();
      end
      // Reset in mid-estimation, then a pair started in the first cycle after it
      "reset": begin
        longint unsigned reset_cycle;
        vec_stall_pct = 20;
        default_cfg();
        cfg.width = 320;
        cfg.height = 180;
        setup_pair();
        model_pair();
        start_pair();
        tick($urandom_range(200, 30000));
        do_reset($urandom_range(1, 5));
        default_cfg();
        cfg.width = 192;
        cfg.height = 96;
        setup_pair();
        model_pair();
        compare_vectors = 1'b1;
        err_expected = 1'b0;
        reset_cycle = cycle;
        start_pair();
        if (start_cycle != reset_cycle + 1) fail("start not taken in the first cycle after reset");
        finish_pair(3000000);
      end
      // Cycles per pair and per candidate at speed
      "perf": begin
        default_cfg();
        cfg.width = 640;
        cfg.height = 360;
        cfg.content = CONTENT_SPRITE;
        cfg.me_thresh = 300;
        cfg.static_pct = 10;
        run_pair();
        default_cfg();
        cfg.width = 3840;
        cfg.height = 64;
        cfg.content = CONTENT_SHIFT;
        cfg.me_thresh = 300;
        run_pair();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    errors += win_server.errors + fld_server.errors;
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("TEST %s FAILED", test_name);
      $finish;
    end
  end

endmodule
