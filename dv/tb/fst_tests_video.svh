// Video tests on generated sequences and on posting, retiring and timestamp corner cases

// One rendered sequence, read from the generator's raw 120 Hz frames
class fst_video_sequence;
  string name;
  int unsigned width;
  int unsigned height;
  int unsigned frames120;
  int unsigned pixels[int unsigned][];

  // Reads sequence.txt, returns 0 when it is missing or unusable
  function bit open(string dir, string sequence_name);
    int fd;
    string line;
    int value;
    name = sequence_name;
    width = 0;
    height = 0;
    frames120 = 0;
    fd = $fopen({dir, "/", name, "/sequence.txt"}, "r");
    if (fd == 0) return 1'b0;
    forever begin
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "width %d", value) == 1) width = value;
      else if ($sscanf(line, "height %d", value) == 1) height = value;
      else if ($sscanf(line, "frames120 %d", value) == 1) frames120 = value;
    end
    $fclose(fd);
    return width != 0 && height != 0 && frames120 != 0;
  endfunction

  // Raw frames are little-endian 32-bit words
  function bit load(string dir, int unsigned index);
    int fd;
    int unsigned count = width * height;
    if (pixels.exists(index)) return 1'b1;
    fd = $fopen($sformatf("%s/%s/f120_%03d.raw", dir, name, index), "rb");
    if (fd == 0) return 1'b0;
    pixels[index] = new[count];
    for (int unsigned i = 0; i < count; i++) begin
      int b0 = $fgetc(fd);
      int b1 = $fgetc(fd);
      int b2 = $fgetc(fd);
      int b3 = $fgetc(fd);
      if (b3 < 0) begin
        $fclose(fd);
        return 1'b0;
      end
      pixels[index][i] = {8'(b3), 8'(b2), 8'(b1), 8'(b0)} & 32'h3FFF_FFFF;
    end
    $fclose(fd);
    return 1'b1;
  endfunction
endclass

