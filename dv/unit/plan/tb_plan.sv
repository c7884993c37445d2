// Unit testbench of the projection planner
module tb_plan
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter bit BIDIR_EN = 1'b1,
    parameter int unsigned MAX_WIDTH = 512
);

  localparam int LATENCY = 160;
  localparam int MAX_COLS = MAX_WIDTH / 16;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Test controls
  string test_name;
  int req_stall_pct = 0;
  int rec_stall_pct = 0;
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
  logic fld_req_ready;
  fst_rd_req_t fld_req;
  logic fld_resp_valid;
  fst_rd_resp_t fld_resp;
  logic rec_valid;
  logic rec_ready;
  fst_plan_rec_t rec;

  fst_plan #(
      .BIDIR_EN (BIDIR_EN),
      .MAX_WIDTH(MAX_WIDTH)
  ) u_plan (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ofr_valid     (ofr_valid),
      .o_ofr_ready     (ofr_ready),
      .i_ofr_ctx       (ofr_ctx),
      .o_fld_req_valid (fld_req_valid),
      .i_fld_req_ready (fld_req_ready),
      .o_fld_req       (fld_req),
      .i_fld_resp_valid(fld_resp_valid),
      .i_fld_resp      (fld_resp),
      .o_rec_valid     (rec_valid),
      .i_rec_ready     (rec_ready),
      .o_rec           (rec)
  );

  // ------------------------------------------------------------------
  // Field memory: 160-cycle latency, two beats per read, in order
  // ------------------------------------------------------------------
  logic [31:0] mem[logic [31:0]];
  bit err_line[logic [31:0]];
  logic [31:0] legal_lo;
  logic [31:0] legal_hi;

  typedef struct {
    logic [31:0] addr;
    longint due;
  } read_t;

  read_t pend[$];
  int beat_no = 0;
  int in_flight = 0;
  int reads_total = 0;

  function automatic logic [31:0] word_at(logic [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return $urandom();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fld_req_ready  <= 1'b0;
      fld_resp_valid <= 1'b0;
      pend.delete();
      beat_no   = 0;
      in_flight = 0;
    end else begin
      if (fld_req_valid && fld_req_ready) begin
        read_t rd;
        rd.addr = fld_req.addr;
        rd.due  = cycle + LATENCY;
        pend.push_back(rd);
        in_flight++;
        reads_total++;
        if (fld_req.id != 3'd7) fail($sformatf("field read with ID %0d", fld_req.id));
        if (fld_req.addr[5:0] != 0) fail($sformatf("unaligned field read %h", fld_req.addr));
        if (fld_req.addr < legal_lo || fld_req.addr >= legal_hi)
          fail($sformatf("field read %h outside %h..%h", fld_req.addr, legal_lo, legal_hi));
        if (in_flight > CAP_FIELD) fail($sformatf("%0d field reads outstanding", in_flight));
      end
      fld_req_ready  <= ($urandom_range(99) >= req_stall_pct);

      fld_resp_valid <= 1'b0;
      if (pend.size() != 0 && pend[0].due <= cycle) begin
        logic [31:0] line;
        line = pend[0].addr;
        fld_resp_valid <= 1'b1;
        fld_resp.id <= 3'd7;
        fld_resp.last <= beat_no == 1;
        fld_resp.err <= err_line.exists(line);
        for (int k = 0; k < 8; k++) begin
          fld_resp.data[32*k+:32] <= word_at(line + 32'(32 * beat_no + 4 * k));
        end
        if (beat_no == 1) begin
          void'(pend.pop_front());
          in_flight--;
          beat_no = 0;
        end else begin
          beat_no = 1;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Reference plan, from the specification's rules
  // ------------------------------------------------------------------
  typedef struct {
    int vx;
    int vy;
    int cls;
    int conf;
  } fblk_t;

  typedef struct {
    int ax;
    int ay;
    int bx;
    int by;
    int mode;
    int side;
    bit colo;
  } pblk_t;

  fblk_t field_fwd[];
  int capped = 0;
  fblk_t field_bwd[];

  function automatic int asr(longint value, int bits);
    return int'(value >>> bits);
  endfunction

  function automatic int clampi(int v, int lo, int hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic int iabs(int v);
    return v < 0 ? -v : v;
  endfunction

  function automatic logic [31:0] pitch_of(int cols);
    return 32'(((4 * cols + 63) / 64) * 64);
  endfunction

  function automatic bit field_used(fst_ofr_ctx_t ctx);
    return !ctx.flags[OFLAG_NO_FIELD] && !ctx.flags[OFLAG_BAD] && !ctx.flags[OFLAG_LONE]
        && ctx.ocfg.mode != MODE_BLEND && ctx.ocfg.mode != MODE_REPEAT;
  endfunction

  function automatic void ref_plan(input fst_ofr_ctx_t ctx, input bit zero, output pblk_t plan[]);
    int cols = int'(ctx.width) / 16;
    int rows = (int'(ctx.height) + 15) / 16;
    int alpha = int'(ctx.phase);
    bit bwd = BIDIR_EN && alpha >= 32768;
    int weight = bwd ? 65536 - alpha : alpha;
    int policy = int'(ctx.ocfg.mode);
    bit landed[];
    fblk_t win[];
    int win_len[];
    plan = new[cols * rows];
    landed = new[cols * rows];
    win = new[cols * rows];
    win_len = new[cols * rows];
    if (zero) begin
      foreach (plan[i]) plan[i] = '{0, 0, 0, 0, 1, 0, 0};
      return;
    end
    for (int by = 0; by < rows; by++) begin
      for (int bx = 0; bx < cols; bx++) begin
        fblk_t src;
        fblk_t cand;
        int lx;
        int ly;
        int ox;
        int oy;
        src  = bwd ? field_bwd[by*cols+bx] : field_fwd[by*cols+bx];
        lx   = 16 * bx + 8 + asr(longint'(weight) * src.vx + 32768, 16);
        ly   = 16 * by + 8 + asr(longint'(weight) * src.vy + 32768, 16);
        ox   = asr(lx, 4);
        oy   = asr(ly, 4);
        cand = src;
        if (bwd) begin
          cand.vx = -src.vx;
          cand.vy = -src.vy;
        end
        if (ox >= 0 && ox < cols && oy >= 0 && oy < rows) begin
          int o = oy * cols + ox;
          int len = iabs(cand.vx) + iabs(cand.vy);
          if (!landed[o] || cand.conf > win[o].conf || (cand.conf == win[o].conf
              && len < win_len[o])) begin
            landed[o] = 1;
            win[o] = cand;
            win_len[o] = len;
          end
        end
      end
    end
    for (int by = 0; by < rows; by++) begin
      int lo[2][int];
      int hi[2][int];
      int total[2];
      int cap = 34 * ((int'(ctx.width) + 63) / 64);
      total = '{0, 0};
      for (int bx = 0; bx < cols; bx++) begin
        int o = by * cols + bx;
        fblk_t v;
        pblk_t p;
        int cand[3][4];
        int tries;
        if (landed[o]) v = win[o];
        else begin
          v = bwd ? field_bwd[o] : field_fwd[o];
          if (bwd) begin
            v.vx = -v.vx;
            v.vy = -v.vy;
          end
        end
        cand[0][0] = -asr(longint'(v.vx) * alpha + 2048, 12);
        cand[0][1] = -asr(longint'(v.vy) * alpha + 2048, 12);
        cand[0][2] = asr(longint'(v.vx) * (65536 - alpha) + 2048, 12);
        cand[0][3] = asr(longint'(v.vy) * (65536 - alpha) + 2048, 12);
        if (bx > 0) cand[1] = '{plan[o-1].ax, plan[o-1].ay, plan[o-1].bx, plan[o-1].by};
        cand[2] = '{0, 0, 0, 0};
        // Tile charge per side: own vector, else the left block's, else zero
        for (int c = 0; c < 3; c++) begin
          int top[2], bot[2], c0[2], c1[2], charge[2];
          bit over = 0;
          if (c == 1 && bx == 0) continue;
          for (int side = 0; side < 2; side++) begin
            int dx = cand[c][2*side];
            int dy = cand[c][2*side+1];
            int last_y = 16 * by + 15;
            if (last_y > int'(ctx.height) - 1) last_y = int'(ctx.height) - 1;
            top[side] = clampi(16 * by + asr(dy, 4), 0, int'(ctx.height) - 1);
            bot[side] = clampi(last_y + asr(dy, 4) + ((dy & 15) != 0), 0, int'(ctx.height) - 1);
            c0[side] = clampi(16 * bx + asr(dx, 4), 0, int'(ctx.width) - 1) / 64;
            c1[side] =
                clampi(16 * bx + 15 + asr(dx, 4) + ((dx & 15) != 0), 0, int'(ctx.width) - 1) / 64;
            charge[side] = 0;
            for (int t = c0[side]; t <= c1[side]; t++) begin
              if (!lo[side].exists(t)) charge[side] += bot[side] - top[side] + 1;
              else begin
                int nlo = top[side] < lo[side][t] ? top[side] : lo[side][t];
                int nhi = bot[side] > hi[side][t] ? bot[side] : hi[side][t];
                charge[side] += (nhi - nlo) - (hi[side][t] - lo[side][t]);
              end
            end
            if (total[side] + charge[side] > cap) over = 1;
          end
          if (over && c != 2) continue;
          for (int side = 0; side < 2; side++) begin
            total[side] += charge[side];
            for (int t = c0[side]; t <= c1[side]; t++) begin
              if (!lo[side].exists(t)) begin
                lo[side][t] = top[side];
                hi[side][t] = bot[side];
              end else begin
                if (top[side] < lo[side][t]) lo[side][t] = top[side];
                if (bot[side] > hi[side][t]) hi[side][t] = bot[side];
              end
            end
          end
          if (c != 0) capped++;
          p.ax = cand[c][0];
          p.ay = cand[c][1];
          p.bx = cand[c][2];
          p.by = cand[c][3];
          break;
        end
        p.side = 0;
        if (policy >= 1 && policy <= 5) p.mode = policy;
        else begin
          p.mode = 1;
          if (v.cls == 1) p.side = 1;
          else if (v.cls == 2) p.side = 2;
          else if (v.cls == 3) p.mode = 3;
          else if (v.conf < int'(ctx.ocfg.conf_thresh)) p.mode = 5;
        end
        if (p.mode != 1 && (p.ay < -32 || p.ay > 32 || p.by < -32 || p.by > 32)) p.mode = 1;
        p.colo  = p.side == 0 && p.mode != 1;
        plan[o] = p;
      end
    end
  endfunction


  function automatic fst_vec_t vec_of(pblk_t p);
    fst_vec_t v;
    v.ax = DISP_W'(p.ax);
    v.ay = DISP_W'(p.ay);
    v.bx = DISP_W'(p.bx);
    v.by = DISP_W'(p.by);
    return v;
  endfunction

  // Expected records of one frame, in order
  fst_plan_rec_t exp_q[$];
  int frames_done = 0;

  function automatic void expect_frame(fst_ofr_ctx_t ctx, bit zero);
    pblk_t plan[];
    fst_plan_frame_t f;
    int cols = int'(ctx.width) / 16;
    int rows = (int'(ctx.height) + 15) / 16;
    bit lone = ctx.flags[OFLAG_LONE] || ctx.ocfg.mode == MODE_REPEAT;
    bit repeat_b = !ctx.flags[OFLAG_LONE] && ctx.ocfg.mode == MODE_REPEAT && ctx.phase >= 16'h8000;
    ref_plan(ctx, zero, plan);
    f.a_base = repeat_b ? ctx.b_base : ctx.a_base;
    f.a_stride = repeat_b ? ctx.b_stride : ctx.a_stride;
    f.b_base = ctx.b_base;
    f.b_stride = ctx.b_stride;
    f.width = ctx.width;
    f.height = ctx.height;
    f.lone = lone;
    f.temporal_weight = 9'((int'(ctx.phase) + 128) >> 8);
    for (int y = 0; y < int'(ctx.height); y++) begin
      for (int bx = 0; bx < cols; bx++) begin
        fst_plan_rec_t r;
        pblk_t own;
        int by = y / 16;
        int ly = y % 16;
        int nby;
        own = plan[by*cols+bx];
        r = '0;
        r.frame = f;
        r.sof = y == 0 && bx == 0;
        r.eol = bx == cols - 1;
        r.eof = r.eol && y == int'(ctx.height) - 1;
        r.x = SIZE_W'(16 * bx);
        r.y = SIZE_W'(y);
        r.own = vec_of(own);
        r.mode = fst_mode_e'(own.mode);
        r.side = fst_side_e'(own.side);
        r.colo_en = own.colo;
        if (bx > 0 && vec_of(plan[by*cols+bx-1]) != r.own) begin
          r.left_en = 1'b1;
          r.left = vec_of(plan[by*cols+bx-1]);
        end
        if (bx < cols - 1 && vec_of(plan[by*cols+bx+1]) != r.own) begin
          r.right_en = 1'b1;
          r.right = vec_of(plan[by*cols+bx+1]);
        end
        nby = ly < 2 ? by - 1 : (ly >= 14 ? by + 1 : -1);
        if ((ly < 2 || ly >= 14) && nby >= 0 && nby < rows && vec_of(
                plan[nby*cols+bx]
            ) != r.own) begin
          r.vert_en = 1'b1;
          r.vert_weight = (ly == 0 || ly == 15) ? 4'd3 : 4'd1;
          r.vert = vec_of(plan[nby*cols+bx]);
        end
        exp_q.push_back(r);
      end
    end
  endfunction

  // Record sink with random stalls
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
    end else begin
      if (rec_valid && rec_ready) begin
        if (exp_q.size() == 0) begin
          fail("record with none expected");
        end else begin
          fst_plan_rec_t e;
          e = exp_q.pop_front();
          checked++;
          if (rec != e) begin
            fail($sformatf(
                 "record x %0d y %0d: got own %h mode %0d side %0d colo %0d l %0d/%h r %0d/%h v %0d/%0d/%h, expected own %h mode %0d side %0d colo %0d l %0d/%h r %0d/%h v %0d/%0d/%h%s",
                 rec.x,
                 rec.y,
                 rec.own,
                 rec.mode,
                 rec.side,
                 rec.colo_en,
                 rec.left_en,
                 rec.left,
                 rec.right_en,
                 rec.right,
                 rec.vert_en,
                 rec.vert_weight,
                 rec.vert,
                 e.own,
                 e.mode,
                 e.side,
                 e.colo_en,
                 e.left_en,
                 e.left,
                 e.right_en,
                 e.right,
                 e.vert_en,
                 e.vert_weight,
                 e.vert,
                 (rec.frame != e.frame || rec.sof != e.sof || rec.eol != e.eol
                            || rec.eof != e.eof || rec.x != e.x || rec.y != e.y) ?
                               " (frame, flags or position differ)" : ""
                 ));
          end
          if (rec.eof) frames_done++;
        end
      end
      rec_ready <= ($urandom_range(99) >= rec_stall_pct);
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------
  function automatic int pick_vec(int range, int palette[4]);
    int k = $urandom_range(9);
    if (k < 6) return palette[k%4];
    if (k == 6) return 0;
    if (k == 7) return ($urandom_range(1)) ? range : -range;
    return int'($urandom_range(2 * range)) - range;
  endfunction

  function automatic void make_field(ref fblk_t field[], input int cols, input int rows);
    int px[4];
    int py[4];
    for (int k = 0; k < 4; k++) begin
      px[k] = int'($urandom_range(2 * MAX_RANGE_X)) - MAX_RANGE_X;
      py[k] = int'($urandom_range(2 * MAX_RANGE_Y)) - MAX_RANGE_Y;
    end
    // Mirrored palette entries have equal lengths, so the raster rule decides ties
    px[2] = -px[0];
    py[2] = -py[0];
    px[3] = px[0];
    py[3] = -py[0];
    field = new[cols * rows];
    foreach (field[i]) begin
      field[i].vx   = pick_vec(MAX_RANGE_X, px);
      field[i].vy   = pick_vec(MAX_RANGE_Y, py);
      field[i].cls  = ($urandom_range(3) == 0) ? int'($urandom_range(3)) : 0;
      // Few confidence values, so ties and the length rule come up often
      field[i].conf = 64 * int'($urandom_range(3));
    end
  endfunction

  function automatic void store_field(fblk_t field[], logic [31:0] base, int cols, int rows);
    logic [31:0] pitch = pitch_of(cols);
    for (int by = 0; by < rows; by++) begin
      for (int k = 0; k < int'(pitch) / 4; k++) begin
        logic [31:0] word = '0;
        if (k < cols) begin
          fblk_t b = field[by*cols+k];
          word = {8'(b.conf), 6'd0, 2'(b.cls), 8'(b.vy), 8'(b.vx)};
        end
        mem[base+32'(by)*pitch+32'(4*k)] = word;
      end
    end
  endfunction

  int kind_zero = 0;
  int kind_field = 0;
  int kind_err = 0;

  // One output frame: 0 no field, 1 field, 2 field with a failing read
  task automatic run_frame(int kind, int width, int height, int phase, int policy);
    fst_ofr_ctx_t ctx;
    int cols = width / 16;
    int rows = (height + 15) / 16;
    logic [31:0] slot;
    logic [31:0] base;
    logic [31:0] pitch;
    int reads_before;
    longint start_cycle;
    int start_checked;
    bit bwd;
    ctx = '0;
    ctx.number = 32'(frames_done);
    ctx.a_base = 32'h1000_0000 + 32'($urandom_range(255)) * 64;
    ctx.a_stride = 24'(4 * width + 64 * $urandom_range(2));
    ctx.b_base = 32'h2000_0000 + 32'($urandom_range(255)) * 64;
    ctx.b_stride = 24'(4 * width);
    slot = 32'h4000_0000 + 32'($urandom_range(4)) * WS_SLOT_SIZE;
    ctx.field_slot_base = slot;
    ctx.width = SIZE_W'(width);
    ctx.height = SIZE_W'(height);
    ctx.phase = PHASE_W'(phase);
    ctx.ocfg.mode = fst_mode_e'(policy);
    ctx.ocfg.conf_thresh = 8'($urandom_range(1, 255));
    ctx.flags = '0;
    if (kind == 0) begin
      case ($urandom_range(
          2
      ))
        0: ctx.flags[OFLAG_NO_FIELD] = 1'b1;
        1: ctx.flags[OFLAG_NO_FIELD] = 1'b1;
        default: begin
          ctx.flags[OFLAG_NO_FIELD] = 1'b1;
          ctx.flags[OFLAG_LONE] = 1'b1;
          ctx.phase = '0;
        end
      endcase
      if ($urandom_range(3) == 0) ctx.flags[OFLAG_BAD] = 1'b1;
    end

    bwd   = BIDIR_EN && ctx.phase >= 16'h8000;
    base  = slot + (bwd ? WS_BWD_OFS : WS_FWD_OFS);
    pitch = pitch_of(cols);
    make_field(field_fwd, cols, rows);
    make_field(field_bwd, cols, rows);
    mem.delete();
    err_line.delete();
    store_field(field_fwd, slot + WS_FWD_OFS, cols, rows);
    store_field(field_bwd, slot + WS_BWD_OFS, cols, rows);
    legal_lo = base;
    legal_hi = base + 32'(rows) * pitch;
    if (kind == 2) begin
      err_line[base+32'($urandom_range(rows*int'(pitch)/64-1))*64] = 1'b1;
    end

    expect_frame(ctx, kind != 1 || !field_used(ctx));
    reads_before  = reads_total;
    start_cycle   = cycle;
    start_checked = checked;
    ofr_ctx   <= ctx;
    ofr_valid <= 1'b1;
    @(posedge clk);
    while (!ofr_ready) @(posedge clk);
    ofr_valid <= 1'b0;
    while (exp_q.size() != 0) begin
      @(posedge clk);
      if (cycle > 200_000_000) begin
        fail("timeout");
        return;
      end
    end
    while (!ofr_ready) @(posedge clk);
    repeat (4) @(posedge clk);
    begin
      int expected_reads;
      expected_reads = (kind == 0 || !field_used(ctx)) ? 0 : rows * int'(pitch) / 64;
      if (kind == 1 && field_used(ctx)) expected_reads *= 2;
      if (reads_total - reads_before != expected_reads)
        fail($sformatf(
             "%0d field reads, expected %0d (kind %0d)",
             reads_total - reads_before,
             expected_reads,
             kind
             ));
    end
    if (in_flight != 0) fail("field reads left outstanding");
    $display("frame %0dx%0d kind %0d policy %0d phase %0d: %0d records in %0d cycles", width,
             height, kind, policy, phase, checked - start_checked, cycle - start_cycle);
    case (kind)
      0: kind_zero++;
      1: kind_field++;
      default: kind_err++;
    endcase
  endtask

  function automatic int rand_width();
    int w = 16 * int'($urandom_range(4, MAX_COLS));
    return w;
  endfunction

  function automatic int rand_height();
    return 4 * int'($urandom_range(16, 48));
  endfunction

  function automatic int rand_phase();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 32767;
      2: return 32768;
      3: return 65535;
      default: return int'($urandom_range(65535));
    endcase
  endfunction

  initial begin
    int frames;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "field";
    ofr_valid = 1'b0;
    ofr_ctx = '0;
    legal_lo = '0;
    legal_hi = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "zero": begin
        rec_stall_pct = 30;
        for (int i = 0; i < 4; i++)
        run_frame(0, rand_width(), rand_height(), rand_phase(), $urandom_range(7));
        // A field set under policies 6 and 7 also plans zero vectors without reading
        run_frame(1, rand_width(), rand_height(), rand_phase(), 6);
        run_frame(1, rand_width(), rand_height(), 40000, 7);
      end
      "field": begin
        req_stall_pct = 30;
        rec_stall_pct = 40;
        for (int i = 0; i < 8; i++)
        run_frame(1, rand_width(), rand_height(), rand_phase(), $urandom_range(5));
      end
      "mixed": begin
        req_stall_pct = 60;
        rec_stall_pct = 10;
        for (int i = 0; i < 8; i++) begin
          int kind;
          kind = $urandom_range(3) == 0 ? 0 : 1;
          run_frame(kind, rand_width(), rand_height(), rand_phase(), (kind == 1) ? $urandom_range(5
                    ) : $urandom_range(7));
        end
      end
      "err": begin
        req_stall_pct = 20;
        rec_stall_pct = 20;
        run_frame(2, rand_width(), rand_height(), rand_phase(), 0);
        run_frame(1, rand_width(), rand_height(), rand_phase(), 0);
        run_frame(2, rand_width(), rand_height(), rand_phase(), $urandom_range(5));
      end
      "wide": begin
        rec_stall_pct = 5;
        run_frame(1, MAX_WIDTH, 64, rand_phase(), 0);
        run_frame(1, MAX_WIDTH, 68, 20000, 0);
      end
      default: fail({"unknown test ", test_name});
    endcase

    if (checked == 0) fail("no record checked");
    $display(
        "%0d records checked; frames: %0d without field, %0d with field, %0d with a read error; %0d blocks capped",
        checked, kind_zero, kind_field, kind_err, capped);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

endmodule
