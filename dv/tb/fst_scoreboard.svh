// Scoreboard: output frame records and pixels against the reference model
typedef class fst_env;

class fst_scoreboard;
  fst_env env;
  fst_model_link link;

  // Output frame records
  int unsigned records;
  int unsigned lone_frames;
  int unsigned hold_frames;
  int unsigned pair_frames;
  int unsigned records_missed;
  int unsigned phases[$];
  int unsigned record_flags[$];
  int unsigned record_phase[$];
  int unsigned record_seq[$];
  int unsigned seen_b[int unsigned];
  int unsigned seen[int unsigned];
  fst_out_frame announced[$];

  // Plans of the interpolated frames, from the model
  int unsigned undefined_pixels;
  int unsigned planned_frames;
  int unsigned moving_blocks;
  int unsigned mode_blocks[10];
  int unsigned side_blocks[3];
  int unsigned substituted_blocks[3];
  int unsigned bound_blocks;
  int unsigned mixed_vertical_frames;
  int unsigned policy_frames[8];

  function new(fst_env env);
    this.env = env;
    link = new();
  endfunction

  function void clear();
    records = 0;
    lone_frames = 0;
    hold_frames = 0;
    pair_frames = 0;
    records_missed = 0;
    phases.delete();
    record_flags.delete();
    record_phase.delete();
    record_seq.delete();
    seen_b.delete();
    seen.delete();
    announced.delete();
    undefined_pixels = 0;
    planned_frames = 0;
    moving_blocks = 0;
    mode_blocks = '{default: 0};
    side_blocks = '{default: 0};
    substituted_blocks = '{default: 0};
    bound_blocks = 0;
    mixed_vertical_frames = 0;
    policy_frames = '{default: 0};
  endfunction

  // Tallies what the model planned for one output frame, so tests can show their premise
  function void tally_plan(int unsigned number, int unsigned size, int unsigned policy);
    int unsigned columns = size[11:0] / 16;
    int unsigned rows = (size[27:16] + 15) / 16;
    int vx, vy, mode, side, substitute;
    int first_vy = 0;
    bit mixed = 1'b0;
    bit any = 1'b0;
    for (int by = 0; by < int'(rows); by++)
    for (int bx = 0; bx < int'(columns); bx++) begin
      if (fst_model_out_block(number, bx, by, vx, vy, mode, side, substitute) != FST_OK) return;
      if (!any) first_vy = vy;
      any = 1'b1;
      if (vy != first_vy) mixed = 1'b1;
      if (vx != 0 || vy != 0) moving_blocks++;
      if (mode >= 0 && mode < 10) mode_blocks[mode]++;
      if (side >= 0 && side < 3) side_blocks[side]++;
      if (substitute >= 0 && substitute < 3) substituted_blocks[substitute]++;
      // A forced median or soft-switching block beyond the two-row bound falls back to mode 1
      if (policy >= 2 && policy <= 5 && mode == 1) bound_blocks++;
    end
    if (!any) return;
    planned_frames++;
    policy_frames[policy]++;
    if (mixed) mixed_vertical_frames++;
  endfunction

  function void report_plans();
    tb_info($sformatf(
            "plans: %0d frames, %0d moving blocks, modes %0d/%0d/%0d/%0d/%0d, side A %0d B %0d, substituted left %0d zero %0d, %0d frames with mixed vertical vectors",
            planned_frames,
            moving_blocks,
            mode_blocks[1],
            mode_blocks[2],
            mode_blocks[3],
            mode_blocks[4],
            mode_blocks[5],
            side_blocks[1],
            side_blocks[2],
            substituted_blocks[1],
            substituted_blocks[2],
            mixed_vertical_frames
            ));
  endfunction

  // Waits until the frames the next output needs have been ingested, so it finds its pair
  task pace(int unsigned my_epoch);
    int need;
    int need_seq;
    logic [31:0] stat, status;
    logic [1:0] resp;
    int unsigned spent = 0;
    need = fst_model_out_a_index() + 2;
    while (need >= int'(env.posted) && !env.posting_done && spent < 2000 && env.epoch == my_epoch) begin
      env.wait_cycles(32);
      spent += 32;
    end
    if (need >= int'(env.posted)) need = int'(env.posted) - 1;
    need_seq = fst_model_frame_seq(need);
    while (spent < env.cfg.pace_limit && env.epoch == my_epoch) begin
      env.lite.read(REG_FRAME_STAT, stat, resp);
      env.lite.read(REG_STATUS, status, resp);
      if (need_seq >= 0 && 16'(stat[31:16] - 16'(need_seq)) < 16'h8000 && !status[17] && !status[16])
        break;
      env.wait_cycles(16);
      spent += 16;
    end
    env.wait_cycles(32);
  endtask

  task dump_status();
    logic [31:0] value;
    logic [1:0] resp;
    string text = "";
    logic [CSR_ADDR_W-1:0] regs[$] = '{
        REG_CTRL,
        REG_STATUS,
        REG_QUEUE_STATUS,
        REG_RETIRE_COUNT,
        REG_IRQ_STATUS,
        REG_ERR_STATUS,
        REG_ERR_FIRST,
        REG_ERR_ADDR,
        REG_FRAME_STAT,
        REG_OUT_COUNT,
        REG_RD_BYTES_TILE,
        REG_RD_BYTES_INGEST,
        REG_WR_BYTES
    };
    foreach (regs[i]) begin
      env.lite.read(regs[i], value, resp);
      text = {text, $sformatf(" %03h=%08h", regs[i], value)};
    end
    tb_info($sformatf("registers:%s", text));
    tb_info($sformatf(
            "sink: %0d frames, waiting %0d, tvalid %0b tready %0b",
            env.sink.frames_done,
            env.sink.expected.size(),
            env.sink.vif.tvalid,
            env.sink.vif.tready
            ));
  endtask

  // Output frame records: one model step and one expected frame per started output frame
  task recorder(int unsigned my_epoch);
    logic [31:0] count, seq, phase, flags, size;
    logic [1:0] resp;
    int unsigned expected_seq_a, expected_seq_b, expected_phase, expected_flags, expected_size;
    int result;
    int unsigned policy;
    longint unsigned progress = env.ctl.cycle;

    while (env.epoch == my_epoch && !env.stream_done) begin
      // Interrupt first, with a poll as fallback
      for (int i = 0; i < 256 && !env.lite.vif.irq; i++) @(posedge env.ctl.clk);
      if (env.epoch != my_epoch) return;
      env.reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_OUT_FRAME, resp);
      env.lite.read(REG_OUT_COUNT, count, resp);
      if (env.epoch != my_epoch) return;
      if (count == records) begin
        if (env.ctl.cycle - progress > env.cfg.idle_limit && !env.stream_done) begin
          tb_error($sformatf("no output frame started for a long time after frame %0d", records));
          dump_status();
          env.stream_done = 1;
        end
        continue;
      end
      progress = env.ctl.cycle;
      if (count != records + 1) begin
        tb_error($sformatf(
                 "output frame records %0d to %0d were overwritten before they were read",
                 records,
                 count - 2
                 ));
        records_missed += count - records - 1;
      end
      env.lite.read(REG_OUT_SEQ, seq, resp);
      env.lite.read(REG_OUT_PHASE, phase, resp);
      env.lite.read(REG_OUT_FLAGS, flags, resp);
      env.lite.read(REG_OUT_SIZE, size, resp);
      if (env.epoch != my_epoch) return;
      if (records_missed != 0) begin
        env.stream_done = 1;
        break;
      end

      result = fst_model_out_start(flags, expected_seq_a, expected_seq_b, expected_phase,
                                   expected_flags, expected_size);
      if (result != FST_OK)
        tb_error($sformatf(
                 "output frame %0d: model finds the observed flags %02h inconsistent: %s",
                 records,
                 flags,
                 fst_model_last_error()
                 ));
      if (seq != {16'(expected_seq_b), 16'(expected_seq_a)} || phase != expected_phase ||
          flags != expected_flags || size != expected_size)
        tb_error($sformatf(
                 "output frame %0d record: seq %08h phase %04h flags %02h size %08h, model %04h%04h %04h %02h %08h",
                 records,
                 seq,
                 phase,
                 flags,
                 size,
                 expected_seq_b,
                 expected_seq_a,
                 expected_phase,
                 expected_flags,
                 expected_size
                 ));
      tb_debug($sformatf(
               "output frame %0d: A %0d B %0d phase %0d flags %02h size %0dx%0d",
               records,
               seq[15:0],
               seq[31:16],
               phase,
               flags,
               size[11:0],
               size[27:16]
               ));
      if (fst_model_out_count() != count)
        tb_error($sformatf("OUT_COUNT %0d, model %0d", count, fst_model_out_count()));

      if (flags[OFLAG_LONE]) lone_frames++;
      else pair_frames++;
      if (flags[OFLAG_HOLD]) hold_frames++;
      if (!flags[OFLAG_LONE]) phases.push_back(phase[15:0]);
      record_flags.push_back(flags);
      record_phase.push_back(phase);
      record_seq.push_back(seq);
      seen_b[seq[31:16]] = 1;
      seen[seq[31:16]] = 1;
      seen[seq[15:0]] = 1;
      records++;

      policy = env.mode_ctrl_written[2:0];
      env.hooks.after_record(records - 1);
      if (env.cfg.paced) pace(my_epoch);
      if (env.epoch != my_epoch) return;
      announce(records - 1, expected_size);
      if (!flags[OFLAG_LONE]) tally_plan(records - 1, expected_size, policy);

      if (records >= env.cfg.max_outputs || fst_model_out_a_index() >= int'(env.cfg.num_frames) - 2)
        env.stream_done = 1;
    end
  endtask

  // Hands the expected frame to the env.sink
  function void announce(int unsigned number, int unsigned size);
    fst_out_frame frame = new();
    frame.index = number;
    frame.width = size[11:0];
    frame.height = size[27:16];
    frame.check_pixels = env.cfg.check_pixels;
    frame.announce_cycle = env.sink.cycle;
    if (env.cfg.check_pixels) begin
      frame.expected = new[frame.width * frame.height];
      for (int y = 0; y < int'(frame.height); y++)
      for (int x = 0; x < int'(frame.width); x++) begin
        frame.expected[y*frame.width+x] = fst_model_out_pixel(number, x, y);
        if (frame.expected[y*frame.width+x] < 0) frame.undefined++;
      end
      undefined_pixels += frame.undefined;
    end
    env.sink.expected.push_back(frame);
    announced.push_back(frame);
  endfunction
endclass
