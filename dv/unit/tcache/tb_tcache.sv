// Unit testbench of the projection planner and the tile cache
module tb_tcache
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840
);

  localparam int LATENCY = 160;
  localparam int MAX_DISP = (1 << (DISP_W - 1)) - 1;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Test controls
  string test_name;
  bit use_plan;
  int mem_stall_pct;
  int resp_gap_pct;
  int tap_stall_pct;
  bit long_stalls;
  int stall_left = 0;
  int long_stall_count = 0;
  int rec_gap_pct;
  int errors = 0;
  int checked = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // DUT
  logic ofr_valid;
  logic ofr_ready;
  fst_ofr_ctx_t ofr_ctx;
  logic fld_req_valid;
  fst_rd_req_t fld_req;
  logic plan_rec_valid;
  logic plan_rec_ready;
  fst_plan_rec_t plan_rec;
  logic tb_rec_valid;
  fst_plan_rec_t tb_rec;
  logic rec_valid;
  logic rec_ready;
  fst_plan_rec_t rec;
  logic rd_req_valid;
  logic rd_req_ready;
  fst_rd_req_t rd_req;
  logic rd_resp_valid;
  fst_rd_resp_t rd_resp;
  logic tap_valid;
  logic tap_ready;
  fst_tap_beat_t tap;
  logic ofr_done;
  logic busy;
  logic gate_en;
  logic test_mode;

  fst_plan u_plan (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ofr_valid     (ofr_valid),
      .o_ofr_ready     (ofr_ready),
      .i_ofr_ctx       (ofr_ctx),
      .o_fld_req_valid (fld_req_valid),
      .i_fld_req_ready (1'b0),
      .o_fld_req       (fld_req),
      .i_fld_resp_valid(1'b0),
      .i_fld_resp      ('0),
      .o_rec_valid     (plan_rec_valid),
      .i_rec_ready     (plan_rec_ready),
      .o_rec           (plan_rec)
  );

  assign rec_valid = use_plan ? plan_rec_valid : tb_rec_valid;
  assign rec = use_plan ? plan_rec : tb_rec;
  assign plan_rec_ready = use_plan && rec_ready;

  fst_tcache #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_tc (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_mode    (test_mode),
      .i_gate_en      (gate_en),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .o_rd_req_valid (rd_req_valid),
      .i_rd_req_ready (rd_req_ready),
      .o_rd_req       (rd_req),
      .i_rd_resp_valid(rd_resp_valid),
      .i_rd_resp      (rd_resp),
      .o_tap_valid    (tap_valid),
      .i_tap_ready    (tap_ready),
      .o_tap          (tap),
      .o_ofr_done     (ofr_done),
      .o_busy         (busy)
  );

  // ------------------------------------------------------------------
  // Memory contents and error lines
  // ------------------------------------------------------------------
  function automatic logic [31:0] mem_word(logic [31:0] addr);
    logic [31:0] h;
    h = addr * 32'h9E37_79B1;
    h = h ^ (h >> 15) ^ (addr << 7);
    return h * 32'h85EB_CA6B;
  endfunction

  // 1: every read fails, 2: only the first read fails
  int err_kind[logic [31:0]];
  int err_beats[logic [31:0]];
  int err_frame[logic [31:0]];
  int tc_frame = -1;

  // Frames known to the cache, by tcache frame index
  fst_plan_frame_t frames[int];

  function automatic int clampi(int v, int lo, int hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  // Expected pixel: value and whether zero is also accepted
  function automatic void ref_pixel(input fst_plan_frame_t f, input int side, input int x,
                                    input int y, input int frame_idx, output logic [29:0] value,
                                    output bit zero_ok);
    logic [31:0] base;
    int stride;
    logic [31:0] addr;
    logic [31:0] line;
    base = side ? f.b_base : f.a_base;
    stride = side ? int'(f.b_stride) : int'(f.a_stride);
    addr = base + 32'(y * stride + 4 * x);
    line = addr & ~32'd63;
    value = mem_word(addr) & 30'h3FFF_FFFF;
    zero_ok = 1'b0;
    if (err_kind.exists(line)) begin
      if (err_kind[line] == 1) value = '0;
      else if (err_frame.exists(line) && err_frame[line] == frame_idx) zero_ok = 1'b1;
    end
  endfunction

  // ------------------------------------------------------------------
  // Memory model: 160-cycle latency, beats of different IDs interleaved
  // ------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    longint due;
    logic [1:0] err;
  } read_t;

  read_t pend[4][$];
  int beat_no[4];
  int reads_total = 0;
  int reads_frame[int];
  int in_flight = 0;
  int max_in_flight = 0;

  function automatic bit read_legal(logic [31:0] addr);
    fst_plan_frame_t f;
    if (!frames.exists(tc_frame)) return 0;
    f = frames[tc_frame];
    for (int side = 0; side < 2; side++) begin
      longint base;
      longint stride;
      longint offset;
      base   = side ? f.b_base : f.a_base;
      stride = side ? f.b_stride : f.a_stride;
      offset = longint'(addr) - base;
      if (side == 1 && f.lone) continue;
      if (offset >= 0 && offset / stride < f.height && offset % stride + 64 <= 4 * f.width)
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_resp_valid <= 1'b0;
      for (int id = 0; id < 4; id++) begin
        pend[id].delete();
        beat_no[id] = 0;
      end
      in_flight = 0;
    end else begin
      int eligible[$];
      eligible.delete();
      // Requests
      if (rd_req_valid && rd_req_ready) begin
        read_t rd;
        logic [31:0] line;
        if (rd_req.id > 3) fail($sformatf("tile read on ID %0d", rd_req.id));
        if (rd_req.addr[5:0] != 0) fail("unaligned tile read");
        if (!read_legal(rd_req.addr))
          fail($sformatf("read outside the frame rows %h", rd_req.addr));
        line = rd_req.addr;
        rd.addr = rd_req.addr;
        rd.due = cycle + LATENCY;
        rd.err = 2'b00;
        if (err_kind.exists(line)) begin
          if (err_kind[line] == 1) begin
            rd.err = 2'(err_beats[line]);
          end else if (!err_frame.exists(line)) begin
            rd.err = 2'(err_beats[line]);
            err_frame[line] = tc_frame;
          end
        end
        pend[rd_req.id[1:0]].push_back(rd);
        reads_total++;
        if (!reads_frame.exists(tc_frame)) reads_frame[tc_frame] = 0;
        reads_frame[tc_frame]++;
        in_flight++;
        if (in_flight > max_in_flight) max_in_flight = in_flight;
        if (pend[rd_req.id[1:0]].size() > 16) fail("more than 16 reads on one ID");
      end
      rd_req_ready  <= ($urandom_range(99) >= mem_stall_pct);

      // Responses
      rd_resp_valid <= 1'b0;
      for (int id = 0; id < 4; id++) begin
        if (pend[id].size() != 0 && pend[id][0].due <= cycle) eligible.push_back(id);
      end
      if (eligible.size() != 0 && $urandom_range(99) >= resp_gap_pct) begin
        int id;
        read_t rd;
        fst_rd_resp_t resp;
        id = eligible[$urandom_range(eligible.size()-1)];
        rd = pend[id][0];
        resp.id = AXI_ID_W'(id);
        for (int j = 0; j < 8; j++) begin
          resp.data[32*j+:32] = mem_word(rd.addr + 32'(32 * beat_no[id] + 4 * j));
        end
        resp.last = beat_no[id] == 1;
        resp.err  = rd.err[beat_no[id]];
        if (resp.err) error_beats++;
        rd_resp_valid <= 1'b1;
        rd_resp <= resp;
        if (beat_no[id] == 1) begin
          void'(pend[id].pop_front());
          beat_no[id] = 0;
          in_flight--;
        end else begin
          beat_no[id] = 1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Record and context drivers
  // ------------------------------------------------------------------
  fst_plan_rec_t rec_q[$];
  fst_ofr_ctx_t  ctx_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_rec_valid <= 1'b0;
      ofr_valid <= 1'b0;
    end else begin
      if (tb_rec_valid && rec_ready && !use_plan) void'(rec_q.pop_front());
      if (!(tb_rec_valid && !rec_ready && !use_plan)) begin
        tb_rec_valid <= 1'b0;
        if (rec_q.size() != 0 && $urandom_range(99) >= rec_gap_pct) begin
          tb_rec_valid <= 1'b1;
          tb_rec <= rec_q[0];
        end
      end
      if (ofr_valid && ofr_ready) void'(ctx_q.pop_front());
      if (!(ofr_valid && !ofr_ready)) begin
        ofr_valid <= 1'b0;
        if (ctx_q.size() != 0) begin
          ofr_valid <= 1'b1;
          ofr_ctx   <= ctx_q[0];
        end
      end
    end
  end

  // Frames as the cache sees them
  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready && rec.sof) begin
      tc_frame = tc_frame + 1;
      frames[tc_frame] = rec.frame;
    end
  end

  // ------------------------------------------------------------------
  // Expected beats
  // ------------------------------------------------------------------
  typedef struct {
    fst_plan_rec_t rec;
    int beat;
    int half;
    int frame_idx;
  } expect_t;

  expect_t exp_q[$];
  int frames_planned = 0;

  task automatic expect_record(fst_plan_rec_t r, int frame_idx);
    for (int b = 0; b < 4; b++) begin
      bit h_zone;
      h_zone = (b == 0 && r.left_en) || (b == 3 && r.right_en);
      exp_q.push_back('{rec: r, beat: b, half: 0, frame_idx: frame_idx});
      if (h_zone && r.vert_en)
        exp_q.push_back('{rec: r, beat: b, half: 1, frame_idx: frame_idx});
    end
  endtask

  // Taps clamped at the left, right, top and bottom edge
  int off_edge[4] = '{0, 0, 0, 0};
  // Parts with a neighbour lane and co-located pixels outside the own taps on both sides
  int full_lane_parts = 0;
  int error_beats = 0;

  function automatic void check_lane(string name, fst_side_taps_t taps, fst_plan_frame_t f,
                                     int side, int px, int y, fst_disp_t dx, fst_disp_t dy,
                                     int frame_idx);
    int xs;
    int ys;
    int x0;
    int y0;
    int fx;
    int fy;
    xs = 16 * px + int'(dx);
    ys = 16 * y + int'(dy);
    x0 = xs >>> 4;
    y0 = ys >>> 4;
    fx = xs & 15;
    fy = ys & 15;
    if (x0 < 0) off_edge[0]++;
    if (x0 + 4 > int'(f.width) - 1) off_edge[1]++;
    if (y0 < 0) off_edge[2]++;
    if (y0 + 1 > int'(f.height) - 1) off_edge[3]++;
    if (taps.frac_x != 4'(fx) || taps.frac_y != 4'(fy))
      fail($sformatf("%s fractions %0d,%0d expected %0d,%0d", name, taps.frac_x, taps.frac_y, fx, fy
           ));
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 5; c++) begin
        logic [29:0] value;
        bit zero_ok;
        if (r == 1 && fy == 0) continue;
        if (c == 4 && fx == 0) continue;
        ref_pixel(f, side, clampi(x0 + c, 0, int'(f.width) - 1), clampi(
                  y0 + r, 0, int'(f.height) - 1), frame_idx, value, zero_ok);
        checked++;
        if (taps.pix[r][c] != value && !(zero_ok && taps.pix[r][c] == '0))
          fail($sformatf(
               "%s tap[%0d][%0d] at x %0d y %0d d %0d,%0d: %h expected %h",
               name,
               r,
               c,
               px,
               y,
               dx,
               dy,
               taps.pix[r][c],
               value
               ));
      end
    end
  endfunction

  function automatic void check_beat(fst_tap_beat_t got, expect_t e);
    fst_plan_rec_t r;
    fst_plan_frame_t f;
    int px;
    bit h_zone;
    bit corner;
    bit use_h;
    bit nbr_en;
    fst_vec_t nbr;
    logic [3:0][3:0] weight;
    r = e.rec;
    f = frames[e.frame_idx];
    px = int'(r.x) + 4 * e.beat;
    h_zone = (e.beat == 0 && r.left_en) || (e.beat == 3 && r.right_en);
    corner = h_zone && r.vert_en;
    use_h = h_zone && !(corner && e.half == 1);
    nbr_en = h_zone || r.vert_en;
    nbr = use_h ? (e.beat == 0 ? r.left : r.right) : r.vert;
    weight = '0;
    if (use_h) begin
      weight[e.beat==0?0 : 3] = 4'd3;
      weight[e.beat==0?1 : 2] = 4'd1;
    end else if (r.vert_en) begin
      for (int k = 0; k < 4; k++) weight[k] = r.vert_weight;
    end
    if (got.sof != (r.sof && e.beat == 0) || got.eol != (r.eol && e.beat == 3) ||
        got.eof != (r.eof && e.beat == 3))
      fail($sformatf("flags sof/eol/eof %b%b%b at x %0d y %0d", got.sof, got.eol, got.eof, px, r.y
           ));
    if (got.lone != f.lone) fail("lone flag");
    if (got.corner_first != (corner && e.half == 0) || got.corner_second != (corner && e.half == 1))
      fail("corner flags");
    if (got.nbr_weight != weight)
      fail($sformatf("neighbour weights %h expected %h", got.nbr_weight, weight));
    if (got.temporal_weight != f.temporal_weight) fail("temporal weight");
    if (got.own.mode != r.mode || got.own.side != r.side) fail("own mode or side");
    if (nbr_en && r.colo_en && !f.lone && !(r.own.ax >= 0 && r.own.ax < 16 && r.own.ay >= 0 &&
        r.own.ay < 16) && !(r.own.bx >= 0 && r.own.bx < 16 && r.own.by >= 0 && r.own.by < 16))
      full_lane_parts++;
    for (int side = 0; side < 2; side++) begin
      fst_disp_t own_x;
      fst_disp_t own_y;
      bit colo_defined;
      if (side == 1 && f.lone) continue;
      own_x = side ? r.own.bx : r.own.ax;
      own_y = side ? r.own.by : r.own.ay;
      check_lane(side ? "own B" : "own A", side ? got.own.b : got.own.a, f, side, px, int'(r.y),
                 own_x, own_y, e.frame_idx);
      if (nbr_en) begin
        if (got.nbr.mode != r.mode || got.nbr.side != r.side) fail("neighbour mode or side");
        check_lane(side ? "nbr B" : "nbr A", side ? got.nbr.b : got.nbr.a, f, side, px, int'(r.y),
                   side ? nbr.bx : nbr.ax, side ? nbr.by : nbr.ay, e.frame_idx);
      end
      colo_defined = r.colo_en || f.lone || (own_x >= 0 && own_x < 16 && own_y >= 0 && own_y < 16);
      if (colo_defined) begin
        for (int k = 0; k < 4; k++) begin
          logic [29:0] value;
          bit zero_ok;
          logic [29:0] colo;
          ref_pixel(f, side, px + k, int'(r.y), e.frame_idx, value, zero_ok);
          colo = side ? got.colo_b[k] : got.colo_a[k];
          checked++;
          if (colo != value && !(zero_ok && colo == '0))
            fail($sformatf(
                 "colo side %0d pixel %0d at x %0d y %0d: %h expected %h",
                 side,
                 k,
                 px,
                 r.y,
                 colo,
                 value
                 ));
        end
      end
    end
  endfunction

  // A cache that makes no progress for this long is reported as stuck
  longint idle_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || (tap_valid && tap_ready) || exp_q.size() == 0) begin
      idle_cycles = 0;
    end else if (tap_ready || !tap_valid) begin
      idle_cycles++;
      if (idle_cycles == 200_000) begin
        fail($sformatf(
             "no tap beat for %0d cycles, %0d beats expected, %0d reads in flight, %0d open parts, %0d misses",
             idle_cycles,
             exp_q.size(),
             in_flight,
             u_tc.open_r,
             u_tc.misses_r
             ));
        $display("TEST %s FAILED with %0d errors", test_name, errors);
        $finish;
      end
    end
  end

  // Tap sink
  int beats = 0;
  int done_pulses = 0;
  bit eof_accepted = 0;
  longint first_beat_cycle = -1;
  longint last_beat_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_ready <= 1'b0;
      eof_accepted = 0;
    end else begin
      if (ofr_done != eof_accepted) fail("o_ofr_done not one cycle after the eof beat");
      if (ofr_done) done_pulses++;
      eof_accepted = 0;
      if (tap_valid && tap_ready) begin
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        beats++;
        if (exp_q.size() == 0) begin
          fail("unexpected tap beat");
        end else begin
          check_beat(tap, exp_q.pop_front());
        end
        eof_accepted = tap.eof && !tap.corner_first;
      end
      // A long stall holds the output for more than a line of the widest test frame
      if (stall_left != 0) begin
        stall_left--;
        tap_ready <= 1'b0;
      end else if (long_stalls && $urandom_range(1999) == 0) begin
        stall_left = 300 + $urandom_range(300);
        long_stall_count++;
        tap_ready <= 1'b0;
      end else begin
        tap_ready <= ($urandom_range(99) >= tap_stall_pct);
      end
    end
  end

  // ------------------------------------------------------------------
  // Coverage of the stress cases
  // ------------------------------------------------------------------
  int way_waits = 0;
  int miss_full_cycles = 0;
  int bad_drops = 0;
  longint pending_cycles = 0;
  longint pending_reads = 0;
  int max_wait_level = 0;

  // Reads in flight, averaged over the cycles in which the cache has misses outstanding
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_tc.s1_valid_r && !(&u_tc.look_ok)) way_waits++;
      if (u_tc.misses_r == 5'(MAX_MISSES)) miss_full_cycles++;
      if (int'(u_tc.u_data.wait_level) > max_wait_level)
        max_wait_level = int'(u_tc.u_data.wait_level);
      if (u_tc.misses_r != 0) begin
        pending_cycles++;
        pending_reads += in_flight;
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------
  int next_frame_idx = 0;
  logic [31:0] region = 32'h1000_0000;

  function automatic fst_plan_frame_t random_frame(int width, int height, bit lone);
    fst_plan_frame_t f;
    f.width = SIZE_W'(width);
    f.height = SIZE_W'(height);
    f.a_stride = STRIDE_W'(width * 4 + 64 * $urandom_range(2));
    f.b_stride = STRIDE_W'(width * 4 + 64 * $urandom_range(2));
    f.a_base = region + 32'(64 * $urandom_range(255));
    region += 32'h0100_0000;
    f.b_base = region + 32'(64 * $urandom_range(255));
    region += 32'h0100_0000;
    f.lone = lone;
    f.temporal_weight = 9'($urandom_range(256));
    return f;
  endfunction

  function automatic fst_disp_t random_disp(int kind, int range16);
    int v;
    case (kind)
      0: v = 0;
      1: v = int'($urandom_range(80)) - 40;
      default: v = int'($urandom_range(2 * range16)) - range16;
    endcase
    return fst_disp_t'(clampi(v, -MAX_DISP, MAX_DISP));
  endfunction

  function automatic fst_vec_t random_vec(int range16);
    fst_vec_t v;
    int kind;
    kind = $urandom_range(9) < 3 ? 0 : ($urandom_range(1) ? 1 : 2);
    v.ax = random_disp(kind, range16);
    v.ay = random_disp(kind, range16);
    v.bx = random_disp(kind, range16);
    v.by = random_disp(kind, range16);
    return v;
  endfunction

  // Records of a frame sent straight to the cache
  task automatic send_frame(fst_plan_frame_t f, int range16, int zone_pct);
    int idx;
    idx = next_frame_idx++;
    for (int y = 0; y < int'(f.height); y++) begin
      for (int x = 0; x < int'(f.width); x += 16) begin
        fst_plan_rec_t r;
        r = '0;
        r.frame = f;
        r.sof = (x == 0 && y == 0);
        r.eol = (x == int'(f.width) - 16);
        r.eof = r.eol && (y == int'(f.height) - 1);
        r.x = SIZE_W'(x);
        r.y = SIZE_W'(y);
        if (!f.lone) begin
          r.own = random_vec(range16);
          r.mode = fst_mode_e'(1 + $urandom_range(4));
          r.side = fst_side_e'($urandom_range(2));
          r.colo_en = $urandom_range(1);
          r.left_en = $urandom_range(99) < zone_pct;
          r.left = random_vec(range16);
          r.right_en = $urandom_range(99) < zone_pct;
          r.right = random_vec(range16);
          r.vert_en = $urandom_range(99) < zone_pct;
          r.vert_weight = $urandom_range(1) ? 4'd3 : 4'd1;
          r.vert = random_vec(range16);
        end else begin
          r.mode = MODE_MCA;
        end
        rec_q.push_back(r);
        expect_record(r, idx);
      end
    end
  endtask

  // Records of a block vector field as the planner builds them: neighbour zones wherever
  // the neighbour block's vector differs, corner beats in the two rows at each block row edge.
  // A band of lines can be sent several times over, so that its tiles stay in the cache.
  task automatic send_field(fst_plan_frame_t f, int range_x16, int range_y16, int first_line,
                            int lines, int passes);
    int idx;
    int blocks_x;
    int blocks_y;
    fst_vec_t field[][];
    idx = next_frame_idx++;
    blocks_x = int'(f.width) / 16;
    blocks_y = (int'(f.height) + 15) / 16;
    field = new[blocks_y];
    for (int by = 0; by < blocks_y; by++) begin
      field[by] = new[blocks_x];
      for (int bx = 0; bx < blocks_x; bx++) begin
        field[by][bx].ax = fst_disp_t'(int'($urandom_range(2 * range_x16)) - range_x16);
        field[by][bx].ay = fst_disp_t'(int'($urandom_range(2 * range_y16)) - range_y16);
        field[by][bx].bx = fst_disp_t'(int'($urandom_range(2 * range_x16)) - range_x16);
        field[by][bx].by = fst_disp_t'(int'($urandom_range(2 * range_y16)) - range_y16);
      end
    end
    for (int pass = 0; pass < passes; pass++) begin
      for (int line = 0; line < lines; line++) begin
        int y;
        int by;
        int row;
        y   = first_line + line;
        by  = y / 16;
        row = y % 16;
        for (int bx = 0; bx < blocks_x; bx++) begin
          fst_plan_rec_t r;
          r = '0;
          r.frame = f;
          r.sof = pass == 0 && line == 0 && bx == 0;
          r.eol = bx == blocks_x - 1;
          r.eof = r.eol && pass == passes - 1 && line == lines - 1;
          r.x = SIZE_W'(16 * bx);
          r.y = SIZE_W'(y);
          r.own = field[by][bx];
          r.mode = fst_mode_e'(1 + $urandom_range(4));
          r.side = SIDE_BOTH;
          r.colo_en = $urandom_range(1);
          if (bx > 0 && field[by][bx-1] != r.own) begin
            r.left_en = 1'b1;
            r.left = field[by][bx-1];
          end
          if (bx < blocks_x - 1 && field[by][bx+1] != r.own) begin
            r.right_en = 1'b1;
            r.right = field[by][bx+1];
          end
          if (row < 2 && by > 0 && field[by-1][bx] != r.own) begin
            r.vert_en = 1'b1;
            r.vert = field[by-1][bx];
          end
          if (row >= 14 && by < blocks_y - 1 && field[by+1][bx] != r.own) begin
            r.vert_en = 1'b1;
            r.vert = field[by+1][bx];
          end
          r.vert_weight = (row == 0 || row == 15) ? 4'd3 : 4'd1;
          rec_q.push_back(r);
          expect_record(r, idx);
        end
      end
    end
  endtask

  // Output frame contexts sent to the planner; the expected records are derived here
  task automatic send_ctx(int width, int height, int policy, bit lone, int phase);
    fst_ofr_ctx_t c;
    fst_plan_frame_t f;
    fst_plan_frame_t pf;
    int idx;
    bit repeat_b;
    f = random_frame(width, height, lone);
    c = '0;
    c.number = 32'(next_frame_idx);
    c.a_base = f.a_base;
    c.a_stride = f.a_stride;
    c.b_base = lone ? f.a_base : f.b_base;
    c.b_stride = lone ? f.a_stride : f.b_stride;
    c.width = SIZE_W'(width);
    c.height = SIZE_W'(height);
    c.phase = lone ? '0 : PHASE_W'(phase);
    c.flags[OFLAG_LONE] = lone;
    c.flags[OFLAG_NO_FIELD] = 1'b1;
    c.ocfg.mode = fst_mode_e'(policy);
    ctx_q.push_back(c);
    repeat_b = !lone && policy == 7 && phase >= 32768;
    pf.a_base = repeat_b ? c.b_base : c.a_base;
    pf.a_stride = repeat_b ? c.b_stride : c.a_stride;
    pf.b_base = c.b_base;
    pf.b_stride = c.b_stride;
    pf.width = c.width;
    pf.height = c.height;
    pf.lone = lone || policy == 7;
    pf.temporal_weight = 9'((int'(c.phase) + 128) / 256);
    idx = next_frame_idx++;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x += 16) begin
        fst_plan_rec_t r;
        r = '0;
        r.frame = pf;
        r.sof = (x == 0 && y == 0);
        r.eol = (x == width - 16);
        r.eof = r.eol && (y == height - 1);
        r.x = SIZE_W'(x);
        r.y = SIZE_W'(y);
        r.mode = MODE_MCA;
        r.side = SIDE_BOTH;
        expect_record(r, idx);
      end
    end
  endtask

  // Error lines inside the frame's rows
  task automatic add_errors(fst_plan_frame_t f, int count, int kind);
    for (int k = 0; k < count; k++) begin
      int side;
      int y;
      int part;
      logic [31:0] line;
      side = f.lone ? 0 : $urandom_range(1);
      y = $urandom_range(int'(f.height) - 1);
      part = $urandom_range(int'(f.width) / 16 - 1);
      line = (side ? f.b_base : f.a_base) + 32'(y * int'(side ? f.b_stride : f.a_stride) + 64 * part);
      err_kind[line] = kind;
      err_beats[line] = 1 + $urandom_range(2);
    end
  endtask

  task automatic wait_idle(longint limit);
    longint start;
    start = cycle;
    while ((exp_q.size() != 0 || rec_q.size() != 0 || ctx_q.size() != 0 || busy || in_flight != 0)
           && cycle - start < limit) begin
      @(posedge clk);
    end
    if (exp_q.size() != 0 || in_flight != 0) begin
      fail($sformatf(
           "timeout with %0d beats expected and %0d reads in flight", exp_q.size(), in_flight));
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check_traffic(int frame_idx, int width, int height, bit lone);
    int expected;
    expected = (lone ? 1 : 2) * height * width / 16;
    if (!reads_frame.exists(frame_idx)) reads_frame[frame_idx] = 0;
    if (reads_frame[frame_idx] != expected)
      fail($sformatf(
           "frame %0d read %0d lines, expected %0d", frame_idx, reads_frame[frame_idx], expected));
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  task automatic test_zero();
    int sizes[4][2] = '{'{64, 64}, '{80, 64}, '{208, 68}, '{96, 64}};
    int policies[6] = '{0, 1, 6, 7, 7, 3};
    int first;
    use_plan = 1;
    mem_stall_pct = 20;
    resp_gap_pct = 10;
    tap_stall_pct = 25;
    long_stalls = 1;
    first = next_frame_idx;
    for (int k = 0; k < 8; k++) begin
      int w;
      int h;
      int policy;
      bit lone;
      int phase;
      w = sizes[k%4][0];
      h = sizes[k%4][1];
      if (w > MAX_WIDTH) w = MAX_WIDTH;
      policy = policies[k%6];
      lone   = (k == 2);
      phase  = (k == 4) ? 40000 : (k == 3) ? 1000 : $urandom_range(65535);
      send_ctx(w, h, policy, lone, phase);
    end
    wait_idle(4_000_000);
    for (int k = 0; k < 8; k++) begin
      check_traffic(first + k, frames[first+k].width, frames[first+k].height, frames[first+k].lone);
    end
    if (done_pulses != 8) fail($sformatf("%0d frame done pulses, expected 8", done_pulses));
    if (long_stall_count == 0) fail("no long output stall");
  endtask

  task automatic test_perf();
    longint start;
    real rate_pair;
    real rate_lone;
    int w;
    use_plan = 1;
    mem_stall_pct = 0;
    resp_gap_pct = 0;
    tap_stall_pct = 0;
    w = (MAX_WIDTH < 640) ? MAX_WIDTH : 640;
    send_ctx(w, 64, 1, 0, 30000);
    first_beat_cycle = -1;
    pending_cycles = 0;
    pending_reads = 0;
    wait_idle(4_000_000);
    rate_pair = real'(w * 64 / 4) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("perf: zero vectors, %0.1f reads in flight while misses pend",
             real'(pending_reads) / real'(pending_cycles));
    send_ctx(w, 64, 1, 1, 0);
    first_beat_cycle = -1;
    wait_idle(4_000_000);
    rate_lone = real'(w * 64 / 4) / real'(last_beat_cycle - first_beat_cycle + 1);
    check_traffic(0, w, 64, 0);
    check_traffic(1, w, 64, 1);
    $display("perf: pair %0.3f beats/cycle, lone %0.3f beats/cycle, max reads in flight %0d",
             rate_pair, rate_lone, max_in_flight);
    $display("perf: cycles with 16 misses in flight %0d", miss_full_cycles);
    $display("perf: largest wait FIFO level %0d", max_wait_level);
    if (rate_pair < 0.68) fail("pair frame below 0.68 beats per cycle");
    if (rate_lone < 0.95) fail("lone frame below 0.95 beats per cycle");
    if (max_in_flight < 55) fail("fewer than 55 reads in flight");
    if (miss_full_cycles == 0) fail("16 misses never in flight");
    perf_field(w);
  endtask

  // Random block vectors. A whole frame is bound by the reads, so the tap rate is measured on
  // a band of lines sent eight times over, where every beat after the first pass hits.
  task automatic perf_field(int w);
    fst_plan_frame_t f;
    longint start;
    int beats_before;
    int reads_before;
    real cycles_per_beat;
    real band_cycles_per_beat;
    real reads_per_cycle;
    real avg_in_flight;
    int band_parts;
    int full_parts;
    use_plan = 0;
    f = random_frame(w, 64, 0);
    beats_before = beats;
    reads_before = reads_total;
    pending_cycles = 0;
    pending_reads = 0;
    first_beat_cycle = -1;
    start = cycle;
    send_field(f, 48 * 16, 24 * 16, 0, 64, 1);
    wait_idle(4_000_000);
    cycles_per_beat = real'(last_beat_cycle - first_beat_cycle + 1) / real'(beats - beats_before);
    reads_per_cycle = real'(reads_total - reads_before) / real'(last_beat_cycle - start + 1);
    avg_in_flight   = real'(pending_reads) / real'(pending_cycles);
    $display(
        "perf: field frame %0d parts, %0.3f cycles per part, %0.1f bytes read per cycle, %0.1f reads in flight while misses pend",
        beats - beats_before, cycles_per_beat, 64.0 * reads_per_cycle, avg_in_flight);
    if (avg_in_flight < 48.0) fail("fewer than 48 reads in flight on average while misses pend");

    f = random_frame(w, 64, 0);
    beats_before = beats;
    send_field(f, 4 * 16, 2 * 16, 24, 16, 8);
    band_parts = exp_q.size();
    // The first pass fills the cache, so the rate is taken over the last seven
    while (beats - beats_before < band_parts / 8) @(posedge clk);
    beats_before = beats;
    full_parts = full_lane_parts;
    first_beat_cycle = cycle;
    wait_idle(4_000_000);
    band_cycles_per_beat = real'(last_beat_cycle - first_beat_cycle + 1) /
        real'(beats - beats_before);
    full_parts = full_lane_parts - full_parts;
    $display(
        "perf: hitting band %0d parts, %0d with both lanes and co-located pixels, %0.3f cycles per part",
        beats - beats_before, full_parts, band_cycles_per_beat);
    if (full_parts * 5 < beats - beats_before)
      fail("fewer than a fifth of the band's parts read both lanes and co-located pixels");
    // A part whose own and neighbour windows are both new needs two lookups on one row parity
    if (band_cycles_per_beat > 1.15) fail("hitting band above 1.15 cycles per part");
  endtask

  task automatic test_vec(int frames_count, int range16, int zone_pct);
    use_plan = 0;
    mem_stall_pct = 20;
    resp_gap_pct = 10;
    tap_stall_pct = 20;
    rec_gap_pct = 5;
    for (int k = 0; k < frames_count; k++) begin
      fst_plan_frame_t f;
      int w;
      w = 16 * (4 + $urandom_range(4));
      if (w > MAX_WIDTH) w = MAX_WIDTH;
      f = random_frame(w, 4 * (16 + $urandom_range(2)), k == 1);
      send_frame(f, range16, zone_pct);
    end
    wait_idle(20_000_000);
    if (done_pulses != frames_count)
      fail($sformatf("%0d frame done pulses, expected %0d", done_pulses, frames_count));
  endtask

  task automatic test_err();
    fst_plan_frame_t f;
    long_stalls = 1;
    use_plan = 0;
    mem_stall_pct = 20;
    resp_gap_pct = 10;
    tap_stall_pct = 20;
    rec_gap_pct = 5;
    // Zero vectors with failing lines, then the same buffers again
    for (int k = 0; k < 3; k++) begin
      f = random_frame(80, 64, 0);
      add_errors(f, 6, 1);
      add_errors(f, 6, 2);
      send_frame(f, 0, 0);
      // The same buffers once more: persistent lines fail again, one-time lines now pass
      send_frame(f, 0, 0);
    end
    // Displaced vectors over failing lines
    for (int k = 0; k < 2; k++) begin
      f = random_frame(64, 64, 0);
      add_errors(f, 8, 1);
      add_errors(f, 8, 2);
      send_frame(f, 1200, 30);
      send_frame(f, 1200, 30);
    end
    wait_idle(20_000_000);
    if (done_pulses != 10) fail($sformatf("%0d frame done pulses, expected 10", done_pulses));
  endtask

  task automatic test_reset();
    use_plan = 1;
    mem_stall_pct = 10;
    resp_gap_pct = 10;
    tap_stall_pct = 10;
    send_ctx(208, 64, 1, 0, 20000);
    while (beats < 700) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    // Everything in flight at the reset is dropped, memory included
    exp_q.delete();
    ctx_q.delete();
    rec_q.delete();
    frames.delete();
    reads_frame.delete();
    tc_frame = -1;
    next_frame_idx = 0;
    done_pulses = 0;
    repeat (2) @(posedge clk);
    // The next context is waiting when the reset ends
    send_ctx(208, 64, 0, 0, 50000);
    send_ctx(64, 64, 7, 0, 50000);
    rst_n <= 1'b1;
    wait_idle(4_000_000);
    check_traffic(0, 208, 64, 0);
    check_traffic(1, 64, 64, 1);
    if (done_pulses != 2) fail($sformatf("%0d frame done pulses, expected 2", done_pulses));
  endtask

  initial begin
    rst_n = 1'b0;
    use_plan = 0;
    gate_en = 1'($urandom_range(1));
    test_mode = 1'($urandom_range(3) == 0);
    mem_stall_pct = 0;
    resp_gap_pct = 0;
    tap_stall_pct = 0;
    rec_gap_pct = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "zero";
    reset_dut();
    case (test_name)
      "zero":  test_zero();
      "perf":  test_perf();
      "vec":   test_vec(4, 3200, 30);
      "pin":   test_vec(3, 1600, 60);
      "err":   test_err();
      "reset": test_reset();
      default: fail({"unknown test ", test_name});
    endcase
    $display("%0d long output stalls", long_stall_count);
    $display(
        "gate_en %0d test_mode %0d, lanes off the left, right, top, bottom edge %0d %0d %0d %0d, %0d failed beats",
        gate_en, test_mode, off_edge[0], off_edge[1], off_edge[2], off_edge[3], error_beats);
    $display("%s: %0d beats, %0d pixels checked, %0d reads, %0d way waits, max reads in flight %0d",
             test_name, beats, checked, reads_total, way_waits, max_in_flight);
    if (checked == 0) fail("nothing was checked");
    if (test_name inside {"vec", "pin"} && (off_edge[0] == 0 || off_edge[1] == 0 ||
        off_edge[2] == 0 || off_edge[3] == 0))
      fail("vectors did not point off every edge");
    if (test_name == "err" && error_beats == 0) fail("no read failed");
    if (test_name == "pin" && way_waits == 0) fail("no lookup waited for a pinned set");
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #400_000_000;
    fail("global timeout");
    $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

endmodule
