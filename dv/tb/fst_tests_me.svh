// Estimation and motion-compensated interpolation on generated sequences

// Video monitor that also reads back every pair's fields once its pair record is written
class fst_field_monitor extends fst_ingest_monitor;
  int unsigned range_x[int unsigned];
  int unsigned range_y[int unsigned];

  // Per pair, by the index of its newer frame
  bit pair_bad[int unsigned];
  int unsigned pair_count;
  int unsigned records_read;
  int unsigned moving_records;
  int unsigned class_count[4];
  int unsigned range_errors;

  // Armed error, set on the workspace of frame arm_frame once it is ingested
  string arm_kind = "";
  int arm_frame = -1;
  bit armed;
  logic [AXI_ADDR_W-1:0] arm_lo;

  function new(fst_env env, fst_model_link link);
    super.new(env, link);
  endfunction

  function void clear();
    ingest_index = 0;
    written.delete();
    pair_bad.delete();
  endfunction

  function int frame_of_slot(int unsigned slot);
    for (int i = fst_model_frame_count() - 1; i >= 0; i--)
    if (fst_model_frame_slot(i) == int'(slot)) return i;
    return -1;
  endfunction

  function void on_write(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16], logic [1:0] resp);
    int unsigned slot, offset, previous_index;
    previous_index = ingest_index;
    super.on_write(addr, line16, resp);
    if (ingest_index != previous_index && int'(previous_index) == arm_frame) arm(previous_index);
    if (addr < env.cfg.ws_base || addr >= env.cfg.ws_base + NUM_SLOTS * WS_SLOT_SIZE) return;
    slot   = (addr - env.cfg.ws_base) / WS_SLOT_SIZE;
    offset = (addr - env.cfg.ws_base) % WS_SLOT_SIZE;
    if (offset == WS_PREC_OFS) read_pair(slot, line16[0][0] || resp != RESP_OKAY);
  endfunction

  // Errors that must land on the estimation of the pair that ends with this frame
  function void arm(int unsigned index);
    logic [AXI_ADDR_W-1:0] slot_base;
    int slot = fst_model_frame_slot(int'(index));
    if (slot < 0) begin
      tb_error($sformatf("frame %0d ingested with no slot known to the model", index));
      return;
    end
    slot_base = env.cfg.ws_base + slot * WS_SLOT_SIZE;
    case (arm_kind)
      "swin": begin
        arm_lo = slot_base + WS_LUMA_OFS;
        env.mem.add_error(arm_lo, slot_base + WS_BSTAT_OFS, RESP_SLVERR, 1'b1, 1'b1, 1'b0, 6);
      end
      "field_read": begin
        arm_lo = slot_base + WS_BSTAT_OFS;
        env.mem.add_error(arm_lo, slot_base + WS_SMAP_OFS, RESP_SLVERR, 1'b1, 1'b1, 1'b0, 7);
      end
      "field_write": begin
        arm_lo = slot_base + WS_FWD_OFS;
        env.mem.add_error(arm_lo, slot_base + WS_PREC_OFS, RESP_SLVERR, 1'b1, 1'b0, 1'b1);
      end
      default: return;
    endcase
    armed = 1'b1;
    tb_info($sformatf("%s error armed on frame %0d in slot %0d", arm_kind, index, slot));
  endfunction

  // Classes, moving vectors and the range of every record of a good pair
  function void read_pair(int unsigned slot, bit bad);
    int index = frame_of_slot(slot);
    int unsigned w, h, pitch, rows, columns;
    logic [AXI_ADDR_W-1:0] slot_base = env.cfg.ws_base + slot * WS_SLOT_SIZE;
    if (index < 0) return;
    pair_bad[index] = bad;
    pair_count++;
    if (bad || index >= int'(env.cfg.num_frames)) return;
    w = env.cfg.width[index];
    h = env.cfg.height[index];
    columns = w / 16;
    rows = (h + 15) / 16;
    pitch = (4 * columns + 63) / 64 * 64;
    for (int field = 0; field < (env.bidir_en ? 2 : 1); field++)
    for (int unsigned by = 0; by < rows; by++)
    for (int unsigned bx = 0; bx < columns; bx++) begin
      logic [31:0] record = env.mem.read_word(
          slot_base + (field == 0 ? WS_FWD_OFS : WS_BWD_OFS) + by * pitch + 4 * bx
      );
      int vx = int'($signed(record[7:0]));
      int vy = int'($signed(record[15:8]));
      records_read++;
      if (vx != 0 || vy != 0) moving_records++;
      if (field == 0) class_count[record[17:16]]++;
      if (range_x.exists(
              index
          ) && (vx > int'(range_x[index]) || -vx > int'(range_x[index]) ||
                vy > int'(range_y[index]) || -vy > int'(range_y[index]))) begin
        if (range_errors++ < 4)
          tb_error($sformatf(
                   "pair ending with frame %0d: %s vector (%0d, %0d) of block (%0d, %0d) outside +-%0d by +-%0d",
                   index,
                   field == 0 ? "forward" : "backward",
                   vx,
                   vy,
                   bx,
                   by,
                   range_x[index],
                   range_y[index]
                   ));
      end
    end
  endfunction
endclass

// One sequence at one rate through estimation and interpolation, with the scenario in the name
class fst_test_me extends fst_test_video;
  string sequence_name;
  int unsigned rate = 60;
  int unsigned input_frames = 5;
  int unsigned range_x[];
  int unsigned range_y[];
  int unsigned range_written[];
  bit cycle_policies;
  bit stall_during_estimation;
  bit reset_during_estimation;
  int stride_pad = -1;
  int unsigned stalls_held;
  fst_field_monitor fields;
  logic [31:0] tile_line;

  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  // Search range register values per frame, in posting order
  virtual task before_post(int unsigned index);
    if (range_written.size() > index) write_ok(REG_SEARCH_RANGE, range_written[index]);
  endtask

  // Every policy in turn, from the output frame after this one
  virtual task after_record(int unsigned number);
    super.after_record(number);
    if (cycle_policies)
      write_ok(REG_MODE_CTRL, {16'd0, 8'($urandom_range(255)), 5'd0, 3'(number % 8)});
  endtask

  // Frames of the sequence at the rate, with the frame settings of the scenario
  function bit load(string name_of_sequence, int unsigned frame_rate, int unsigned count);
    int unsigned step = 120 / frame_rate;
    fst_video_sequence sequence_file = new();
    sequence_name = name_of_sequence;
    rate = frame_rate;
    if (!sequence_file.open(seq_dir, sequence_name)) begin
      tb_error($sformatf("sequence %s not found under %s", sequence_name, seq_dir));
      return 1'b0;
    end
    input_frames = count;
    if ((count - 1) * step >= sequence_file.frames120) begin
      tb_error($sformatf(
               "sequence %s too short for %0d frames at %0d Hz", sequence_name, count, frame_rate));
      return 1'b0;
    end
    frames(count, sequence_file.width, sequence_file.height, 90000 / frame_rate);
    for (int unsigned i = 0; i < count; i++) begin
      if (!use_sequence(sequence_name, i * step, i)) return 1'b0;
      env.cfg.pts[i] = 90000 + i * step * 750;
    end
    range_x = new[count];
    range_y = new[count];
    range_written = new[count];
    foreach (range_x[i]) set_range(i, 96, 48);
    return 1'b1;
  endfunction

  function void set_range(int unsigned index, int unsigned horizontal, int unsigned vertical);
    range_written[index] = {10'd0, 6'(vertical), 9'd0, 7'(horizontal)};
    range_x[index] = horizontal > 96 ? 96 : horizontal;
    range_y[index] = vertical > 48 ? 48 : vertical;
  endfunction

  function void draw_knobs();
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = (input_frames - 2) * (120 / rate) + 1;
    env.cfg.min_pairs   = input_frames - 1;
    env.cfg.idle_limit  = 600000 + env.cfg.width[0] * env.cfg.height[0] * 8;
    env.cfg.pace_limit  = 2000000;
    if (stride_pad >= 0) env.cfg.stride_pad = stride_pad;
  endfunction

  function void install_fields();
    fields = new(env, env.scoreboard.link);
    monitor = fields;
    env.mem.observer = fields;
  endfunction

  task start_stream();
    for (int unsigned i = 0; i < input_frames; i++) begin
      fields.range_x[i] = range_x[i];
      fields.range_y[i] = range_y[i];
    end
    env.apply_knobs();
    env.setup_stream();
  endtask

  // Holds the sink for more than a line whenever estimation runs, a few times per stream
  task stall_thread(int unsigned my_epoch);
    logic [31:0] status;
    logic [1:0] resp;
    int unsigned line_beats = env.cfg.width[0] / PIX_PER_BEAT;
    while (!env.stream_done && env.epoch == my_epoch) begin
      env.lite.read(REG_STATUS, status, resp);
      if (status[17] && env.sink.hold == 0 && env.sink.mid_frame()) begin
        env.sink.hold = 2 * line_beats + 100;
        stalls_held++;
        env.wait_cycles(8 * line_beats);
      end
      env.wait_cycles(200);
    end
  endtask

  // Pair (index - 1, index) as the output records show it
  function void check_pair_records(int unsigned index, bit expect_bad);
    int unsigned seq_a = 32'(fst_model_frame_seq(int'(index) - 1));
    int unsigned seq_b = 32'(fst_model_frame_seq(int'(index)));
    int unsigned shown = 0;
    foreach (env.scoreboard.record_seq[i]) begin
      logic [31:0] flags = env.scoreboard.record_flags[i];
      if (flags[OFLAG_LONE] || env.scoreboard.record_seq[i] != {16'(seq_b), 16'(seq_a)}) continue;
      shown++;
      if (flags[OFLAG_BAD] != expect_bad || flags[OFLAG_NO_FIELD] != expect_bad)
        tb_error($sformatf(
                 "output frame %0d of pair (%0d, %0d): flags %02h, BAD and NO_FIELD expected %0b",
                 i,
                 index - 1,
                 index,
                 flags,
                 expect_bad
                 ));
    end
    if (shown == 0) tb_error($sformatf("pair (%0d, %0d) never interpolated", index - 1, index));
    if (!fields.pair_bad.exists(index))
      tb_error($sformatf("no pair record written for pair (%0d, %0d)", index - 1, index));
    else if (fields.pair_bad[index] != expect_bad)
      tb_error($sformatf(
               "pair record of (%0d, %0d) has bad %0b, expected %0b",
               index - 1,
               index,
               fields.pair_bad[index],
               expect_bad
               ));
  endfunction

  // Error registers after an injected bus error
  task check_error(int unsigned cause, int id, bit write);
    logic [31:0] status, first, address;
    read_reg(REG_ERR_STATUS, status);
    read_reg(REG_ERR_FIRST, first);
    read_reg(REG_ERR_ADDR, address);
    if (status != (32'h1 << cause))
      tb_error($sformatf("ERR_STATUS %02h, expected only bit %0d", status, cause));
    if (!first[31] || first[3:0] != cause || first[7] != write || (id >= 0 && first[6:4] != id))
      tb_error($sformatf(
               "ERR_FIRST %08h, expected cause %0d ID %0d write %0b", first, cause, id, write));
    if (!env.mem.error_seen) tb_error("the injected error was never hit");
    else if (address[31:6] != env.mem.error_addr[31:6])
      tb_error($sformatf("ERR_ADDR %08h, error injected at %08h", address, env.mem.error_addr));
    tb_info($sformatf("ERR_STATUS %02h ERR_FIRST %08h ERR_ADDR %08h", status, first, address));
  endtask

  task run_checked();
    int unsigned my_epoch = env.epoch;
    if (stall_during_estimation)
      fork
        stall_thread(my_epoch);
      join_none
    run_video();
    tb_info($sformatf(
            "%s at %0d Hz: %0d pairs, %0d records read, %0d moving, classes %0d/%0d/%0d/%0d",
            sequence_name,
            rate,
            fields.pair_count,
            fields.records_read,
            fields.moving_records,
            fields.class_count[0],
            fields.class_count[1],
            fields.class_count[2],
            fields.class_count[3]
            ));
  endtask

  // Premises that come from the model's plans
  function void expect_moving();
    if (env.scoreboard.moving_blocks == 0)
      tb_error("the model planned no moving block, so the vector path went unchecked");
    if (fields.moving_records == 0) tb_error("no moving vector in any field");
  endfunction

  task body();
    string kind = name.substr(3, name.len() - 1);
    bit ok;
    install_fields();
    case (kind)
      "pan_int_24_320": ok = load("testsrc2_int_320", 24, 4);
      "pan_frac_60_320": ok = load("testsrc2_frac_320", 60, 5);
      "mandel_frac_24_320": ok = load("mandelbrot_frac_320", 24, 4);
      "mandel_int_60_640": ok = load("mandelbrot_int_640", 60, 4);
      "sprites_60_320": ok = load("sprites_320", 60, 5);
      "occlusion_320": ok = load("sprites_320", 24, 4);
      "range_at": begin
        ok = load("testsrc2_range_320", 60, 5);
        foreach (range_x[i]) set_range(i, 16, 8);
      end
      "range_beyond": begin
        ok = load("testsrc2_range_320", 60, 5);
        foreach (range_x[i]) set_range(i, 10, 6);
      end
      "range_change_a", "range_change_b": begin
        ok = load("testsrc2_range_320", 60, 5);
        set_range(0, 96, 48);
        set_range(1, 16, 8);
        set_range(2, 127, 63);
        set_range(3, 8, 2);
        set_range(4, 40, 20);
      end
      "edge_720": ok = load("testsrc2_edge_720", 60, 5);
      "edge_400": ok = load("mandelbrot_edge_400", 60, 5);
      "modes_320": begin
        ok = load("sprites_320", 24, 5);
        cycle_policies = 1'b1;
      end
      "swin_error", "field_read_error", "field_write_error": begin
        ok = load("testsrc2_frac_320", 60, 6);
        fields.arm_kind = kind.substr(0, kind.len() - 7);
        fields.arm_frame = 3;
      end
      "out_stall": begin
        ok = load("testsrc2_int_320", 60, 5);
        stall_during_estimation = 1'b1;
        strict = 1'b0;
      end
      "reset_mid": begin
        ok = load("testsrc2_frac_320", 60, 5);
        reset_during_estimation = 1'b1;
      end
      "tile_error": ok = load("sprites_320", 60, 5);
      "wide_3840": begin
        ok = load("sprites_3840", 60, 4);
        stride_pad = 16;
      end
      "noise_cap": ok = load("noise_320", 60, 4);
      default: begin
        tb_error($sformatf("no scenario for test %s", name));
        return;
      end
    endcase
    if (!ok) return;
    draw_knobs();

    // Scenario knobs after the draw
    case (kind)
      "range_change_a", "range_change_b": begin
        env.cfg.sink_stall_pct = $urandom_range(40, 20);
        env.cfg.ar_stall_pct = $urandom_range(30, 10);
        env.cfg.r_gap_pct = $urandom_range(20, 5);
        env.cfg.aw_stall_pct = $urandom_range(30, 10);
      end
      // Output frames run on while pairs are estimated, so late pairs are replayed, not strict
      "out_stall": env.cfg.paced = 1'b0;
      "edge_720", "edge_400": begin
        env.mem.decerr_outside  = 1'b1;
        env.mem.ws_frame_width  = env.cfg.width[0];
        env.mem.ws_frame_height = env.cfg.height[0];
      end
      "tile_error": begin
        // An odd row is read by the tile cache only
        tile_line = buffer_of(2) + 41 * env.stride_of(env.cfg.width[0]) + 256;
        env.mem.add_error(tile_line, tile_line + 64, RESP_SLVERR, 1'b0);
      end
      default: ;
    endcase
    start_stream();

    // Noise pairs are low, so the fallback would fade their vectors below the tile cap. The
    // test needs full displacements, so the fallback is turned off.
    if (kind == "noise_cap") write_ok(REG_FALLBACK_CTRL, 32'hA040_2000);

    // The blocks with different vertical vectors show in the pairs at phase 0, which skip
    // repeats would turn into copies of A
    if (kind == "wide_3840") write_ok(REG_POWER_CTRL, 32'h3);

    if (reset_during_estimation) begin
      run_reset();
      return;
    end
    run_checked();
    check_scenario(kind);
  endtask

  // Reset while a pair is being estimated, an access in the first cycle after it, and a
  // second stream that must be checked as from a fresh start
  task run_reset();
    logic [31:0] status;
    longint unsigned swin_reads;
    int unsigned waited = 0;
    fork
      run_video();
    join_none
    while (fields.pair_count < 1 && waited < 2000000) begin
      env.wait_cycles(64);
      waited += 64;
    end
    swin_reads = env.mem.reads_accepted[6];
    forever begin
      read_reg(REG_STATUS, status);
      if ((status[17] && env.mem.reads_accepted[6] > swin_reads + 8) || waited > 2000000) break;
      env.wait_cycles(16);
      waited += 16;
    end
    if (!status[17]) tb_error("no estimation seen running before the reset");
    tb_info($sformatf(
            "reset with estimation running, %0d window reads since the first pair",
            env.mem.reads_accepted[6] - swin_reads
            ));
    reset_with_access(1'b0);
    expect_reg(REG_STATUS, 32'(NUM_SLOTS) << 4);
    reset_with_access(1'b1);
    expect_reg(REG_IRQ_ENABLE, 32'h15);
    expect_reg(REG_OUT_COUNT, 0);

    // Fresh stream, whose first output frame is again exempt from strict timing
    fst_model_strict_timing(0);
    env.wait_cycles(400);
    env.scoreboard.link.writes_checked = 0;
    env.scoreboard.link.pair_records = 0;
    env.sink.frames_done = 0;
    fields.clear();
    fields.pair_count = 0;
    fields.moving_records = 0;
    poster_over = 1'b0;
    env.stream_done = 1'b0;
    start_stream();
    run_checked();
    expect_moving();
  endtask

  task check_scenario(string kind);
    logic [31:0] value;
    case (kind)
      "occlusion_320": begin
        expect_moving();
        if (env.bidir_en && (fields.class_count[1] == 0 || fields.class_count[2] == 0))
          tb_error($sformatf(
                   "%0d covered and %0d uncovered blocks, both expected behind the sprites",
                   fields.class_count[1],
                   fields.class_count[2]
                   ));
        if (!env.bidir_en && fields.class_count[0] != fields.records_read)
          tb_error("a class other than normal without BIDIR_EN");
        if (env.bidir_en && (env.scoreboard.side_blocks[1] == 0 || env.scoreboard.side_blocks[2] == 0))
          tb_error("no output block took one side only");
      end
      "range_at", "range_beyond", "range_change_a", "range_change_b": expect_moving();
      "edge_720", "edge_400": begin
        expect_moving();
        if (env.mem.outside_reads != 0)
          tb_error($sformatf("%0d reads outside the buffers", env.mem.outside_reads));
        expect_reg(REG_ERR_STATUS, 0);
      end
      "modes_320": begin
        expect_moving();
        for (int p = 1; p <= 6; p++)
        if (env.scoreboard.policy_frames[p] == 0)
          tb_error($sformatf("no interpolated frame under policy %0d", p));
        for (int m = 2; m <= 5; m++)
        if (env.scoreboard.mode_blocks[m] == 0 && (m != 4 || env.cmf_en))
          tb_error($sformatf("no block used mode %0d", m));
        if (!env.cmf_en && env.scoreboard.mode_blocks[4] != 0)
          tb_error("cascaded median used without CMF_EN");
        if (env.scoreboard.bound_blocks == 0)
          tb_error("no forced median or soft-switching block beyond the two-row bound");
      end
      "swin_error", "field_read_error", "field_write_error": begin
        if (!fields.armed) tb_error("the error was never armed");
        check_error(ERR_EST, kind == "swin_error" ? 6 : kind == "field_read_error" ? 7 : 0,
                    kind == "field_write_error");
        check_pair_records(fields.arm_frame, 1'b1);
        check_pair_records(fields.arm_frame + 1, 1'b0);
      end
      "out_stall": begin
        expect_moving();
        tb_info($sformatf("%0d sink stalls of two lines while estimation ran", stalls_held));
        if (stalls_held < 2)
          tb_error($sformatf("only %0d line stalls while estimation ran", stalls_held));
      end
      "tile_error": begin
        expect_moving();
        check_error(ERR_TILE_READ, -1, 1'b0);
        read_reg(REG_ERR_FIRST, value);
        if (value[6:4] > 3) tb_error($sformatf("ERR_FIRST %08h: not a tile read", value));
      end
      "wide_3840": begin
        expect_moving();
        if (env.stride_of(3840) != 16384)
          tb_error($sformatf("stride %0d, 16384 intended", env.stride_of(3840)));
        if (env.scoreboard.mixed_vertical_frames == 0)
          tb_error("no output frame whose blocks have different vertical vectors");
      end
      "noise_cap": begin
        if (env.scoreboard.substituted_blocks[1] + env.scoreboard.substituted_blocks[2] == 0)
          tb_error("no block was substituted at the tile cap");
      end
      default: expect_moving();
    endcase
    if (kind != "tile_error" && kind != "swin_error" && kind != "field_read_error" &&
        kind != "field_write_error") begin
      read_reg(REG_ERR_STATUS, value);
      if (value != 0) tb_error($sformatf("ERR_STATUS %02h with no error injected", value));
    end
  endtask
endclass

// Full-size throughput runs on rendered 3840x2160 pairs. perf_me_4k measures one estimation
// and its traffic, perf_4k_vec the interpolated frames of a panned and a sprite pair.
class fst_test_perf_me extends fst_test_video;
  fst_field_monitor fields;
  longint unsigned est_start;
  longint unsigned est_done;
  longint unsigned tile_bytes[$];
  int unsigned moving[$];
  bit measuring;

  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  // Counters start once frame 0 is ingested, so they hold one ingest and one estimation
  virtual task before_post(int unsigned index);
    logic [31:0] stat, status;
    if (name != "perf_me_4k" || index != 1) return;
    forever begin
      read_reg(REG_FRAME_STAT, stat);
      read_reg(REG_STATUS, status);
      if (stat[31:16] == 16'(fst_model_frame_seq(0)) && !status[16]) break;
      env.wait_cycles(256);
    end
    write_ok(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_CNT_CLEAR));
    env.mem.field_reads.delete();
    measuring = 1'b1;
  endtask

  virtual task after_record(int unsigned number);
    logic [31:0] value;
    int unsigned count = 0;
    int vx, vy, mode, side, substitute;
    read_reg(REG_RD_BYTES_TILE, value);
    tile_bytes.push_back(value);
    for (int by = 0; by < 135; by++)
      for (int bx = 0; bx < 240; bx++)
        if (fst_model_out_block(
                number, bx, by, vx, vy, mode, side, substitute
            ) == FST_OK && (vx != 0 || vy != 0))
          count++;
    moving.push_back(count);
  endtask

  // Estimation busy from its first to its last cycle, sampled every few cycles
  task watch_estimation(int unsigned my_epoch);
    logic [31:0] status;
    logic [ 1:0] resp;
    while (!measuring && env.epoch == my_epoch) env.wait_cycles(16);
    while (env.epoch == my_epoch && est_done == 0) begin
      env.lite.read(REG_STATUS, status, resp);
      if (status[17] && est_start == 0) est_start = env.ctl.cycle;
      if (!status[17] && est_start != 0) est_done = env.ctl.cycle;
      env.wait_cycles(8);
    end
  endtask

  function string ratio(longint unsigned bytes, longint unsigned pixels, int unsigned places);
    longint unsigned scale = places == 3 ? 1000 : 100;
    longint unsigned value = (bytes * scale + pixels / 2) / pixels;
    return places == 3 ? $sformatf(
        "%0d.%03d", value / scale, value % scale
    ) : $sformatf(
        "%0d.%02d", value / scale, value % scale
    );
  endfunction

  task body();
    int unsigned my_epoch;
    string names[2];
    int unsigned pairs = (name == "perf_me_4k") ? 1 : 2;
    names = '{"testsrc2_pan_3840", "sprites_pan_3840"};
    frames(2 * pairs + 1, 3840, 2160, 1500);
    post_count = 2 * pairs;
    for (int unsigned p = 0; p < pairs; p++) begin
      if (!use_sequence(names[p], 0, 2 * p)) return;
      if (!use_sequence(names[p], 2, 2 * p + 1)) return;
    end
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.sink_stall_pct = 0;
    env.cfg.line_hold_pct = 0;
    env.cfg.ar_stall_pct = 0;
    env.cfg.aw_stall_pct = 0;
    env.cfg.w_stall_pct = 0;
    env.cfg.r_gap_pct = 0;
    env.cfg.stride_pad = 0;
    env.cfg.lite_stall_pct = 0;
    env.cfg.paced = 0;
    env.cfg.max_outputs = 16;
    env.cfg.min_checked = 2;
    env.cfg.min_pairs = 2 * pairs - 1;
    env.cfg.idle_limit = 20000000;
    gate_posts = 1'b0;
    strict = 1'b0;
    fields = new(env, env.scoreboard.link);
    monitor = fields;
    env.mem.observer = fields;
    env.apply_knobs();
    env.setup_stream();
    my_epoch = env.epoch;
    if (name == "perf_me_4k")
      fork
        watch_estimation(my_epoch);
      join_none
    run_video();
    if (name == "perf_me_4k") report_estimation();
    else report_interpolation();
  endtask

  // ID 7 reads of B's own fields come from the planner, not the estimator
  function longint unsigned planner_bytes();
    longint unsigned bytes = 0;
    int slot = fst_model_frame_slot(1);
    logic [AXI_ADDR_W-1:0] slot_base = env.cfg.ws_base + slot * WS_SLOT_SIZE;
    foreach (env.mem.field_reads[i])
    if (env.mem.field_reads[i] >= slot_base + WS_FWD_OFS &&
        env.mem.field_reads[i] < slot_base + WS_PREC_OFS)
      bytes += 64;
    return bytes;
  endfunction

  task report_estimation();
    logic [31:0] swin, field, prev, written, ingest;
    longint unsigned total;
    longint unsigned pixels = 64'd3840 * 2160;
    read_reg(REG_RD_BYTES_SWIN, swin);
    read_reg(REG_RD_BYTES_FIELD, field);
    read_reg(REG_RD_BYTES_PREV, prev);
    read_reg(REG_WR_BYTES, written);
    read_reg(REG_RD_BYTES_INGEST, ingest);
    total = longint'(swin) + field + prev + written;
    if (est_done == 0) begin
      tb_error("estimation of the pair never finished");
      return;
    end
    $display("PERF me_cycles %0d target 6500000", est_done - est_start);
    $display("PERF me_bytes swin %0d field %0d prev %0d write %0d", swin, field, prev, written);
    $display("PERF me_bytes_per_pixel %s target 1.500", ratio(total, pixels, 3));
    $display("PERF ingest_bytes_per_pixel %s", ratio(ingest, pixels, 3));
    $display("PERF planner_field_bytes %0d of the field bytes", planner_bytes());
    if (est_done - est_start > 6500000)
      tb_error($sformatf("estimation took %0d cycles", est_done - est_start));
    if (total * 2 > pixels * 3) tb_error($sformatf("estimation moved %0d bytes", total));
    // The planner's field reads of the next output frame also count on ID 7
    if (fields.pair_count != 1) tb_error($sformatf("%0d pair records", fields.pair_count));
  endtask

  task report_interpolation();
    longint unsigned frame_bytes = 64'd3840 * 2160 * 4;
    int unsigned measured[2] = '{0, 0};
    for (int i = 0; i + 1 < tile_bytes.size() && i < env.scoreboard.announced.size(); i++) begin
      fst_out_frame frame = env.scoreboard.announced[i];
      logic [31:0] flags = env.scoreboard.record_flags[i];
      logic [31:0] seq = env.scoreboard.record_seq[i];
      longint unsigned cycles = frame.last_cycle - frame.announce_cycle;
      longint unsigned bytes = tile_bytes[i+1] - tile_bytes[i];
      int pair;
      if (flags[OFLAG_LONE]) continue;
      if (seq == {16'(fst_model_frame_seq(1)), 16'(fst_model_frame_seq(0))}) pair = 0;
      else if (seq == {16'(fst_model_frame_seq(3)), 16'(fst_model_frame_seq(2))}) pair = 1;
      else continue;
      if (flags[OFLAG_NO_FIELD] || moving[i] == 0) begin
        tb_error($sformatf("output frame %0d used zero vectors (flags %02h)", i, flags));
        continue;
      end
      measured[pair]++;
      $display("PERF interp %s frame %0d phase %0d moving_blocks %0d cycles %0d target 3200000",
               pair == 0 ? "pan" : "sprites", i, env.scoreboard.record_phase[i], moving[i], cycles);
      $display("PERF interp %s frame %0d tile_reads %s frames target 2.50",
               pair == 0 ? "pan" : "sprites", i, ratio(bytes, frame_bytes, 2));
      if (cycles > 3200000) tb_error($sformatf("output frame %0d took %0d cycles", i, cycles));
      if (bytes * 2 > frame_bytes * 5)
        tb_error($sformatf("output frame %0d read %0d tile bytes", i, bytes));
    end
    if (measured[0] == 0 || measured[1] == 0)
      tb_error($sformatf(
               "interpolated frames measured: %0d of the pan, %0d of the sprites",
               measured[0],
               measured[1]
               ));
  endtask
endclass