// Memory observer that also checks each ingested frame's workspace as a whole
class fst_ingest_monitor extends fst_mem_observer;
  fst_env env;
  fst_model_link link;
  int unsigned ingest_index;
  bit written[int unsigned][int unsigned];
  int unsigned frames_checked;
  int unsigned lines_checked;

  function new(fst_env env, fst_model_link link);
    this.env  = env;
    this.link = link;
  endfunction

  function void on_read_error(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, bit persistent);
    link.on_read_error(id, addr, persistent);
  endfunction

  function void on_preload(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16]);
    link.on_preload(addr, line16);
  endfunction

  function void on_write(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16], logic [1:0] resp);
    int unsigned slot, offset;
    link.on_write(addr, line16, resp);
    if (addr < env.cfg.ws_base || addr >= env.cfg.ws_base + NUM_SLOTS * WS_SLOT_SIZE) return;
    slot   = (addr - env.cfg.ws_base) / WS_SLOT_SIZE;
    offset = (addr - env.cfg.ws_base) % WS_SLOT_SIZE;
    if (offset >= WS_FWD_OFS) return;
    written[slot][offset] = 1'b1;

    // The frame record goes last, so both of its lines close the frame
    if (written[slot].exists(WS_FREC_OFS) && written[slot].exists(WS_FREC_OFS + 64)) begin
      check_frame(ingest_index, slot);
      written.delete(slot);
      ingest_index++;
    end
  endfunction

  // Every luma, statistics, static-map and record line present and equal to the model
  function void check_frame(int unsigned index, int unsigned slot);
    int unsigned w = env.cfg.width[index];
    int unsigned h = env.cfg.height[index];
    int unsigned luma_pitch = (w / 2 + 63) / 64 * 64;
    int unsigned stat_pitch = (2 * (w / 16) + 63) / 64 * 64;
    int unsigned block_rows = (h + 15) / 16;
    int unsigned offsets[$];
    int unsigned errors = 0;
    logic [AXI_ADDR_W-1:0] slot_base = env.cfg.ws_base + slot * WS_SLOT_SIZE;

    if (index >= env.cfg.num_frames) begin
      tb_error($sformatf("frame record written for frame %0d, beyond the posted frames", index));
      return;
    end
    if (fst_model_frame_slot(int'(index)) != int'(slot))
      tb_error($sformatf(
               "frame %0d wrote its record in slot %0d, model has slot %0d",
               index,
               slot,
               fst_model_frame_slot(
                   int'(index)
               )
               ));
    for (int unsigned v = 0; v < h / 2; v++)
    for (int unsigned u = 0; u < luma_pitch; u += 64)
    offsets.push_back(WS_LUMA_OFS + v * luma_pitch + u);
    for (int unsigned by = 0; by < block_rows; by++) begin
      for (int unsigned u = 0; u < stat_pitch; u += 64)
      offsets.push_back(WS_BSTAT_OFS + by * stat_pitch + u);
      offsets.push_back(WS_SMAP_OFS + by * 64);
    end
    offsets.push_back(WS_FREC_OFS);
    offsets.push_back(WS_FREC_OFS + 64);

    foreach (offsets[i]) begin
      int unsigned expected[16];
      if (!written[slot].exists(offsets[i])) begin
        if (errors++ < 4)
          tb_error($sformatf("frame %0d: workspace line %06h never written", index, offsets[i]));
        continue;
      end
      if (fst_model_expected_line(int'(index), offsets[i], expected) != FST_OK) begin
        if (errors++ < 4)
          tb_error($sformatf("frame %0d: model has no line at %06h", index, offsets[i]));
        continue;
      end
      for (int k = 0; k < 16; k++) begin
        logic [31:0] seen = env.mem.read_word(slot_base + offsets[i] + 4 * k);
        if (seen != expected[k]) begin
          if (errors++ < 4)
            tb_error($sformatf(
                     "frame %0d: workspace %06h word %0d is %08h, model %08h",
                     index,
                     offsets[i],
                     k,
                     seen,
                     expected[k]
                     ));
          break;
        end
      end
      lines_checked++;
    end
    if (written[slot].size() != offsets.size())
      tb_error($sformatf(
               "frame %0d: %0d distinct lines written in its slot, %0d expected",
               index,
               written[slot].size(),
               offsets.size()
               ));
    frames_checked++;
  endfunction
endclass

// Frames from a generated sequence or the env's pattern, posted paced by the output timeline
class fst_test_video extends fst_test;
  string seq_dir = "build/tb/seq";
  fst_video_sequence sequences[string];
  fst_ingest_monitor monitor;

  // Frame sources: sequence name and 120 Hz index per input frame, or the env's pattern
  string source_name[];
  int unsigned source_index[];

  // Posting
  int unsigned post_count;
  int lead = 3;
  bit gate_posts = 1'b1;
  bit check_stats = 1'b0;
  int unsigned reuse_ring = 0;
  int unsigned reuse_step = 0;
  bit strict = 1'b1;

  // Results
  int unsigned stats_checked;
  bit poster_over;
  int unsigned model_flags[int unsigned];

  function new(string name, fst_env env);
    super.new(name, env);
    void'($value$plusargs("SEQ_DIR=%s", seq_dir));
  endfunction

  // Sequence frames, loading each sequence once
  function bit use_sequence(string sequence_name, int unsigned index, int unsigned frame);
    if (!sequences.exists(sequence_name)) begin
      fst_video_sequence sequence_file = new();
      if (!sequence_file.open(seq_dir, sequence_name)) begin
        tb_error($sformatf("sequence %s not found under %s", sequence_name, seq_dir));
        return 1'b0;
      end
      sequences[sequence_name] = sequence_file;
    end
    if (index >= sequences[sequence_name].frames120) begin
      tb_error($sformatf("sequence %s has no frame %0d", sequence_name, index));
      return 1'b0;
    end
    if (!sequences[sequence_name].load(seq_dir, index)) begin
      tb_error($sformatf("frame %0d of sequence %s not readable", index, sequence_name));
      return 1'b0;
    end
    source_name[frame]  = sequence_name;
    source_index[frame] = index;
    return 1'b1;
  endfunction

  // Frame list at one size, with every frame from the env's pattern until a sequence is set
  function void frames(int unsigned count, int unsigned w, int unsigned h, int unsigned period,
                       longint unsigned first_pts = 90000);
    env.cfg.uniform(count, w, h, period, first_pts);
    source_name  = new[count];
    source_index = new[count];
    post_count   = count;
  endfunction

  function void frame_pixels(int unsigned index, ref int unsigned pixels[]);
    if (source_name[index] == "")
      env.make_frame(index, env.cfg.width[index], env.cfg.height[index], pixels);
    else pixels = sequences[source_name[index]].pixels[source_index[index]];
  endfunction

  function int unsigned buffer_of(int unsigned index);
    if (reuse_step != 0) return env.cfg.buffer_base + (index % reuse_ring) * reuse_step;
    return env.buffer_of(index);
  endfunction

  function void install_monitor();
    monitor = new(env, env.scoreboard.link);
    env.mem.observer = monitor;
  endfunction

  // Same steps as the env's post, with this test's pixels and buffers
  task post_video(int unsigned index, int unsigned my_epoch, output logic [1:0] resp);
    int unsigned pixels[];
    int unsigned base = buffer_of(index);
    int unsigned stride = env.stride_of(env.cfg.width[index]);
    logic [31:0] data;

    frame_pixels(index, pixels);
    env.mem.preload_frame(base, stride, env.cfg.width[index], env.cfg.height[index], pixels);
    env.mem.register_buffer(base, stride, env.cfg.width[index], env.cfg.height[index]);

    if (env.cfg.width[index] != env.current_width ||
        env.cfg.height[index] != env.current_height) begin
      write_ok(REG_FRAME_SIZE, {4'd0, 12'(env.cfg.height[index]), 4'd0, 12'(env.cfg.width[index])});
      env.current_width  = env.cfg.width[index];
      env.current_height = env.cfg.height[index];
    end
    if (env.cfg.in_period[index] != env.current_in_period) begin
      write_ok(REG_IN_PERIOD, env.cfg.in_period[index]);
      env.current_in_period = env.cfg.in_period[index];
    end
    if (env.cfg.pts_gap[index] != env.current_pts_gap) begin
      write_ok(REG_PTS_GAP, env.cfg.pts_gap[index]);
      env.current_pts_gap = env.cfg.pts_gap[index];
    end
    if (env.epoch != my_epoch) return;
    write_ok(REG_DESC_BASE, base);
    write_ok(REG_DESC_STRIDE, stride);
    write_ok(REG_DESC_PTS_LO, env.cfg.pts[index][31:0]);
    write_ok(REG_DESC_PTS_HI, 32'(env.cfg.pts[index][32]));

    forever begin
      env.lite.read(REG_QUEUE_STATUS, data, resp);
      if (env.epoch != my_epoch) return;
      if (data[2:0] < QUEUE_DEPTH) break;
      env.wait_cycles(64);
    end
    fst_model_queue_level(int'(data[2:0]));
    env.hooks.before_post(index);
    env.reg_write(REG_DESC_POST, 32'h0, resp);
    tb_debug($sformatf(
             "posted frame %0d at %08h pts %09h resp %0d", index, base, env.cfg.pts[index], resp));
  endtask

  // Newest ingested frame against the model, once its ingest is over
  task check_frame_stat(int unsigned index);
    logic [31:0] stat, sad, again, status;
    int unsigned flags, frame_sad;
    int seq = fst_model_frame_seq(int'(index));
    int unsigned spent = 0;
    forever begin
      read_reg(REG_FRAME_STAT, stat);
      read_reg(REG_STATUS, status);
      if (stat[31:16] == 16'(seq) && !status[16]) break;
      if (spent > 2000000) begin
        tb_error($sformatf(
                 "FRAME_STAT %08h: frame %0d (sequence %0d) never ingested", stat, index, seq));
        return;
      end
      env.wait_cycles(64);
      spent += 64;
    end
    read_reg(REG_FRAME_SAD, sad);
    read_reg(REG_FRAME_STAT, again);
    if (again != stat) begin
      tb_error($sformatf("FRAME_STAT moved from %08h to %08h with no frame posted", stat, again));
      return;
    end
    if (fst_model_frame_stat(int'(index), flags, frame_sad) != FST_OK) begin
      tb_error($sformatf("model has no statistics for frame %0d", index));
      return;
    end
    model_flags[index] = flags;
    if (stat[3:0] != flags[3:0] || sad != frame_sad)
      tb_error($sformatf(
               "frame %0d: FRAME_STAT flags %01h FRAME_SAD %0d, model %01h %0d",
               index,
               stat[3:0],
               sad,
               flags[3:0],
               frame_sad
               ));
    tb_info($sformatf("frame %0d: flags %01h frame SAD %0d", index, stat[3:0], sad));
    stats_checked++;
  endtask

  task video_poster(int unsigned my_epoch);
    post_frames(my_epoch);
    poster_over = 1'b1;
  endtask

  task post_frames(int unsigned my_epoch);
    for (int unsigned index = 0; index < post_count; index++) begin
      logic [1:0] resp;
      // A decoder delivers each frame a few input periods ahead of its output time
      if (gate_posts)
        while (int'(index) - lead > fst_model_out_a_index() && env.epoch == my_epoch && !env.stream_done)
        env.wait_cycles(32);
      if (reuse_ring != 0 && index >= reuse_ring) begin
        logic [31:0] retired;
        forever begin
          env.lite.read(REG_RETIRE_COUNT, retired, resp);
          if (retired > index - reuse_ring || env.epoch != my_epoch || env.stream_done) break;
          env.wait_cycles(64);
        end
        tb_info($sformatf(
                "frame %0d reuses the buffer of frame %0d (RETIRE_COUNT %0d)",
                index,
                index - reuse_ring,
                retired
                ));
      end
      if (check_stats && index > 0) check_frame_stat(index - 1);
      if (env.epoch != my_epoch || env.stream_done) return;
      post_video(index, my_epoch, resp);
      if (env.epoch != my_epoch) return;
      if (resp !== RESP_OKAY) tb_error($sformatf("post of frame %0d answered %0d", index, resp));
      env.posted++;
    end
    if (check_stats) check_frame_stat(post_count - 1);
    env.posting_done = 1;
  endtask

  // Strict timing from the second output frame on, because the first one starts as soon as
  // frame 0 is ingested, before frame 1 can be
  virtual task after_record(int unsigned number);
    if (number == 0 && strict) fst_model_strict_timing(1);
  endtask

  task run_video();
    int unsigned my_epoch = env.epoch;
    write_ok(REG_CTRL, 32'h1 << CTRL_ENABLE);
    fork
      video_poster(my_epoch);
      env.scoreboard.recorder(my_epoch);
    join_none
    while (!env.stream_done && env.epoch == my_epoch) env.wait_cycles(64);
    for (int i = 0; i < 40000 && !poster_over && env.epoch == my_epoch; i++) env.wait_cycles(64);
    if (env.epoch != my_epoch) return;
    if (!poster_over) tb_error("posting thread still waiting at the end of the stream");
    env.finish_stream();
    fst_model_strict_timing(0);
    tb_info($sformatf(
            "workspace: %0d frames ingested, %0d lines compared",
            monitor.frames_checked,
            monitor.lines_checked
            ));
    if (monitor.frames_checked == 0) tb_error("no ingested frame's workspace was checked");
  endtask

  // Records whose A is the given frame
  function int unsigned outputs_with_a(int unsigned index);
    int unsigned count = 0;
    int seq = fst_model_frame_seq(int'(index));
    foreach (env.scoreboard.record_seq[i])
    if (env.scoreboard.record_seq[i][15:0] == 16'(seq)) count++;
    return count;
  endfunction

  // An interrupt bit alone enabled drives o_irq, and its W1C drops it
  task check_irq_line(int unsigned bit_number);
    write_ok(REG_IRQ_ENABLE, 32'h1 << bit_number);
    env.wait_cycles(3);
    if (env.lite.vif.irq !== 1'b1)
      tb_error($sformatf(
               "o_irq %b with IRQ_STATUS bit %0d pending and enabled", env.lite.vif.irq, bit_number
               ));
    write_ok(REG_IRQ_STATUS, 32'h1 << bit_number);
    env.wait_cycles(3);
    if (env.lite.vif.irq !== 1'b0)
      tb_error($sformatf("o_irq %b after W1C of IRQ_STATUS bit %0d", env.lite.vif.irq, bit_number));
  endtask
endclass

// Sequence frames at their timestamps, through zero-vector blending to 120 Hz
class fst_test_video_blend extends fst_test_video;
  int unsigned rate;
  string sequence_name;

  // Named blend_RATE_WIDTH
  function new(string name, fst_env env);
    super.new(name, env);
    rate = name.substr(6, 7).atoi();
    if (name.substr(9, 11) == "320")
      sequence_name = rate == 24 ? "sprites_320" : "testsrc2_frac_320";
    else sequence_name = rate == 24 ? "mandelbrot_int_640" : "testsrc2_frac_640";
  endfunction

  task body();
    int unsigned step = 120 / rate;
    int unsigned period = 90000 / rate;
    int unsigned count;
    int unsigned seen[int unsigned];
    fst_video_sequence sequence_file = new();

    if (!sequence_file.open(seq_dir, sequence_name)) begin
      tb_error($sformatf("sequence %s not found under %s", sequence_name, seq_dir));
      return;
    end
    count = (sequence_file.frames120 - 1) / step + 1;
    frames(count, sequence_file.width, sequence_file.height, period);
    for (int unsigned i = 0; i < count; i++) begin
      if (!use_sequence(sequence_name, i * step, i)) return;
      env.cfg.pts[i] = 90000 + i * step * 750;
    end
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.sink_stall_pct = $urandom_range(40, 10);
    env.cfg.line_hold_pct = $urandom_range(10, 1);
    env.cfg.min_checked = (count - 2) * step + 1;
    env.cfg.idle_limit = 400000 + sequence_file.width * sequence_file.height * 4;
    install_monitor();
    env.apply_knobs();
    env.setup_stream();
    run_video();

    foreach (env.scoreboard.phases[i]) seen[env.scoreboard.phases[i]] = 1;
    for (int unsigned k = 1; k < step; k++)
      if (!seen.exists(k * 65536 / step)) tb_error($sformatf("phase %0d/%0d never shown", k, step));
    foreach (seen[phase])
      if (((phase * step + 32768) / 65536) * 65536 / step != phase)
        tb_error($sformatf("phase %0d is not a multiple of 1/%0d", phase, step));
    if (env.scoreboard.hold_frames != 1)
      tb_error($sformatf(
               "%0d held output frames, only the first expected", env.scoreboard.hold_frames));
    if (env.scoreboard.pair_frames < (count - 2) * (step - 1))
      tb_error($sformatf("only %0d interpolated frames", env.scoreboard.pair_frames));
    tb_info($sformatf(
            "%s at %0d Hz: %0d input frames, %0d output frames compared (%0d interpolated)",
            sequence_name,
            rate,
            count,
            env.sink.frames_done,
            env.scoreboard.pair_frames
            ));
  endtask
endclass

// Every workspace write and the frame statistics of each ingested frame
class fst_test_video_ingest extends fst_test_video;
  string kind;
  int unsigned size;

  // Named ingest_KIND_WIDTH
  function new(string name, fst_env env);
    super.new(name, env);
    kind = name.substr(7, name.len() - 5);
    size = name.substr(name.len() - 3, name.len() - 1).atoi();
  endfunction

  task body();
    string first, second;
    int unsigned count, cut = 0;
    fst_video_sequence sequence_file = new();
    logic [31:0] value;

    first  = (size == 320) ? "testsrc2_int_320" : "testsrc2_frac_640";
    second = (size == 320) ? "mandelbrot_frac_320" : "mandelbrot_int_640";
    if (kind == "still") first = (size == 320) ? "sprites_320" : "sprites_640";
    if (!sequence_file.open(seq_dir, first)) begin
      tb_error($sformatf("sequence %s not found under %s", first, seq_dir));
      return;
    end
    count = (kind == "pan") ? 8 : 6;
    frames(count, sequence_file.width, sequence_file.height, 1500);
    case (kind)
      "still": for (int unsigned i = 0; i < count; i++) if (!use_sequence(first, 0, i)) return;
      "pan":   for (int unsigned i = 0; i < count; i++) if (!use_sequence(first, 2 * i, i)) return;
      default: begin
        cut = count / 2;
        for (int unsigned i = 0; i < count; i++)
        if (!use_sequence(i < cut ? first : second, 2 * (i % cut), i)) return;
      end
    endcase
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.ar_stall_pct = $urandom_range(30, 10);
    env.cfg.aw_stall_pct = $urandom_range(30, 10);
    env.cfg.w_stall_pct = $urandom_range(30, 10);
    env.cfg.r_gap_pct = $urandom_range(20, 5);
    env.cfg.min_checked = count;
    env.cfg.idle_limit = 400000 + sequence_file.width * sequence_file.height * 4;
    gate_posts = 1'b0;
    check_stats = 1'b1;
    strict = 1'b0;
    install_monitor();
    env.apply_knobs();
    env.setup_stream();
    run_video();

    if (stats_checked != count)
      tb_error($sformatf("statistics of %0d of %0d frames checked", stats_checked, count));
    if (monitor.frames_checked != count)
      tb_error($sformatf("workspace of %0d of %0d frames checked", monitor.frames_checked, count));

    // Scene cuts as the model sees them, which must match the premise of the test
    for (int unsigned i = 1; i < count; i++) begin
      bit expected_cut = (kind == "scene_cut" && i == cut);
      if (model_flags.exists(i) && model_flags[i][2] != expected_cut)
        tb_error($sformatf("model scene-cut flag %0b for frame %0d", model_flags[i][2], i));
      if (model_flags.exists(i) && !model_flags[i][1])
        tb_error($sformatf("frame %0d has no valid previous plane in the model", i));
    end
    if (kind == "still" && model_flags.exists(count - 1) && !model_flags[count-1][3])
      tb_error("a still frame is not marked as a repeat by the model");

    // Counters and status once the block is quiet
    write_ok(REG_CTRL, 32'h0);
    env.wait_cycles(2000);
    fst_model_settle();
    read_reg(REG_WR_BYTES, value);
    read_reg(REG_RD_BYTES_INGEST, value);
    read_reg(REG_RD_BYTES_PREV, value);
    read_reg(REG_ERR_STATUS, value);
    if (value != 0) tb_error($sformatf("ERR_STATUS %02h", value));
    read_reg(REG_IRQ_STATUS, value);
    if (value[IRQ_SCENE_CUT] != (kind == "scene_cut"))
      tb_error($sformatf("IRQ_STATUS.SCENE_CUT %0b", value[IRQ_SCENE_CUT]));
    if (kind == "scene_cut") check_irq_line(IRQ_SCENE_CUT);
  endtask
endclass

// Posting stops after frame N: frame N is shown alone, N - 1 retires and N does not
class fst_test_video_pause extends fst_test_video;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    int unsigned count = 6;
    int unsigned tail = 8;
    int unsigned last_seq;
    logic [31:0] retired, status;
    frames(count + 2, 160, 96, 3000);
    post_count = count;
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.sink_stall_pct = $urandom_range(30, 5);
    // Up to the last frame as A, then a run of repeats
    env.cfg.max_outputs = (count - 1) * 4 + 1 + tail;
    env.cfg.min_checked = env.cfg.max_outputs;
    install_monitor();
    env.apply_knobs();
    env.setup_stream();
    run_video();

    last_seq = 32'(fst_model_frame_seq(int'(count) - 1));
    if (env.scoreboard.records < env.cfg.max_outputs)
      tb_error($sformatf(
               "%0d output frames, %0d expected", env.scoreboard.records, env.cfg.max_outputs));
    for (int unsigned i = env.scoreboard.records - tail; i < env.scoreboard.records; i++) begin
      logic [31:0] flags = env.scoreboard.record_flags[i];
      logic [31:0] seq = env.scoreboard.record_seq[i];
      if (!flags[OFLAG_LONE] || !flags[OFLAG_HOLD] || seq != {16'(last_seq), 16'(last_seq)})
        tb_error($sformatf(
                 "output frame %0d after the pause: flags %02h seq %08h, expected frame %0d alone and held",
                 i,
                 flags,
                 seq,
                 count - 1
                 ));
    end

    // The frame before the last retires, the last one stays
    env.wait_cycles(5000);
    read_reg(REG_RETIRE_COUNT, retired);
    read_reg(REG_STATUS, status);
    if (retired != count - 1)
      tb_error($sformatf("RETIRE_COUNT %0d after the pause, expected %0d", retired, count - 1));
    if (status[15:8] != 1)
      tb_error($sformatf("STATUS shows %0d unretired descriptors, expected 1", status[15:8]));
  endtask
endclass

// Four adjacent 16 KB buffers, each refilled with new content once its frame retired
class fst_test_video_reuse extends fst_test_video;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    int unsigned count = 12;
    frames(count, 64, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.stride_pad = 0;
    reuse_ring = 4;
    reuse_step = 16384;
    strict = 1'b0;
    lead = 2;
    env.cfg.min_checked = (count - 2) * 4;
    install_monitor();
    env.apply_knobs();
    env.setup_stream();
    run_video();

    for (int unsigned i = 4; i < count - 1; i++)
      if (!env.scoreboard.seen.exists(fst_model_frame_seq(int'(i))))
        tb_error($sformatf("frame %0d, posted into a reused buffer, was never shown", i));
    if (env.scoreboard.pair_frames < (count - 2) * 3)
      tb_error($sformatf("only %0d interpolated frames", env.scoreboard.pair_frames));
  endtask
endclass

// A forward timestamp jump past PTS_GAP and a backward step in one stream
class fst_test_video_pts_gap extends fst_test_video;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    int unsigned count = 12;
    int unsigned jump = 5;
    int unsigned back = 9;
    logic [31:0] value;
    frames(count, 128, 64, 3000);
    for (int unsigned i = jump; i < count; i++) env.cfg.pts[i] += 200000;
    // Frame 9 lands 1000 ticks before frame 8, the rest keep their spacing from it
    for (int unsigned i = back; i < count; i++) env.cfg.pts[i] -= 4000;
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = (count - 2) * 4;
    install_monitor();
    env.apply_knobs();
    env.setup_stream();
    run_video();

    // One input period of output per frame, across the jump and the step back
    for (int unsigned i = 1; i + 2 < count; i++)
      if (outputs_with_a(i) != 4)
        tb_error($sformatf("%0d output frames with frame %0d as A, expected 4", outputs_with_a(i), i
                 ));
    for (int unsigned i = 1; i + 1 < count; i++) begin
      int unsigned lo0, hi0, lo1, hi1;
      void'(fst_model_frame_pts(int'(i) - 1, lo0, hi0));
      void'(fst_model_frame_pts(int'(i), lo1, hi1));
      if (lo1 - lo0 != 3000)
        tb_error($sformatf("model placed frame %0d %0d ticks after the one before", i, lo1 - lo0));
    end

    read_reg(REG_IRQ_STATUS, value);
    if (!value[IRQ_DISCONT]) tb_error("IRQ_STATUS.DISCONT clear after a jump past PTS_GAP");
    if (!value[IRQ_ERROR]) tb_error("IRQ_STATUS.ERROR clear after a backward timestamp");
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_PTS);
    expect_reg(REG_ERR_FIRST, 32'h8000_0000 | ERR_PTS, 32'h8000_00FF);
    expect_reg(REG_ERR_ADDR, 0);
    check_irq_line(IRQ_DISCONT);
  endtask
endclass
