// Stream test settings, drawn once per test
class fst_stream_cfg;
  rand int unsigned sink_stall_pct;
  rand int unsigned line_hold_pct;
  rand int unsigned ar_stall_pct;
  rand int unsigned aw_stall_pct;
  rand int unsigned w_stall_pct;
  rand int unsigned r_gap_pct;
  rand bit interleave;
  rand int unsigned lite_stall_pct;
  rand int unsigned stride_pad;

  constraint c_ranges {
    sink_stall_pct inside {[0 : 40]};
    line_hold_pct inside {[0 : 10]};
    ar_stall_pct inside {[0 : 30]};
    aw_stall_pct inside {[0 : 30]};
    w_stall_pct inside {[0 : 30]};
    r_gap_pct inside {[0 : 20]};
    lite_stall_pct inside {[0 : 50]};
    stride_pad inside {[0 : 3]};
  }
  constraint c_zero_often {
    sink_stall_pct dist {
      0 := 1,
      [1 : 40] :/ 3
    };
    ar_stall_pct dist {
      0 := 1,
      [1 : 30] :/ 2
    };
  }

  // Frame list
  int unsigned num_frames = 8;
  int unsigned width[];
  int unsigned height[];
  longint unsigned pts[];
  int unsigned in_period[];
  int unsigned pts_gap[];
  int unsigned out_period = 750 << 16;
  int unsigned ws_base = 32'h0800_0000;
  int unsigned buffer_base = 32'h2000_0000;
  int unsigned ring = 16;

  // Scenario
  bit paced = 1'b1;
  int late_frame = -1;
  int unsigned late_outputs = 4;
  int unsigned max_outputs = 400;
  int unsigned min_checked = 1;
  bit check_pixels = 1'b1;
  bit allow_undefined = 1'b0;
  int unsigned pace_limit = 40000;
  int unsigned min_pairs = 0;
  longint unsigned idle_limit = 100000;

  // Fills the frame list at one size and rate
  function void uniform(int unsigned frames, int unsigned w, int unsigned h, int unsigned period,
                        longint unsigned first_pts = 1000);
    num_frames = frames;
    width = new[frames];
    height = new[frames];
    pts = new[frames];
    in_period = new[frames];
    pts_gap = new[frames];
    idle_limit = 100000 + w * h / 2;
    foreach (width[i]) begin
      width[i] = w;
      height[i] = h;
      pts[i] = (first_pts + longint'(i) * period) & 64'h1_FFFF_FFFF;
      in_period[i] = period;
      pts_gap[i] = RST_PTS_GAP;
    end
  endfunction
endclass

// Test callbacks into the stream procedures
class fst_hooks;
  virtual task before_post(int unsigned index);
  endtask
  virtual task after_record(int unsigned number);
  endtask
endclass

// Environment: agents, model link and the shared register and stream procedures
class fst_env;
  virtual fst_ctl_if ctl;
  fst_axil_driver lite;
  fst_axi_mem mem;
  fst_axis_sink sink;
  fst_scoreboard scoreboard;

  bit cadence_en;
  bit bidir_en;
  bit cmf_en;
  int unsigned max_width = 3840;
  int unsigned max_height = 2160;
  int unsigned epoch;

  // Stream state
  fst_stream_cfg cfg;
  int unsigned posted;
  bit posting_done;
  bit stream_done;
  int unsigned current_width;
  int unsigned current_height;
  int unsigned current_in_period;
  int unsigned current_pts_gap;
  logic [31:0] last_irq_status;
  int unsigned enable_state;
  int unsigned model_checked_reads;
  logic [31:0] mode_ctrl_written = 32'h0000_8000;

  fst_hooks hooks;

  function new(virtual fst_ctl_if ctl, virtual fst_axil_if lite_vif, virtual fst_axi_if mem_vif,
               virtual fst_axis_if axis_vif);
    this.ctl = ctl;
    lite = new(lite_vif);
    mem = new(mem_vif);
    sink = new(axis_vif);
    hooks = new();
    scoreboard = new(this);
    mem.observer = scoreboard.link;
  endfunction

  task start();
    lite.idle();
    fork
      mem.run();
      sink.run();
    join_none
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge ctl.clk);
  endtask

  // Synchronous reset of the block, the memory, the sink and the model
  task reset(int unsigned cycles = 8);
    epoch++;
    lite.blocked = 1'b1;
    ctl.rst_n <= 1'b0;
    lite.idle();
    repeat (cycles) @(posedge ctl.clk);
    fst_model_reset();
    scoreboard.link.pending_unknown.delete();
    ctl.rst_n <= 1'b1;
    @(posedge ctl.clk);
    lite.idle();
    lite.blocked = 1'b0;
    enable_state = 0;
    mode_ctrl_written = 32'h0000_8000;
  endtask

  // Register access mirrored in the model
  task reg_write(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data, output logic [1:0] resp,
                 input logic [3:0] strb = 4'hF);
    int expected;
    int unsigned my_epoch = epoch;
    lite.write(addr, data, resp, strb);
    if (epoch != my_epoch) return;
    expected = fst_model_reg_write(addr, data, strb, $isunknown(resp) ? -1 : int'(resp));
    if (addr == REG_CTRL && strb == 4'hF) enable_state = data[CTRL_ENABLE];
    if (addr == REG_MODE_CTRL && strb == 4'hF && resp == RESP_OKAY) mode_ctrl_written = data;
    if (!$isunknown(resp) && resp != 2'(expected))
      tb_error($sformatf(
               "write %03h = %08h: resp %0d, model expects %0d", addr, data, resp, expected));
  endtask

  task reg_write_ok(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    reg_write(addr, data, resp);
    if (resp !== RESP_OKAY) tb_error($sformatf("write %03h = %08h: resp %0d", addr, data, resp));
  endtask

  task reg_read(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned expected, mask;
    int expected_resp;
    int unsigned my_epoch = epoch;
    lite.read(addr, data, resp);
    if (epoch != my_epoch) return;
    expected_resp = fst_model_reg_read(addr, expected, mask);
    if (mask != 0) model_checked_reads++;
    if (!$isunknown(resp)) begin
      if (resp != 2'(expected_resp))
        tb_error($sformatf("read %03h: resp %0d, model expects %0d", addr, resp, expected_resp));
      else if ((data & mask) != (expected & mask))
        tb_error($sformatf(
                 "read %03h: %08h, model expects %08h under mask %08h", addr, data, expected, mask
                 ));
    end
  endtask

  task reg_read_ok(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    reg_read(addr, data, resp);
    if (resp !== RESP_OKAY) tb_error($sformatf("read %03h: resp %0d", addr, resp));
  endtask

  task reg_expect(logic [CSR_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read_ok(addr, data);
    if ((data & mask) !== (value & mask))
      tb_error($sformatf("read %03h: %08h, expected %08h under mask %08h", addr, data, value, mask
               ));
  endtask

  // Test pattern: textured background panned per frame with a square moving across it
  function automatic void make_frame(int unsigned index, int unsigned w, int unsigned h,
                                     ref int unsigned pixels[]);
    int unsigned pan_x = 3 * index;
    int unsigned pan_y = index;
    int unsigned square_x = (16 + 5 * index) % w;
    int unsigned square_y = (8 + 2 * index) % h;
    pixels = new[w * h];
    for (int unsigned y = 0; y < h; y++) begin
      for (int unsigned x = 0; x < w; x++) begin
        int unsigned u = x + pan_x;
        int unsigned v = y + pan_y;
        int unsigned r = (u * 13 + v * 7 + ((u >> 3) ^ (v >> 2)) * 37) & 1023;
        int unsigned g = (u * 5 + v * 11 + ((u * v) >> 4)) & 1023;
        int unsigned b = ((u ^ v) * 9 + index * 17) & 1023;
        if (x >= square_x && x < square_x + 24 && y >= square_y && y < square_y + 24) begin
          r = 1000 - (x - square_x) * 8;
          g = 40 + (y - square_y) * 16;
          b = 512;
        end
        pixels[y*w+x] = (r << 20) | (g << 10) | b;
      end
    end
  endfunction

  function int unsigned stride_of(int unsigned w);
    return ((w * 4 + 63) / 64 + cfg.stride_pad) * 64;
  endfunction

  function int unsigned buffer_of(int unsigned index);
    return cfg.buffer_base + (index % cfg.ring) * 32'h0400_0000;
  endfunction

  // Program the agents from the drawn knobs
  function void apply_knobs();
    sink.stall_pct = cfg.sink_stall_pct;
    sink.line_hold_pct = cfg.line_hold_pct;
    mem.ar_stall_pct = cfg.ar_stall_pct;
    mem.aw_stall_pct = cfg.aw_stall_pct;
    mem.w_stall_pct = cfg.w_stall_pct;
    mem.r_gap_pct = cfg.r_gap_pct;
    mem.interleave = cfg.interleave;
    lite.ready_stall_pct = cfg.lite_stall_pct;
    tb_info($sformatf(
            "knobs: sink stall %0d%% line hold %0d%% ar %0d%% aw %0d%% w %0d%% r gap %0d%% interleave %0d lite %0d%% stride pad %0d",
            cfg.sink_stall_pct,
            cfg.line_hold_pct,
            cfg.ar_stall_pct,
            cfg.aw_stall_pct,
            cfg.w_stall_pct,
            cfg.r_gap_pct,
            cfg.interleave,
            cfg.lite_stall_pct,
            cfg.stride_pad
            ));
  endfunction

  // Default settings for a stream
  task setup_stream();
    logic [31:0] setting;
    posted = 0;
    posting_done = 0;
    stream_done = 0;
    scoreboard.clear();
    current_width = RST_WIDTH;
    current_height = RST_HEIGHT;
    current_in_period = RST_IN_PERIOD;
    current_pts_gap = RST_PTS_GAP;
    mem.set_workspace(cfg.ws_base);
    scoreboard.link.ws_base = cfg.ws_base;
    reg_write_ok(REG_WS_BASE, cfg.ws_base);
    reg_write_ok(REG_OUT_PERIOD, cfg.out_period);
    reg_write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_OUT_FRAME);

    // Output settings from the command line, to run a test with a unit's option turned off
    if ($value$plusargs("POWER_CTRL=%h", setting)) reg_write_ok(REG_POWER_CTRL, setting);
    if ($value$plusargs("FALLBACK_CTRL=%h", setting)) reg_write_ok(REG_FALLBACK_CTRL, setting);
  endtask

  // Writes the frame settings that differ from the last post, then the descriptor
  task post_frame(int unsigned index, int unsigned my_epoch, output logic [1:0] resp);
    int unsigned pixels[];
    int unsigned base = buffer_of(index);
    int unsigned stride = stride_of(cfg.width[index]);
    logic [31:0] data;

    make_frame(index, cfg.width[index], cfg.height[index], pixels);
    mem.preload_frame(base, stride, cfg.width[index], cfg.height[index], pixels);
    mem.register_buffer(base, stride, cfg.width[index], cfg.height[index]);

    if (cfg.width[index] != current_width || cfg.height[index] != current_height) begin
      reg_write_ok(REG_FRAME_SIZE, {4'd0, 12'(cfg.height[index]), 4'd0, 12'(cfg.width[index])});
      current_width  = cfg.width[index];
      current_height = cfg.height[index];
    end
    if (cfg.in_period[index] != current_in_period) begin
      reg_write_ok(REG_IN_PERIOD, cfg.in_period[index]);
      current_in_period = cfg.in_period[index];
    end
    if (cfg.pts_gap[index] != current_pts_gap) begin
      reg_write_ok(REG_PTS_GAP, cfg.pts_gap[index]);
      current_pts_gap = cfg.pts_gap[index];
    end
    if (epoch != my_epoch) return;
    reg_write_ok(REG_DESC_BASE, base);
    reg_write_ok(REG_DESC_STRIDE, stride);
    reg_write_ok(REG_DESC_PTS_LO, cfg.pts[index][31:0]);
    reg_write_ok(REG_DESC_PTS_HI, 32'(cfg.pts[index][32]));

    // Post only below a full queue, and tell the model the level seen
    forever begin
      lite.read(REG_QUEUE_STATUS, data, resp);
      if (epoch != my_epoch) return;
      if (data[2:0] < QUEUE_DEPTH) break;
      wait_cycles(64);
    end
    // A level read below four stays below four until our own post
    fst_model_queue_level(int'(data[2:0]));
    hooks.before_post(index);
    reg_write(REG_DESC_POST, 32'h0, resp);
    tb_debug($sformatf(
             "posted frame %0d at %08h stride %0d pts %09h resp %0d",
             index,
             base,
             stride,
             cfg.pts[index],
             resp
             ));
  endtask

  // Posting thread: holds back the late frame and waits for a retired buffer
  task poster(int unsigned my_epoch);
    for (int unsigned index = 0; index < cfg.num_frames; index++) begin
      logic [1:0] resp;
      if (int'(index) == cfg.late_frame) begin
        int unsigned target = fst_model_out_count() + cfg.late_outputs;
        while (fst_model_out_count() < target && epoch == my_epoch && !stream_done) wait_cycles(32);
        tb_info($sformatf("late frame %0d posted at output frame %0d", index, fst_model_out_count()
                ));
      end
      if (index >= cfg.ring) begin
        logic [31:0] retired;
        forever begin
          lite.read(REG_RETIRE_COUNT, retired, resp);
          if (retired > index - cfg.ring || epoch != my_epoch || stream_done) break;
          wait_cycles(128);
        end
      end
      if (epoch != my_epoch || stream_done) return;
      post_frame(index, my_epoch, resp);
      if (epoch != my_epoch) return;
      if (resp !== RESP_OKAY) tb_error($sformatf("post of frame %0d answered %0d", index, resp));
      posted++;
    end
    posting_done = 1;
  endtask


  // Runs one stream to its end and checks what every stream must show
  task run_stream();
    int unsigned my_epoch = epoch;
    fork
      poster(my_epoch);
      scoreboard.recorder(my_epoch);
    join_none
    // Frames are queued before the scheduler is enabled
    while (posted < 2 && posted < cfg.num_frames && epoch == my_epoch) wait_cycles(16);
    reg_write_ok(REG_CTRL, 32'h1 << CTRL_ENABLE);
    while (!stream_done && epoch == my_epoch) wait_cycles(64);
    if (epoch != my_epoch) return;
    finish_stream();
  endtask

  task finish_stream();
    int unsigned spent = 0;
    logic [31:0] retired;
    // Let the sink drain every announced frame
    while ((sink.expected.size() != 0 || sink.current != null) && spent < 2 * cfg.idle_limit + 2000000) begin
      wait_cycles(64);
      spent += 64;
    end
    if (sink.expected.size() != 0 || sink.current != null)
      tb_error($sformatf(
               "stream ended with announced frames unfinished (%0d done of %0d)",
               sink.frames_done,
               scoreboard.records
               ));
    reg_read_ok(REG_RETIRE_COUNT, retired);
    if (retired > fst_model_retire_max())
      tb_error($sformatf(
               "RETIRE_COUNT %0d beyond the %0d frames before the current A",
               retired,
               fst_model_retire_max()
               ));
    tb_info($sformatf(
            "stream: %0d output frames (%0d pairs, %0d alone, %0d held), %0d posted, %0d retired, %0d pixels checked frames",
            scoreboard.records,
            scoreboard.pair_frames,
            scoreboard.lone_frames,
            scoreboard.hold_frames,
            posted,
            retired,
            sink.frames_done
            ));
    tb_info($sformatf(
            "memory: %0d workspace writes checked, %0d not attributed, %0d reads max outstanding",
            scoreboard.link.writes_checked,
            scoreboard.link.writes_unknown,
            mem.max_reads_out
            ));
    if (sink.frames_done < cfg.min_checked)
      tb_error(
          $sformatf(
          "only %0d output frames checked, at least %0d expected", sink.frames_done, cfg.min_checked
          ));
    if (scoreboard.link.writes_checked == 0)
      tb_error("no workspace write was checked against the model");
    if (scoreboard.undefined_pixels != 0 && !cfg.allow_undefined)
      tb_error($sformatf(
               "%0d expected pixels undefined by the model with no one-time read error injected",
               scoreboard.undefined_pixels
               ));
    if (scoreboard.link.pair_records != 0 || cfg.min_pairs != 0) begin
      tb_info($sformatf(
              "fields: %0d pair records (%0d bad), %0d field writes checked, %0d not checked (%0d of bad pairs)",
              scoreboard.link.pair_records,
              scoreboard.link.pair_records_bad,
              scoreboard.link.field_writes_checked,
              scoreboard.link.field_writes_unknown,
              scoreboard.link.open_writes
              ));
      scoreboard.report_plans();
    end
    if (scoreboard.link.unresolved() != 0)
      tb_error($sformatf(
               "%0d field writes not checked by the model and never closed by a pair record",
               scoreboard.link.unresolved()
               ));
    if (scoreboard.link.pair_records < cfg.min_pairs)
      tb_error($sformatf(
               "%0d pair records written, at least %0d expected",
               scoreboard.link.pair_records,
               cfg.min_pairs
               ));
  endtask
endclass
