// Unit testbench of fst_interp followed by fst_out
module tb_interp;
  import fst_pkg::*;

  parameter bit CMF_EN = 1'b1;
  parameter int unsigned OUT_DEPTH = 12;
  parameter int unsigned FIFO_DEPTH = 32;
  parameter int unsigned NUM_FRAMES = 1500;

  import "DPI-C" function int fst_ref_bilinear(
    int p00,
    int p10,
    int p01,
    int p11,
    int fx,
    int fy
  );
  import "DPI-C" function int fst_ref_lane(
    int mode,
    int side,
    int a,
    int b,
    int a0,
    int b0,
    int w,
    int cmf_en
  );
  import "DPI-C" function int fst_ref_blend(
    int own,
    int h,
    int nh,
    int v,
    int nv
  );

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic test_mode;
  logic gate_en;

  always #1 clk = ~clk;

  // DUT
  logic tap_valid;
  logic tap_ready;
  fst_tap_beat_t tap;
  logic beat_valid;
  logic beat_ready;
  fst_out_beat_t beat;
  logic dp_en;
  logic vid_tvalid;
  logic vid_tready;
  logic [AXIS_DATA_W-1:0] vid_tdata;
  logic vid_tuser;
  logic vid_tlast;
  logic below_half;

  fst_interp #(
      .CMF_EN   (CMF_EN),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_interp (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_test_mode (test_mode),
      .i_gate_en   (gate_en),
      .i_tap_valid (tap_valid),
      .o_tap_ready (tap_ready),
      .i_tap       (tap),
      .o_beat_valid(beat_valid),
      .i_beat_ready(beat_ready),
      .o_beat      (beat),
      .o_dp_en     (dp_en)
  );

  fst_out #(
      .DEPTH(FIFO_DEPTH)
  ) u_out (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat      (beat),
      .o_vid_tvalid(vid_tvalid),
      .i_vid_tready(vid_tready),
      .o_vid_tdata (vid_tdata),
      .o_vid_tuser (vid_tuser),
      .o_vid_tlast (vid_tlast),
      .o_below_half(below_half)
  );

  // Stimulus
  typedef enum int {
    STYLE_RANDOM,
    STYLE_NEAR,
    STYLE_EXTREME,
    STYLE_ZERO,
    STYLE_MAX
  } style_e;

  class tap_source;
    bit extreme;
    int lone_pct;
    int corner_pct;

    function new();
      extreme = 1'b0;
      lone_pct = 20;
      corner_pct = 15;
    endfunction

    function automatic logic [CHAN_W-1:0] chan(style_e style, logic [CHAN_W-1:0] base);
      int value;
      case (style)
        STYLE_RANDOM: return CHAN_W'($urandom_range(1023, 0));
        STYLE_NEAR: begin
          value = int'(base) + $urandom_range(40, 0) - 20;
          if (value < 0) value = 0;
          if (value > 1023) value = 1023;
          return CHAN_W'(value);
        end
        STYLE_EXTREME: return ($urandom_range(1, 0) != 0) ? CHAN_W'(1023) : CHAN_W'(0);
        STYLE_ZERO: return '0;
        default: return CHAN_W'(1023);
      endcase
    endfunction

    function automatic fst_pix_t pixel(style_e style, fst_pix_t base);
      fst_pix_t p;
      for (int c = 0; c < 3; c++) begin
        p[CHAN_W*c+:CHAN_W] = chan(style, base[CHAN_W*c+:CHAN_W]);
      end
      return p;
    endfunction

    function automatic logic [3:0] frac();
      if (extreme) begin
        return ($urandom_range(1, 0) != 0) ? 4'd15 : 4'd0;
      end
      case ($urandom_range(
          5, 0
      ))
        0: return 4'd0;
        1: return 4'd15;
        default: return 4'($urandom_range(15, 0));
      endcase
    endfunction

    function automatic fst_side_taps_t side_taps(style_e style, fst_pix_t base);
      fst_side_taps_t s;
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < TAP_COLS; c++) begin
          s.pix[r][c] = pixel(style, base);
        end
      end
      s.frac_x = frac();
      s.frac_y = frac();
      return s;
    endfunction

    function automatic fst_lane_taps_t lane(style_e style, fst_pix_t base);
      fst_lane_taps_t l;
      l.a = side_taps(style, base);
      l.b = side_taps(style, base);
      l.mode = fst_mode_e'($urandom_range(5, 1));
      case ($urandom_range(
          5, 0
      ))
        0: l.side = SIDE_A;
        1: l.side = SIDE_B;
        default: l.side = SIDE_BOTH;
      endcase
      return l;
    endfunction

    function automatic style_e pick_style();
      if (extreme) begin
        case ($urandom_range(
            2, 0
        ))
          0: return STYLE_ZERO;
          1: return STYLE_MAX;
          default: return STYLE_EXTREME;
        endcase
      end
      case ($urandom_range(
          9, 0
      ))
        0, 1, 2: return STYLE_RANDOM;
        3: return STYLE_EXTREME;
        default: return STYLE_NEAR;
      endcase
    endfunction

    function automatic logic [PIX_PER_BEAT-1:0][3:0] nbr_weights();
      logic [PIX_PER_BEAT-1:0][3:0] w;
      for (int k = 0; k < PIX_PER_BEAT; k++) begin
        case ($urandom_range(
            2, 0
        ))
          0: w[k] = 4'd0;
          1: w[k] = 4'd1;
          default: w[k] = 4'd3;
        endcase
      end
      return w;
    endfunction

    function automatic logic [8:0] temporal_weight();
      if (extreme) begin
        return ($urandom_range(1, 0) != 0) ? 9'd256 : 9'd0;
      end
      case ($urandom_range(
          7, 0
      ))
        0: return 9'd0;
        1: return 9'd256;
        2: return 9'd128;
        default: return 9'($urandom_range(256, 0));
      endcase
    endfunction

    // One output beat: one tap beat, or two for a corner
    function automatic void output_beat(ref fst_tap_beat_t q[$], input bit sof, input bit eol,
                                        input bit eof, input bit force_lone);
      fst_tap_beat_t t;
      style_e style;
      fst_pix_t base;
      int kind;

      style = pick_style();
      base = pixel(STYLE_RANDOM, '0);
      t.sof = sof;
      t.eol = eol;
      t.eof = eof;
      t.temporal_weight = temporal_weight();
      t.own = lane(style, base);
      t.nbr = lane(style, base);
      t.nbr_weight = nbr_weights();
      for (int k = 0; k < PIX_PER_BEAT; k++) begin
        t.colo_a[k] = pixel(style, base);
        t.colo_b[k] = pixel(style, base);
      end
      t.corner_first = 1'b0;
      t.corner_second = 1'b0;
      kind = $urandom_range(99, 0);
      t.lone = force_lone || (kind < lone_pct);
      if (!t.lone && kind < lone_pct + corner_pct) begin
        t.corner_first = 1'b1;
        q.push_back(t);
        t.corner_first = 1'b0;
        t.corner_second = 1'b1;
        t.nbr = lane(style, base);
        t.nbr_weight = nbr_weights();
      end
      q.push_back(t);
    endfunction

    function automatic void frame(ref fst_tap_beat_t q[$], input int width, input int height,
                                  input bit all_lone);
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          output_beat(q, x == 0 && y == 0, x == width - 1, x == width - 1 && y == height - 1,
                      all_lone);
        end
      end
    endfunction
  endclass

  // Expected beats from the accepted taps
  class scoreboard;
    fst_out_beat_t interp_q[$];
    fst_out_beat_t stream_q[$];
    fst_pix_t [PIX_PER_BEAT-1:0] park_value;
    logic [PIX_PER_BEAT-1:0][3:0] park_weight;
    int checked;
    int errors;
    int mode_seen[8];
    int side_seen[4];
    int lone_seen;
    int corner_seen;
    int zone_seen;

    function new();
      checked = 0;
      errors = 0;
      lone_seen = 0;
      corner_seen = 0;
      zone_seen = 0;
      foreach (mode_seen[m]) mode_seen[m] = 0;
      foreach (side_seen[n]) side_seen[n] = 0;
    endfunction

    // Bilinear value of pixel k, channel c of one side
    function automatic int bilinear_value(fst_side_taps_t s, int k, int c);
      int p[2][2];
      for (int r = 0; r < 2; r++) begin
        for (int dx = 0; dx < 2; dx++) begin
          p[r][dx] = int'(s.pix[r][k+dx][CHAN_W*c+:CHAN_W]);
        end
      end
      return fst_ref_bilinear(p[0][0], p[0][1], p[1][0], p[1][1], int'(s.frac_x), int'(s.frac_y));
    endfunction

    // The neighbour lane runs with the own block's mode and side
    function automatic int lane_value(fst_lane_taps_t l, fst_tap_beat_t t, int k, int c);
      int a;
      int b;
      int colo_a;
      int colo_b;
      a = bilinear_value(l.a, k, c);
      b = bilinear_value(l.b, k, c);
      colo_a = int'(t.colo_a[k][CHAN_W*c+:CHAN_W]);
      colo_b = int'(t.colo_b[k][CHAN_W*c+:CHAN_W]);
      return fst_ref_lane(
          int'(t.own.mode),
          int'(t.own.side),
          a,
          b,
          colo_a,
          colo_b,
          int'(t.temporal_weight),
          int'(CMF_EN)
      );
    endfunction

    function automatic void tally(fst_tap_beat_t t);
      if (t.lone) begin
        lone_seen++;
      end else begin
        side_seen[int'(t.own.side)]++;
        if (t.own.side == SIDE_BOTH) mode_seen[int'(t.own.mode)]++;
        if (t.corner_second) corner_seen++;
        if (t.nbr_weight != '0) zone_seen++;
      end
    endfunction

    // Every mode, side and beat kind must have been taken at least once
    function automatic void check_cover();
      bit missing;
      missing = lone_seen == 0 || corner_seen == 0 || zone_seen == 0;
      for (int m = int'(MODE_MCA); m <= int'(MODE_SOFT); m++) missing |= mode_seen[m] == 0;
      for (int n = 0; n < 3; n++) missing |= side_seen[n] == 0;
      $display(
          "cover: modes %0d %0d %0d %0d %0d, sides %0d %0d %0d, lone %0d, corner %0d, zone %0d",
          mode_seen[1], mode_seen[2], mode_seen[3], mode_seen[4], mode_seen[5], side_seen[0],
          side_seen[1], side_seen[2], lone_seen, corner_seen, zone_seen);
      if (missing) begin
        $display("ERROR: a mode, side or beat kind was never exercised");
        errors++;
      end
    endfunction

    function automatic void accept(fst_tap_beat_t t);
      fst_out_beat_t o;
      int own;
      int nbr;
      tally(t);
      o.sof = t.sof;
      o.eol = t.eol;
      o.eof = t.eof;
      if (t.lone) begin
        o.pix = t.colo_a;
      end else begin
        for (int k = 0; k < PIX_PER_BEAT; k++) begin
          for (int c = 0; c < 3; c++) begin
            own = lane_value(t.own, t, k, c);
            nbr = lane_value(t.nbr, t, k, c);
            if (t.corner_first) begin
              park_value[k][CHAN_W*c+:CHAN_W] = CHAN_W'(nbr);
              park_weight[k] = t.nbr_weight[k];
            end else if (t.corner_second) begin
              o.pix[k][CHAN_W*c+:CHAN_W] = CHAN_W'(fst_ref_blend(
                  own,
                  int'(park_value[k][CHAN_W*c+:CHAN_W]),
                  int'(park_weight[k]),
                  nbr,
                  int'(t.nbr_weight[k])
              ));
            end else begin
              o.pix[k][CHAN_W*c+:CHAN_W] =
                  CHAN_W'(fst_ref_blend(own, nbr, int'(t.nbr_weight[k]), 0, 0));
            end
          end
        end
      end
      if (!t.corner_first) begin
        interp_q.push_back(o);
        stream_q.push_back(o);
      end
    endfunction

    function automatic void check_interp(fst_out_beat_t got);
      fst_out_beat_t want;
      if (interp_q.size() == 0) begin
        $display("ERROR: unexpected interpolator beat %h", got);
        errors++;
        return;
      end
      want = interp_q.pop_front();
      checked++;
      if (got !== want) begin
        if (errors < 10) begin
          $display("ERROR: interpolator beat %0d\n  got  %h\n  want %h", checked, got, want);
        end
        errors++;
      end
    endfunction

    function automatic void check_stream(logic [AXIS_DATA_W-1:0] data, logic user, logic last);
      fst_out_beat_t want;
      logic [AXIS_DATA_W-1:0] want_data;
      if (stream_q.size() == 0) begin
        $display("ERROR: unexpected stream beat %h", data);
        errors++;
        return;
      end
      want = stream_q.pop_front();
      want_data = {8'h00, want.pix};
      checked++;
      if (data !== want_data || user !== want.sof || last !== want.eol) begin
        if (errors < 10) begin
          $display("ERROR: stream beat\n  got  %h user %b last %b\n  want %h user %b last %b",
                   data, user, last, want_data, want.sof, want.eol);
        end
        errors++;
      end
    endfunction

    function automatic void flush();
      interp_q.delete();
      stream_q.delete();
    endfunction
  endclass

  tap_source source;
  scoreboard board;
  fst_tap_beat_t tap_q[$];
  int valid_pct;
  int ready_pct;
  int stall_left;
  bit long_stalls;
  int dp_en_cycles;
  int cycle;
  bit full_rate;
  int first_accept;
  int first_beat;
  int first_stream;
  int full_rate_stalls;

  // Driver: payload held until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid <= 1'b0;
    end else if (!tap_valid || tap_ready) begin
      if (tap_q.size() > 0 && $urandom_range(99, 0) < valid_pct) begin
        tap <= tap_q.pop_front();
        tap_valid <= 1'b1;
      end else begin
        tap_valid <= 1'b0;
        tap <= 'x;
      end
    end
  end

  // Sink with random and line-long stalls
  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      vid_tready <= 1'b0;
    end else if (long_stalls && $urandom_range(999, 0) < 3) begin
      stall_left <= $urandom_range(300, 60);
      vid_tready <= 1'b0;
    end else begin
      vid_tready <= $urandom_range(99, 0) < ready_pct;
    end
  end

  // Monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (tap_valid && tap_ready) begin
        board.accept(tap);
        if (first_accept < 0 && !tap.corner_first) first_accept <= cycle;
      end
      if (beat_valid && first_beat < 0) first_beat <= cycle;
      if (vid_tvalid && first_stream < 0) first_stream <= cycle;
      if (beat_valid && beat_ready) begin
        board.check_interp(beat);
      end
      if (vid_tvalid && vid_tready) begin
        board.check_stream(vid_tdata, vid_tuser, vid_tlast);
      end
      if (!gate_en && !dp_en) begin
        $display("ERROR: datapath enable low with gating off");
        board.errors++;
      end
      if (dp_en) begin
        dp_en_cycles <= dp_en_cycles + 1;
      end
      if (full_rate && tap_valid && !tap_ready) begin
        full_rate_stalls <= full_rate_stalls + 1;
      end
    end
  end

  task automatic wait_idle(int limit);
    int n;
    n = 0;
    while ((tap_q.size() != 0 || tap_valid || board.stream_q.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      $display("ERROR: no progress, %0d taps and %0d beats left", tap_q.size(),
               board.stream_q.size());
      board.errors++;
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic random_frames(int count);
    for (int f = 0; f < count; f++) begin
      source.frame(tap_q, $urandom_range(6, 1), $urandom_range(4, 1), 1'b0);
    end
  endtask

  initial begin
    int dp_before;
    source = new();
    board = new();
    cycle = 0;
    dp_en_cycles = 0;
    full_rate = 1'b0;
    full_rate_stalls = 0;
    first_accept = -1;
    first_beat = -1;
    first_stream = -1;
    stall_left = 0;
    long_stalls = 1'b0;
    valid_pct = 100;
    ready_pct = 100;
    test_mode = 1'b0;
    gate_en = 1'b1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (tap_ready || beat_valid || vid_tvalid) begin
      $display("ERROR: handshake output high in reset");
      board.errors++;
    end
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Extremes at full rate, one beat per cycle with no stall
    full_rate = 1'b1;
    source.extreme = 1'b1;
    source.frame(tap_q, 4, 3, 1'b0);
    source.frame(tap_q, 8, 2, 1'b0);
    source.frame(tap_q, 60, 4, 1'b0);
    wait_idle(5000);
    source.extreme = 1'b0;
    full_rate = 1'b0;
    if (full_rate_stalls != 0) begin
      $display("ERROR: %0d stalls at full rate", full_rate_stalls);
      board.errors++;
    end

    // Random traffic with backpressure, gating toggled underneath
    valid_pct   = 70;
    ready_pct   = 60;
    long_stalls = 1'b1;
    random_frames(NUM_FRAMES);
    while (tap_q.size() != 0) begin
      @(posedge clk);
      if ($urandom_range(49, 0) == 0) gate_en <= !gate_en;
      if ($urandom_range(199, 0) == 0) test_mode <= !test_mode;
    end
    wait_idle(200000);
    gate_en   <= 1'b1;
    test_mode <= 1'b0;
    long_stalls = 1'b0;

    // Copy frames leave the datapath clock stopped
    valid_pct   = 100;
    ready_pct   = 100;
    repeat (20) @(posedge clk);
    dp_before = dp_en_cycles;
    source.frame(tap_q, 6, 4, 1'b1);
    source.frame(tap_q, 3, 2, 1'b1);
    wait_idle(5000);
    if (dp_en_cycles != dp_before) begin
      $display("ERROR: datapath enabled for %0d cycles on copy frames", dp_en_cycles - dp_before);
      board.errors++;
    end
    dp_before = dp_en_cycles;
    source.frame(tap_q, 4, 2, 1'b0);
    wait_idle(5000);
    if (dp_en_cycles == dp_before) begin
      $display("ERROR: datapath never enabled on interpolated frames");
      board.errors++;
    end

    // Reset in mid-traffic
    valid_pct = 90;
    ready_pct = 50;
    random_frames(6);
    repeat ($urandom_range(60, 10)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    tap_q.delete();
    repeat (3) @(posedge clk);
    if (tap_ready || beat_valid || vid_tvalid) begin
      $display("ERROR: handshake output high in reset");
      board.errors++;
    end
    board.flush();
    rst_n <= 1'b1;
    random_frames(8);
    wait_idle(100000);

    board.check_cover();
    $display("latency: tap to interpolator beat %0d cycles, to stream %0d cycles",
             first_beat - first_accept, first_stream - first_accept);
    if (board.checked == 0) begin
      $display("ERROR: nothing was checked");
      board.errors++;
    end
    $display("tb_interp CMF_EN=%0d: %0d beats checked, %0d errors, %0d of %0d cycles enabled",
             CMF_EN, board.checked, board.errors, dp_en_cycles, cycle);
    if (board.errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

  initial begin
    #4000000;
    $display("ERROR: timeout");
    $display("FAIL");
    $finish;
  end

endmodule
