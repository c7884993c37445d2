// Test base: reset, body and verdict
class fst_test extends fst_hooks;
  string  name;
  fst_env env;

  function new(string name, fst_env env);
    this.name = name;
    this.env  = env;
    env.hooks = this;
    env.cfg   = new();
  endfunction

  virtual task body();
  endtask

  task run();
    env.start();
    env.reset(16);
    body();
    env.wait_cycles(16);
  endtask

  // Register helpers
  task write_ok(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data);
    env.reg_write_ok(addr, data);
  endtask

  task write_resp(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data, logic [1:0] expected,
                  logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    env.reg_write(addr, data, resp, strb);
    if (resp !== expected)
      tb_error(
          $sformatf(
          "write %03h = %08h strobes %b: resp %0d, expected %0d", addr, data, strb, resp, expected
          ));
  endtask

  task expect_reg(logic [CSR_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] mask = '1);
    env.reg_expect(addr, value, mask);
  endtask

  task read_reg(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data);
    env.reg_read_ok(addr, data);
  endtask

  // Descriptor registers and a post with its expected answer
  task post(logic [31:0] base, logic [31:0] stride, longint unsigned pts, logic [1:0] expected);
    write_ok(REG_DESC_BASE, base);
    write_ok(REG_DESC_STRIDE, stride);
    write_ok(REG_DESC_PTS_LO, pts[31:0]);
    write_ok(REG_DESC_PTS_HI, 32'(pts[32]));
    write_resp(REG_DESC_POST, 32'($urandom), expected);
  endtask

  // Holds a transfer valid through reset, and expects it taken in the first cycle after
  task reset_with_access(bit write);
    virtual fst_axil_if vif = env.lite.vif;
    int unsigned waited = 0;
    env.epoch++;
    env.lite.blocked = 1'b1;
    env.ctl.rst_n <= 1'b0;
    env.lite.idle();
    repeat (3) @(posedge env.ctl.clk);
    env.lite.idle();
    @(posedge env.ctl.clk);
    if (write) begin
      vif.awvalid <= 1'b1;
      vif.awaddr  <= REG_IRQ_ENABLE;
      vif.wvalid  <= 1'b1;
      vif.wdata   <= 32'h15;
      vif.wstrb   <= 4'hF;
      vif.bready  <= 1'b1;
    end else begin
      vif.arvalid <= 1'b1;
      vif.araddr  <= REG_ID;
      vif.rready  <= 1'b1;
    end
    repeat (5) begin
      @(posedge env.ctl.clk);
      if (vif.awready || vif.wready || vif.arready) tb_error("AXI4-Lite ready high during reset");
    end
    fst_model_reset();
    env.scoreboard.link.pending_unknown.delete();
    env.ctl.rst_n <= 1'b1;

    // The next edge ends the first cycle out of reset
    for (int edge_count = 0; edge_count < 100; edge_count++) begin
      @(posedge env.ctl.clk);
      if (vif.awvalid && vif.awready) vif.awvalid <= 1'b0;
      if (vif.wvalid && vif.wready) vif.wvalid <= 1'b0;
      if (vif.arvalid && vif.arready) vif.arvalid <= 1'b0;
      if (edge_count == 0) begin
        if (write && !(vif.awready && vif.wready))
          tb_error("write not accepted in the first cycle after reset");
        if (!write && !vif.arready) tb_error("read not accepted in the first cycle after reset");
      end
      if (write ? (vif.bvalid && vif.bready) : (vif.rvalid && vif.rready)) break;
    end
    if (write) begin
      if (!vif.bvalid || vif.bresp != RESP_OKAY)
        tb_error("no OKAY response to the write after reset");
      void'(fst_model_reg_write(REG_IRQ_ENABLE, 32'h15, 4'hF, int'(vif.bresp)));
    end else if (!vif.rvalid || vif.rresp != RESP_OKAY || vif.rdata != ID_VALUE)
      tb_error($sformatf(
               "read after reset: valid %0b resp %0d data %08h", vif.rvalid, vif.rresp, vif.rdata));
    @(posedge env.ctl.clk);
    env.lite.idle();
    env.enable_state = 0;
    env.mode_ctrl_written = 32'h0000_8000;
    @(posedge env.ctl.clk);
    env.lite.blocked = 1'b0;
  endtask

  function logic [31:0] build_value();
    return {
      4'd0,
      12'(env.max_height),
      8'(env.max_width / 16),
      5'd0,
      env.cmf_en,
      env.bidir_en,
      env.cadence_en
    };
  endfunction

  function logic [31:0] cadence_reset();
    return env.cadence_en ? 32'h0010_0A01 : 32'h0;
  endfunction
endclass

// Reset value of every register
class fst_test_reg_reset extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    logic [31:0] cycles;
    longint unsigned reset_end = env.ctl.cycle;
    expect_reg(REG_ID, ID_VALUE);
    expect_reg(REG_BUILD, build_value());
    expect_reg(REG_CTRL, 0);
    expect_reg(REG_STATUS, 32'(NUM_SLOTS) << 4);
    expect_reg(REG_IRQ_STATUS, 0);
    expect_reg(REG_IRQ_ENABLE, 0);
    expect_reg(REG_ERR_STATUS, 0);
    expect_reg(REG_ERR_FIRST, 0);
    expect_reg(REG_ERR_ADDR, 0);
    expect_reg(REG_WS_BASE, 0);
    expect_reg(REG_DESC_BASE, 0);
    expect_reg(REG_DESC_STRIDE, 0);
    expect_reg(REG_DESC_PTS_LO, 0);
    expect_reg(REG_DESC_PTS_HI, 0);
    expect_reg(REG_DESC_POST, 0);
    expect_reg(REG_QUEUE_STATUS, 0);
    expect_reg(REG_RETIRE_COUNT, 0);
    expect_reg(REG_FRAME_SIZE, {4'd0, RST_HEIGHT, 4'd0, RST_WIDTH});
    expect_reg(REG_IN_PERIOD, 32'(RST_IN_PERIOD));
    expect_reg(REG_SEARCH_RANGE, {10'd0, 6'd48, 9'd0, 7'd96});
    expect_reg(REG_ME_THRESH, 512);
    expect_reg(REG_STATIC_THRESH, 64);
    expect_reg(REG_SCENE_THRESH, 128);
    expect_reg(REG_CADENCE_CTRL, cadence_reset());
    expect_reg(REG_PTS_GAP, RST_PTS_GAP);
    expect_reg(REG_OUT_PERIOD, RST_OUT_PERIOD);
    expect_reg(REG_MODE_CTRL, 32'h0000_8000);
    expect_reg(REG_FALLBACK_CTRL, 32'hA040_2001);
    expect_reg(REG_POWER_CTRL, 32'h3);
    expect_reg(REG_OUT_COUNT, 0);
    expect_reg(REG_OUT_SEQ, 0);
    expect_reg(REG_OUT_PHASE, 0);
    expect_reg(REG_OUT_FLAGS, 0);
    expect_reg(REG_OUT_SIZE, 0);
    read_reg(REG_CYCLE_COUNT, cycles);
    if (cycles == 0 || longint'(cycles) > env.ctl.cycle - reset_end + 4)
      tb_error($sformatf(
               "CYCLE_COUNT %0d, about %0d cycles since reset", cycles, env.ctl.cycle - reset_end));
    for (logic [CSR_ADDR_W-1:0] addr = REG_SAD_EN_COUNT; addr <= REG_RD_BYTES_PLAN; addr += 4)
      expect_reg(addr, 0);
    expect_reg(REG_FRAME_STAT, 0);
    expect_reg(REG_FRAME_SAD, 0);
    if (env.lite.vif.irq !== 1'b0) tb_error("o_irq high after reset");

    // Counter clear
    env.wait_cycles(200);
    write_ok(REG_CTRL, 32'h1 << CTRL_CNT_CLEAR);
    read_reg(REG_CYCLE_COUNT, cycles);
    if (cycles > 60) tb_error($sformatf("CYCLE_COUNT %0d shortly after CNT_CLEAR", cycles));
    expect_reg(REG_CTRL, 0);
  endtask
endclass

// Every RW field written with random values and read back
class fst_test_reg_rw extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task check_field(logic [CSR_ADDR_W-1:0] addr, logic [31:0] mask, int unsigned rounds = 4);
    for (int i = 0; i < rounds; i++) begin
      logic [31:0] value = (i == 0) ? '1 : (i == 1) ? '0 : $urandom;
      logic [31:0] previous;
      write_ok(addr, value);
      expect_reg(addr, value & mask);
      // Any strobe clear: ignored
      previous = value & mask;
      write_resp(addr, ~value, RESP_OKAY, 4'(1 + $urandom_range(13)));
      expect_reg(addr, previous);
    end
  endtask

  task body();
    logic [31:0] value;
    check_field(REG_IRQ_ENABLE, 32'h3F);
    write_ok(REG_IRQ_ENABLE, 0);
    check_field(REG_WS_BASE, 32'hFFFF_F000);
    check_field(REG_DESC_BASE, 32'hFFFF_FFFF);
    check_field(REG_DESC_STRIDE, 32'h00FF_FFFF);
    check_field(REG_DESC_PTS_LO, 32'hFFFF_FFFF);
    check_field(REG_DESC_PTS_HI, 32'h1);
    check_field(REG_FRAME_SIZE, 32'h0FFF_0FFF);
    check_field(REG_IN_PERIOD, 32'h000F_FFFF);
    check_field(REG_SEARCH_RANGE, 32'h003F_007F);
    check_field(REG_ME_THRESH, 32'h0000_FFFF);
    check_field(REG_STATIC_THRESH, 32'h0000_3FFF);
    check_field(REG_SCENE_THRESH, 32'h0000_01FF);
    check_field(REG_CADENCE_CTRL, env.cadence_en ? 32'h00FF_FF01 : 32'h0);
    check_field(REG_PTS_GAP, 32'hFFFF_FFFF);
    check_field(REG_OUT_PERIOD, 32'hFFFF_FFFF);
    check_field(REG_MODE_CTRL, 32'h0000_FF07);
    check_field(REG_FALLBACK_CTRL, 32'hFFFF_FF01);
    check_field(REG_POWER_CTRL, 32'h7);

    // CTRL: ENABLE reads back, CNT_CLEAR reads 0
    write_ok(REG_CTRL, 32'h3);
    expect_reg(REG_CTRL, 32'h1);
    write_ok(REG_CTRL, 32'hFFFF_FFFC);
    expect_reg(REG_CTRL, 32'h0);

    // Read-only registers ignore writes
    write_ok(REG_ID, 32'h1234_5678);
    expect_reg(REG_ID, ID_VALUE);
    write_ok(REG_BUILD, 32'hFFFF_FFFF);
    expect_reg(REG_BUILD, build_value());
    write_ok(REG_QUEUE_STATUS, 32'hFFFF_FFFF);
    expect_reg(REG_QUEUE_STATUS, 0);
    write_ok(REG_RETIRE_COUNT, 32'hFFFF_FFFF);
    expect_reg(REG_RETIRE_COUNT, 0);
    write_ok(REG_OUT_COUNT, 32'hFFFF_FFFF);
    expect_reg(REG_OUT_COUNT, 0);
    write_ok(REG_ERR_FIRST, 32'hFFFF_FFFF);
    expect_reg(REG_ERR_FIRST, 0);
    write_ok(REG_ERR_ADDR, 32'hFFFF_FFFF);
    expect_reg(REG_ERR_ADDR, 0);
    write_ok(REG_FRAME_SAD, 32'hFFFF_FFFF);
    expect_reg(REG_FRAME_SAD, 0);
    // Write-only register reads zero
    expect_reg(REG_DESC_POST, 0);
    read_reg(REG_STATUS, value);
  endtask
endclass

// Write-one-to-clear of IRQ_STATUS and ERR_STATUS, and o_irq
class fst_test_reg_w1c extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task check_irq(bit expected, string what);
    env.wait_cycles(2);
    if (env.lite.vif.irq !== expected)
      tb_error($sformatf("o_irq %b %s, expected %b", env.lite.vif.irq, what, expected));
  endtask

  task body();
    logic [31:0] value;
    write_ok(REG_FRAME_SIZE, {4'd0, 12'd64, 4'd0, 12'd128});
    // Misaligned, undersized and bad size errors
    post(32'h1000_0020, 512, 0, RESP_SLVERR);
    post(32'h1000_0000, 448, 0, RESP_SLVERR);
    write_ok(REG_FRAME_SIZE, {4'd0, 12'd64, 4'd0, 12'd136});
    post(32'h1000_0000, 1024, 0, RESP_SLVERR);
    expect_reg(REG_ERR_STATUS, 32'h0E);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, 32'h1 << IRQ_ERROR);
    expect_reg(REG_ERR_FIRST, 32'h8000_0001, 32'h8000_000F);
    check_irq(0, "with IRQ_ENABLE clear");

    // Enable follows by one cycle
    write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    check_irq(1, "with ERROR pending and enabled");
    write_ok(REG_IRQ_ENABLE, 32'h3F & ~(32'h1 << IRQ_ERROR));
    check_irq(0, "with ERROR pending but disabled");
    write_ok(REG_IRQ_ENABLE, 32'h3F);

    // W1C with a strobe clear is ignored, zeros clear nothing
    write_resp(REG_ERR_STATUS, 32'hFF, RESP_OKAY, 4'b1110);
    expect_reg(REG_ERR_STATUS, 32'h0E);
    write_ok(REG_ERR_STATUS, 32'h0);
    expect_reg(REG_ERR_STATUS, 32'h0E);
    write_ok(REG_ERR_STATUS, 32'h4);
    expect_reg(REG_ERR_STATUS, 32'h0A);
    expect_reg(REG_ERR_FIRST, 32'h8000_0001, 32'h8000_000F);
    write_ok(REG_ERR_STATUS, 32'hFA);
    expect_reg(REG_ERR_STATUS, 32'h00);
    expect_reg(REG_ERR_FIRST, 32'h0000_0000, 32'h8000_0000);

    // IRQ_STATUS
    write_resp(REG_IRQ_STATUS, 32'hFF, RESP_OKAY, 4'b0111);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, 32'h1 << IRQ_ERROR);
    check_irq(1, "after an ignored W1C");
    write_ok(REG_IRQ_STATUS, ~(32'h1 << IRQ_ERROR));
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR, 32'h1 << IRQ_ERROR);
    write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
    expect_reg(REG_IRQ_STATUS, 32'h0);
    check_irq(0, "after W1C of ERROR");

    // A new error sets both again
    write_ok(REG_FRAME_SIZE, {4'd0, 12'd64, 4'd0, 12'd128});
    post(32'h1000_0000, 1000, 0, RESP_SLVERR);
    expect_reg(REG_ERR_STATUS, 32'h2);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
    expect_reg(REG_ERR_FIRST, 32'h8000_0001, 32'h8000_000F);
    check_irq(1, "after a new error");
    read_reg(REG_STATUS, value);
  endtask
endclass

// Offsets outside the map answer SLVERR and change nothing
class fst_test_reg_unmapped extends fst_test;
  logic [CSR_ADDR_W-1:0] mapped[$];
  logic [CSR_ADDR_W-1:0] rw_regs[$] = '{
      REG_IRQ_ENABLE,
      REG_WS_BASE,
      REG_DESC_BASE,
      REG_DESC_STRIDE,
      REG_DESC_PTS_LO,
      REG_DESC_PTS_HI,
      REG_FRAME_SIZE,
      REG_IN_PERIOD,
      REG_SEARCH_RANGE,
      REG_ME_THRESH,
      REG_STATIC_THRESH,
      REG_SCENE_THRESH,
      REG_CADENCE_CTRL,
      REG_PTS_GAP,
      REG_OUT_PERIOD,
      REG_MODE_CTRL,
      REG_FALLBACK_CTRL,
      REG_POWER_CTRL,
      REG_CTRL
  };

  function new(string name, fst_env env);
    super.new(name, env);
    mapped = '{
        REG_ID,
        REG_BUILD,
        REG_CTRL,
        REG_STATUS,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_ERR_STATUS,
        REG_ERR_FIRST,
        REG_ERR_ADDR,
        REG_WS_BASE,
        REG_DESC_BASE,
        REG_DESC_STRIDE,
        REG_DESC_PTS_LO,
        REG_DESC_PTS_HI,
        REG_DESC_POST,
        REG_QUEUE_STATUS,
        REG_RETIRE_COUNT,
        REG_FRAME_SIZE,
        REG_IN_PERIOD,
        REG_SEARCH_RANGE,
        REG_ME_THRESH,
        REG_STATIC_THRESH,
        REG_SCENE_THRESH,
        REG_CADENCE_CTRL,
        REG_PTS_GAP,
        REG_OUT_PERIOD,
        REG_MODE_CTRL,
        REG_FALLBACK_CTRL,
        REG_POWER_CTRL,
        REG_OUT_COUNT,
        REG_OUT_SEQ,
        REG_OUT_PHASE,
        REG_OUT_FLAGS,
        REG_OUT_SIZE,
        REG_CYCLE_COUNT,
        REG_SAD_EN_COUNT,
        REG_INTERP_EN_COUNT,
        REG_RD_BYTES_TILE,
        REG_RD_BYTES_INGEST,
        REG_RD_BYTES_PREV,
        REG_RD_BYTES_SWIN,
        REG_RD_BYTES_FIELD,
        REG_WR_BYTES,
        REG_RD_BYTES_PLAN,
        REG_FRAME_STAT,
        REG_FRAME_SAD
    };
  endfunction

  function bit is_mapped(logic [CSR_ADDR_W-1:0] addr);
    foreach (mapped[i]) if (mapped[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  task body();
    logic [CSR_ADDR_W-1:0] probes[$];
    logic [31:0] previous[$];
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned count = 0;

    // Gap edges and random offsets
    probes = '{
        12'h028,
        12'h03C,
        12'h05C,
        12'h07C,
        12'h0A0,
        12'h0BC,
        12'h0D0,
        12'h0FC,
        12'h114,
        12'h13C,
        12'h168,
        12'h17C,
        12'h188,
        12'h200,
        12'h800,
        12'hFFC
    };
    while (count < 24) begin
      logic [CSR_ADDR_W-1:0] addr = CSR_ADDR_W'($urandom_range(1023) * 4);
      if (!is_mapped(addr)) begin
        probes.push_back(addr);
        count++;
      end
    end

    // Known, non-reset values everywhere first
    foreach (rw_regs[i]) begin
      if (rw_regs[i] == REG_CTRL) continue;
      write_ok(rw_regs[i], $urandom);
    end
    foreach (rw_regs[i]) begin
      read_reg(rw_regs[i], data);
      previous.push_back(data);
    end

    foreach (probes[i]) begin
      env.reg_read(probes[i], data, resp);
      if (resp !== RESP_SLVERR)
        tb_error($sformatf("read of unmapped %03h: resp %0d", probes[i], resp));
      env.reg_write(probes[i], $urandom, resp);
      if (resp !== RESP_SLVERR)
        tb_error($sformatf("write to unmapped %03h: resp %0d", probes[i], resp));
    end

    foreach (rw_regs[i]) expect_reg(rw_regs[i], previous[i]);
    expect_reg(REG_ERR_STATUS, 0);
    expect_reg(REG_QUEUE_STATUS, 0);
    expect_reg(REG_IRQ_STATUS, 0);
  endtask
endclass

// Four posts fill the queue with nothing taken, the fifth is rejected
class fst_test_queue_full extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    write_ok(REG_FRAME_SIZE, {4'd0, 12'd64, 4'd0, 12'd128});
    write_ok(REG_WS_BASE, 32'h0800_0000);
    for (int i = 0; i < 4; i++) begin
      post(32'h2000_0000 + i * 32'h10000, 512, 1000 + i * 3000, RESP_OKAY);
      expect_reg(REG_QUEUE_STATUS, {16'(i + 1), 13'd0, 3'(i + 1)});
    end
    expect_reg(REG_STATUS, 32'h4, 32'h7);
    post(32'h2004_0000, 512, 13000, RESP_SLVERR);
    expect_reg(REG_QUEUE_STATUS, {16'd4, 13'd0, 3'd4});
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_QUEUE_FULL);
    expect_reg(REG_ERR_FIRST, 32'h8000_0000 | ERR_QUEUE_FULL, 32'h8000_000F);
    expect_reg(REG_ERR_ADDR, 32'h2004_0000);
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);

    // A second full post keeps the first capture
    post(32'h2005_0000, 512, 14000, RESP_SLVERR);
    expect_reg(REG_ERR_ADDR, 32'h2004_0000);

    // A full post that is also misaligned sets both, and a new capture takes the lower cause
    write_ok(REG_ERR_STATUS, 32'hFF);
    expect_reg(REG_ERR_FIRST, 0, 32'h8000_0000);
    post(32'h2006_0040, 520, 15000, RESP_SLVERR);
    expect_reg(REG_ERR_STATUS, (32'h1 << ERR_QUEUE_FULL) | (32'h1 << ERR_MISALIGNED));
    expect_reg(REG_ERR_FIRST, 32'h8000_0000 | ERR_QUEUE_FULL, 32'h8000_000F);
    expect_reg(REG_ERR_ADDR, 32'h2006_0040);
    expect_reg(REG_QUEUE_STATUS, {16'd4, 13'd0, 3'd4});
    expect_reg(REG_RETIRE_COUNT, 0);
    expect_reg(REG_OUT_COUNT, 0);
  endtask
endclass

// Every reject cause, alone and together, with first-error capture
class fst_test_post_reject extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task reject(string what, int unsigned width, int unsigned height, logic [31:0] base,
              logic [31:0] stride, logic [7:0] causes, int unsigned first_cause);
    write_ok(REG_FRAME_SIZE, {4'd0, 12'(height), 4'd0, 12'(width)});
    post(base, stride, 5000, RESP_SLVERR);
    expect_reg(REG_ERR_STATUS, 32'(causes));
    expect_reg(REG_ERR_FIRST, 32'h8000_0000 | first_cause, 32'h8000_000F);
    expect_reg(REG_ERR_ADDR, base);
    expect_reg(REG_QUEUE_STATUS, {16'd0, 13'd0, 3'd0});
    expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
    write_ok(REG_ERR_STATUS, 32'hFF);
    write_ok(REG_IRQ_STATUS, 32'h3F);
    expect_reg(REG_ERR_STATUS, 0);
    expect_reg(REG_ERR_FIRST, 0, 32'h8000_0000);
    tb_info($sformatf("rejected: %s", what));
  endtask

  task body();
    int unsigned mw = env.max_width;
    int unsigned mh = env.max_height;
    reject("misaligned base", 128, 64, 32'h2000_0010, 512, 8'h02, ERR_MISALIGNED);
    reject("misaligned stride", 128, 64, 32'h2000_0000, 544 + 16, 8'h02, ERR_MISALIGNED);
    reject("undersized stride", 128, 64, 32'h2000_0000, 448, 8'h04, ERR_UNDERSIZED);
    reject("zero stride", 128, 64, 32'h2000_0000, 0, 8'h04, ERR_UNDERSIZED);
    reject("width not a multiple of 16", 136, 64, 32'h2000_0000, 1024, 8'h08, ERR_BAD_SIZE);
    reject("width below 64", 48, 64, 32'h2000_0000, 1024, 8'h08, ERR_BAD_SIZE);
    reject("width above the maximum", mw + 16, 64, 32'h2000_0000, (mw + 16) * 4, 8'h08,
           ERR_BAD_SIZE);
    reject("height not a multiple of 4", 128, 66, 32'h2000_0000, 512, 8'h08, ERR_BAD_SIZE);
    reject("height below 64", 128, 60, 32'h2000_0000, 512, 8'h08, ERR_BAD_SIZE);
    reject("height above the maximum", 128, mh + 4, 32'h2000_0000, 512, 8'h08, ERR_BAD_SIZE);
    reject("misaligned and undersized", 128, 64, 32'h2000_0004, 480, 8'h06, ERR_MISALIGNED);
    reject("undersized and bad size", 200, 64, 32'h2000_0000, 512, 8'h0C, ERR_UNDERSIZED);

    // Capture stays with the first error until ERR_STATUS is all zero
    write_ok(REG_FRAME_SIZE, {4'd0, 12'd64, 4'd0, 12'd128});
    post(32'h2000_0000, 448, 0, RESP_SLVERR);
    post(32'h2000_0020, 512, 0, RESP_SLVERR);
    expect_reg(REG_ERR_STATUS, 32'h06);
    expect_reg(REG_ERR_FIRST, 32'h8000_0000 | ERR_UNDERSIZED, 32'h8000_000F);
    expect_reg(REG_ERR_ADDR, 32'h2000_0000);
    write_ok(REG_ERR_STATUS, 32'h04);
    expect_reg(REG_ERR_FIRST, 32'h8000_0000 | ERR_UNDERSIZED, 32'h8000_000F);
    write_ok(REG_ERR_STATUS, 32'h02);
    expect_reg(REG_ERR_FIRST, 0, 32'h8000_0000);

    // Limits themselves are accepted, and rejects consumed no sequence number
    post(32'h2000_0000, 512, 0, RESP_OKAY);
    expect_reg(REG_QUEUE_STATUS, {16'd1, 13'd0, 3'd1});
    write_ok(REG_FRAME_SIZE, {4'd0, 12'd64, 4'd0, 12'd64});
    post(32'h2010_0000, 256, 100, RESP_OKAY);
    write_ok(REG_FRAME_SIZE, {4'd0, 12'(mh), 4'd0, 12'(mw)});
    post(32'h2100_0000, mw * 4, 200, RESP_OKAY);
    expect_reg(REG_QUEUE_STATUS, {16'd3, 13'd0, 3'd3});
    expect_reg(REG_ERR_STATUS, 0);
  endtask
endclass

// Output settings written while a frame is held take effect at the next output frame start
class fst_test_out_commit extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  virtual task after_record(int unsigned number);
    case (number)
      4: write_ok(REG_OUT_PERIOD, 375 << 16);
      9: write_ok(REG_MODE_CTRL, 32'h0000_8007);
      13: write_ok(REG_MODE_CTRL, 32'h0000_8006);
      16: write_ok(REG_OUT_PERIOD, 1000 << 16);
      default: ;
    endcase
  endtask

  task body();
    int unsigned steps[int unsigned];
    env.cfg.uniform(8, 128, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = 18;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
    // Phase steps inside one pair: 750 ticks up to frame 4, 375 from frame 5
    for (int i = 1; i < 12 && i < env.scoreboard.record_flags.size(); i++) begin
      if (env.scoreboard.record_flags[i][OFLAG_LONE] || env.scoreboard.record_flags[i-1][OFLAG_LONE] || env.scoreboard.record_flags[i][OFLAG_ADVANCE])
        continue;
      if (i == 5) continue;
      if (env.scoreboard.record_phase[i] - env.scoreboard.record_phase[i-1] != ((i <= 4) ? 16384 : 8192))
        tb_error($sformatf(
                 "output frame %0d: phase step %0d",
                 i,
                 env.scoreboard.record_phase[i] - env.scoreboard.record_phase[i-1]
                 ));
      steps[i<=4] = 1;
    end
    if (steps.size() != 2) tb_error("no phase step seen on both sides of the OUT_PERIOD change");
  endtask
endclass

// Schedules from each input rate to 120 Hz, paced so that no frame is late
class fst_test_sched extends fst_test;
  int unsigned period;
  int unsigned width;
  int unsigned height;
  int unsigned frames;
  int unsigned divisions;

  function new(string name, fst_env env, int unsigned period, int unsigned width,
               int unsigned height, int unsigned frames);
    super.new(name, env);
    this.period = period;
    this.width  = width;
    this.height = height;
    this.frames = frames;
    divisions   = (period % 750 == 0) ? period / 750 : 0;
  endfunction

  task body();
    int unsigned seen[int unsigned];
    env.cfg.uniform(frames, width, height, period);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = (frames - 2) * period / 750;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();

    foreach (env.scoreboard.phases[i]) seen[env.scoreboard.phases[i]] = 1;
    if (env.scoreboard.hold_frames != 1)
      tb_error(
          $sformatf(
          "%0d held output frames, only the first expected at this pace", env.scoreboard.hold_frames
          ));
    if (divisions != 0) begin
      for (int k = 1; k < int'(divisions); k++) begin
        int unsigned phase = (k * 65536) / divisions;
        if (!seen.exists(phase))
          tb_error($sformatf("phase %0d/%0d (%0d) never shown", k, divisions, phase));
      end
      foreach (seen[phase]) begin
        int unsigned k = (phase * divisions + 32768) / 65536;
        if ((k * 65536) / divisions != phase)
          tb_error($sformatf("phase %0d is not a multiple of 1/%0d", phase, divisions));
      end
    end
    if (env.scoreboard.pair_frames < (frames - 2) * (period / 750) / 2)
      tb_error($sformatf("only %0d interpolated frames", env.scoreboard.pair_frames));
  endtask
endclass

// A frame posted late repeats A with the timeline held
class fst_test_late_frame extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    int unsigned held_after_start = 0;
    env.cfg.uniform(9, 128, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.late_frame   = 5;
    env.cfg.late_outputs = 26;
    env.cfg.min_checked  = 20;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
    foreach (env.scoreboard.record_flags[i])
      if (i > 0 && env.scoreboard.record_flags[i][OFLAG_HOLD]) begin
        held_after_start++;
        if (!env.scoreboard.record_flags[i][OFLAG_LONE])
          tb_error($sformatf("output frame %0d held but not alone", i));
      end
    if (held_after_start < 2)
      tb_error($sformatf("late frame gave %0d held frames", held_after_start));
    if (!env.scoreboard.seen_b.exists(env.cfg.num_frames - 2))
      tb_error("stream did not resume after the late frame");
  endtask
endclass

// Timestamps that wrap at 2^33, jump, stall or go backwards
class fst_test_pts extends fst_test;
  string kind;

  function new(string name, fst_env env, string kind);
    super.new(name, env);
    this.kind = kind;
  endfunction

  task body();
    logic [31:0] value;
    longint unsigned wrap = 64'h2_0000_0000;
    env.cfg.uniform(9, 128, 64, 3000, (kind == "wrap") ? wrap - 3 * 3000 - 1200 : 5000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    case (kind)
      "discont": begin
        for (int i = 4; i < 9; i++) env.cfg.pts[i] = (env.cfg.pts[i] + 200000) % wrap;
      end
      "backward": begin
        for (int i = 4; i < 9; i++) env.cfg.pts[i] = (env.cfg.pts[i] + wrap - 3000) % wrap;
        for (int i = 6; i < 9; i++) env.cfg.pts[i] = (env.cfg.pts[i] + wrap - 7000) % wrap;
      end
      default: ;
    endcase
    env.cfg.min_checked = 20;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();

    read_reg(REG_IRQ_STATUS, value);
    if (value[IRQ_DISCONT] != (kind == "discont"))
      tb_error($sformatf("IRQ_STATUS.DISCONT %0b", value[IRQ_DISCONT]));
    read_reg(REG_ERR_STATUS, value);
    if (value[ERR_PTS] != (kind == "backward"))
      tb_error($sformatf("ERR_STATUS.PTS %0b", value[ERR_PTS]));
    if (kind == "backward") begin
      expect_reg(REG_ERR_FIRST, 32'h8000_0000 | ERR_PTS, 32'h8000_000F);
      expect_reg(REG_ERR_ADDR, 0);
    end
    // Every gap on the used timeline is one input period
    for (int i = 1; i < 9; i++) begin
      int unsigned lo0, hi0, lo1, hi1;
      longint unsigned p0, p1;
      void'(fst_model_frame_pts(i - 1, lo0, hi0));
      void'(fst_model_frame_pts(i, lo1, hi1));
      p0 = {hi0[0], lo0};
      p1 = {hi1[0], lo1};
      if (((p1 - p0) & 64'h1_FFFF_FFFF) != 3000)
        tb_error($sformatf(
                 "used timestamps of frames %0d and %0d are %0d apart",
                 i - 1,
                 i,
                 (p1 - p0) & 64'h1_FFFF_FFFF
                 ));
    end
    if (env.scoreboard.hold_frames != 1)
      tb_error($sformatf("%0d held frames", env.scoreboard.hold_frames));
  endtask
endclass

// Frame settings changed between posts belong to the frame posted next
class fst_test_frame_settings extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  virtual task before_post(int unsigned index);
    write_ok(REG_STATIC_THRESH, (index % 3 == 0) ? 0 : (index % 3 == 1) ? 64 : 16383);
    write_ok(REG_SCENE_THRESH, (index == 5) ? 0 : 128);
    write_ok(REG_SEARCH_RANGE, {10'd0, 6'(8 + index * 4), 9'd0, 7'(16 + index * 8)});
    write_ok(REG_ME_THRESH, index * 100);
  endtask

  task body();
    logic [31:0] value;
    env.cfg.uniform(9, 128, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    // Frame 4 jumps by 5000 ticks under its own gap of 4000 and period 1500
    env.cfg.in_period[4] = 1500;
    env.cfg.pts_gap[4]   = 4000;
    for (int i = 4; i < 9; i++) env.cfg.pts[i] += 2000;
    env.cfg.min_checked = 18;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
    read_reg(REG_IRQ_STATUS, value);
    if (!value[IRQ_DISCONT]) tb_error("frame 4's own PTS_GAP did not flag a discontinuity");
    begin
      int unsigned lo3, hi3, lo4, hi4;
      void'(fst_model_frame_pts(3, lo3, hi3));
      void'(fst_model_frame_pts(4, lo4, hi4));
      if (lo4 - lo3 != 1500)
        tb_error($sformatf("frame 4 used %0d ticks after frame 3, its IN_PERIOD is 1500", lo4 - lo3
                 ));
    end
  endtask
endclass

// Frame size changes in both directions inside one stream
class fst_test_size_change extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    int unsigned boundaries = 0;
    int unsigned sizes[int unsigned];
    env.cfg.uniform(12, 128, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    for (int i = 4; i < 8; i++) begin
      env.cfg.width[i]  = 192;
      env.cfg.height[i] = 96;
    end
    for (int i = 8; i < 12; i++) begin
      env.cfg.width[i]  = 64;
      env.cfg.height[i] = 64;
    end
    env.cfg.min_checked = 30;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
    foreach (env.scoreboard.record_flags[i])
      if (env.scoreboard.record_flags[i][OFLAG_SIZE_BOUNDARY]) boundaries++;
    if (boundaries < 2)
      tb_error($sformatf("%0d frames at a size boundary, expected at least 2", boundaries));
    for (int i = 1; i < 11; i++)
      if (!env.scoreboard.seen.exists(i)) tb_error($sformatf("frame %0d was never shown", i));
  endtask
endclass

// Reset in the middle of a stream, an access in the first cycle after it, then a new stream
class fst_test_reset_traffic extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    env.cfg.uniform(10, 128, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.apply_knobs();
    env.setup_stream();
    fork
      env.run_stream();
    join_none
    while (env.scoreboard.records < 5) env.wait_cycles(16);
    env.wait_cycles($urandom_range(2000));
    tb_info($sformatf("reset at output frame %0d", env.scoreboard.records));
    reset_with_access(1'b0);
    expect_reg(REG_OUT_COUNT, 0);
    expect_reg(REG_QUEUE_STATUS, 0);
    reset_with_access(1'b1);
    expect_reg(REG_IRQ_ENABLE, 32'h15);
    expect_reg(REG_RETIRE_COUNT, 0);
    expect_reg(REG_STATUS, 32'(NUM_SLOTS) << 4);

    // A fresh stream after reset
    env.wait_cycles(400);
    env.scoreboard.link.writes_checked = 0;
    env.sink.frames_done = 0;
    env.cfg.uniform(8, 192, 64, 1500);
    env.cfg.min_checked = 8;
    env.setup_stream();
    env.run_stream();
  endtask
endclass

// Heavy stalls on every port and beat-level read interleaving
class fst_test_stress extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    env.cfg.uniform(10, 160, 64, 1500);
    // The simulator's solver cannot combine inline ranges with the dist constraints, so the
    // heavy settings are drawn after a plain randomize
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.sink_stall_pct = $urandom_range(40, 30);
    env.cfg.line_hold_pct = $urandom_range(10, 5);
    env.cfg.ar_stall_pct = $urandom_range(30, 20);
    env.cfg.r_gap_pct = $urandom_range(20, 10);
    env.cfg.interleave = 1'b1;
    env.cfg.paced = 0;
    env.cfg.min_checked = 10;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
  endtask
endclass

// Memory answers DECERR outside every posted buffer and the workspace
class fst_test_decerr_outside extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    env.cfg.uniform(8, 208, 68, 1500);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = 8;
    env.mem.decerr_outside = 1;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
    if (env.mem.outside_reads != 0)
      tb_error($sformatf("%0d reads outside the buffers", env.mem.outside_reads));
    expect_reg(REG_ERR_STATUS, 0);
  endtask
endclass

// Bus errors on frame reads and workspace writes
class fst_test_bus_error extends fst_test;
  string kind;

  function new(string name, fst_env env, string kind);
    super.new(name, env);
    this.kind = kind;
  endfunction

  task body();
    logic [31:0] status, first, address;
    logic [31:0] line_addr;
    int unsigned cause;
    env.cfg.uniform(8, 128, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = 16;
    case (kind)
      // An odd row is read by the tile cache only
      "tile": begin
        line_addr = env.buffer_of(3) + 21 * env.stride_of(128) + 128;
        env.mem.add_error(line_addr, line_addr + 64, RESP_SLVERR, 1'b0);
        cause = ERR_TILE_READ;
      end
      // Fails once, so only the pixels of one output frame are undefined
      "tile_once": begin
        line_addr = env.buffer_of(2) + 33 * env.stride_of(128) + 64;
        env.mem.add_error(line_addr, line_addr + 64, RESP_DECERR, 1'b1);
        env.cfg.allow_undefined = 1'b1;
        cause = ERR_TILE_READ;
      end
      // An even row is read by ingest first
      "ingest": begin
        line_addr = env.buffer_of(3) + 20 * env.stride_of(128) + 64;
        env.mem.add_error(line_addr, line_addr + 64, RESP_DECERR, 1'b1);
        cause = ERR_INGEST;
      end
      // Luma plane of slot 1 fails once when the next ingest reads it back
      "prev": begin
        line_addr = env.cfg.ws_base + 1 * WS_SLOT_SIZE + WS_LUMA_OFS + 64;
        env.mem.add_error(line_addr, line_addr + 64, RESP_SLVERR, 1'b1, 1'b1, 1'b0);
        cause = ERR_INGEST;
      end
      // Luma plane of slot 2, whichever frame gets it first
      default: begin
        line_addr = env.cfg.ws_base + 2 * WS_SLOT_SIZE + WS_LUMA_OFS + 64;
        env.mem.add_error(line_addr, line_addr + 64, RESP_SLVERR, 1'b1, 1'b0, 1'b1);
        cause = ERR_INGEST;
      end
    endcase
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();

    read_reg(REG_ERR_STATUS, status);
    read_reg(REG_ERR_FIRST, first);
    read_reg(REG_ERR_ADDR, address);
    if (status != (32'h1 << cause))
      tb_error($sformatf("ERR_STATUS %02h, expected only bit %0d", status, cause));
    if (!first[31] || first[3:0] != cause)
      tb_error($sformatf("ERR_FIRST %08h, expected cause %0d", first, cause));
    if ((kind == "tile" || kind == "tile_once") && (first[6:4] > 3 || first[7]))
      tb_error($sformatf("ERR_FIRST %08h: not a tile read", first));
    if (kind == "ingest" && (first[6:4] != 4 || first[7]))
      tb_error($sformatf("ERR_FIRST %08h: not an ingest read", first));
    if (kind == "prev" && (first[6:4] != 5 || first[7]))
      tb_error($sformatf("ERR_FIRST %08h: not a previous-plane read", first));
    if (kind == "write" && (first[6:4] != 0 || !first[7]))
      tb_error($sformatf("ERR_FIRST %08h: not a write", first));
    if (address[31:6] != line_addr[31:6])
      tb_error($sformatf("ERR_ADDR %08h, error injected at %08h", address, line_addr));
    if (env.mem.regions[0].hits == 0) tb_error("the error address was never accessed");
  endtask
endclass

// One 3840x2160 pair at 60 Hz: cycles and tile read bytes of each interpolated frame
class fst_test_perf extends fst_test;
  longint unsigned tile_bytes[$];

  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  virtual task after_record(int unsigned number);
    logic [31:0] value;
    read_reg(REG_RD_BYTES_TILE, value);
    tile_bytes.push_back(value);
  endtask

  task body();
    int unsigned measured = 0;
    longint unsigned frame_bytes = 64'd3840 * 2160 * 4;
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.sink_stall_pct = 0;
    env.cfg.line_hold_pct = 0;
    env.cfg.ar_stall_pct = 0;
    env.cfg.aw_stall_pct = 0;
    env.cfg.w_stall_pct = 0;
    env.cfg.r_gap_pct = 0;
    env.cfg.stride_pad = 0;
    env.cfg.uniform(3, 3840, 2160, 1500);
    env.cfg.paced = 0;
    env.cfg.max_outputs = 8;
    env.cfg.min_checked = 2;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();

    for (int i = 0; i + 1 < tile_bytes.size() && i < env.scoreboard.announced.size(); i++) begin
      fst_out_frame frame = env.scoreboard.announced[i];
      longint unsigned cycles = frame.last_cycle - frame.announce_cycle;
      longint unsigned bytes = tile_bytes[i+1] - tile_bytes[i];
      if (env.scoreboard.record_flags[i][OFLAG_LONE]) continue;
      measured++;
      tb_info($sformatf(
              "perf: output frame %0d interpolated in %0d cycles (target 3200000), tile reads %0d bytes, %0d.%02d frames (target 2.5)",
              i,
              cycles,
              bytes,
              bytes / frame_bytes,
              (bytes * 100 / frame_bytes) % 100
              ));
      if (cycles > 3200000) tb_error($sformatf("interpolated frame took %0d cycles", cycles));
      if (bytes * 2 > frame_bytes * 5)
        tb_error($sformatf("interpolated frame read %0d bytes", bytes));
    end
    if (measured == 0) tb_error("no interpolated frame was measured");
  endtask
endclass

// AW and W apart: a read between them sees the old value
class fst_test_reg_split extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task automatic handshake_aw(logic [CSR_ADDR_W-1:0] addr);
    virtual fst_axil_if vif = env.lite.vif;
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    do @(posedge env.ctl.clk); while (!vif.awready);
    vif.awvalid <= 1'b0;
  endtask

  task automatic handshake_w(logic [31:0] data);
    virtual fst_axil_if vif = env.lite.vif;
    vif.wvalid <= 1'b1;
    vif.wdata  <= data;
    vif.wstrb  <= 4'hF;
    do @(posedge env.ctl.clk); while (!vif.wready);
    vif.wvalid <= 1'b0;
  endtask

  task automatic take_b(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data);
    virtual fst_axil_if vif = env.lite.vif;
    int unsigned waited = 0;
    vif.bready <= 1'b1;
    do begin
      @(posedge env.ctl.clk);
      waited++;
    end while (!vif.bvalid && waited < 200);
    if (!vif.bvalid || vif.bresp != RESP_OKAY)
      tb_error($sformatf("split write %03h: no OKAY response", addr));
    void'(fst_model_reg_write(addr, data, 4'hF, int'(vif.bresp)));
    vif.bready <= 1'b0;
  endtask

  task body();
    virtual fst_axil_if vif = env.lite.vif;
    logic [31:0] value = 32'h0000_0011;
    env.lite.blocked = 1'b0;
    write_ok(REG_IRQ_ENABLE, value);
    for (int round = 0; round < 6; round++) begin
      logic [31:0] next = 32'($urandom) & 32'h3F;
      bit address_first = round[0];
      logic [CSR_ADDR_W-1:0] addr = round < 4 ? REG_IRQ_ENABLE : REG_ME_THRESH;
      logic [31:0] mask = round < 4 ? 32'h3F : 32'hFFFF;
      if (round == 4) value = 32'h200;
      if (address_first) handshake_aw(addr);
      else handshake_w(next);
      env.wait_cycles($urandom_range(4));
      // The write waits for its other half, so a read still sees the old value
      if (vif.bvalid) tb_error("write answered before both halves arrived");
      expect_reg(addr, value & mask);
      if (address_first) handshake_w(next);
      else handshake_aw(addr);
      take_b(addr, next);
      value = next;
      expect_reg(addr, value & mask);
    end
  endtask
endclass

// Every mode policy in turn, one per output frame
class fst_test_mode_policy extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  virtual task after_record(int unsigned number);
    write_ok(REG_MODE_CTRL, {16'd0, 8'($urandom), 5'd0, 3'(number % 8)});
  endtask

  task body();
    env.cfg.uniform(8, 144, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = 20;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
  endtask
endclass

// Buffers rewritten as soon as RETIRE_COUNT frees them
class fst_test_buffer_reuse extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    env.cfg.uniform(16, 128, 64, 1500);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.ring = 10;
    env.cfg.min_checked = 26;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
    for (int i = 0; i < 15; i++)
      if (!env.scoreboard.seen.exists(i)) tb_error($sformatf("frame %0d was never shown", i));
  endtask
endclass

// Traffic counters against the memory model once the block is quiet
class fst_test_counters extends fst_test;
  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    logic [31:0] value, cycles, interp;
    longint unsigned quiet = 0;
    longint unsigned last_reads = 0;
    longint unsigned expected;
    longint unsigned start_cycle;
    logic [CSR_ADDR_W-1:0] counters[5] = '{
        REG_RD_BYTES_TILE,
        REG_RD_BYTES_INGEST,
        REG_RD_BYTES_PREV,
        REG_RD_BYTES_SWIN,
        REG_RD_BYTES_FIELD
    };

    env.cfg.uniform(6, 128, 64, 3000);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = 14;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();

    // Stop output starts and wait for the memory to go quiet
    write_ok(REG_CTRL, 0);
    while (quiet < 4000) begin
      longint unsigned reads = 0;
      foreach (env.mem.reads_accepted[i]) reads += env.mem.reads_accepted[i];
      if (reads != last_reads || env.mem.reads_out != 0 || env.mem.writes_out != 0) quiet = 0;
      else quiet += 16;
      last_reads = reads;
      env.wait_cycles(16);
    end

    for (int c = 0; c < 5; c++) begin
      expected = 0;
      if (c == 0) for (int id = 0; id < 4; id++) expected += env.mem.reads_accepted[id] * 64;
      else expected = env.mem.reads_accepted[c+3] * 64;
      read_reg(counters[c], value);

      // ID 7 is shared by the estimator and the planner, which have a counter each
      if (c == 4) begin
        logic [31:0] plan;
        read_reg(REG_RD_BYTES_PLAN, plan);
        value += plan;
      end
      if (value != 32'(expected))
        tb_error($sformatf(
                 "counter %03h: %0d bytes, the memory delivered %0d", counters[c], value, expected
                 ));
    end
    read_reg(REG_WR_BYTES, value);
    if (value != 32'(env.mem.writes_accepted * 64))
      tb_error($sformatf(
               "WR_BYTES %0d, the memory accepted %0d writes", value, env.mem.writes_accepted));
    read_reg(REG_INTERP_EN_COUNT, interp);
    read_reg(REG_CYCLE_COUNT, cycles);
    if (interp == 0 || interp > cycles)
      tb_error($sformatf("INTERP_EN_COUNT %0d of %0d cycles", interp, cycles));

    // Clear: everything restarts near zero
    write_ok(REG_CTRL, 32'h1 << CTRL_CNT_CLEAR);
    start_cycle = env.ctl.cycle;
    read_reg(REG_CYCLE_COUNT, cycles);
    if (cycles > env.ctl.cycle - start_cycle + 4)
      tb_error($sformatf("CYCLE_COUNT %0d after clear", cycles));
    for (int c = 0; c < 5; c++) expect_reg(counters[c], 0);
    expect_reg(REG_WR_BYTES, 0);
    expect_reg(REG_RD_BYTES_PLAN, 0);
    expect_reg(REG_INTERP_EN_COUNT, 0);
    expect_reg(REG_SAD_EN_COUNT, 0);
  endtask
endclass

// Random register traffic with posts and clears, checked by the model
class fst_test_reg_random extends fst_test;
  rand int unsigned operations;
  constraint c_operations {operations inside {[300 : 500]};}

  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  task body();
    fst_test_reg_unmapped map = new("map", env);
    logic [CSR_ADDR_W-1:0] writable[$] = '{
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_ERR_STATUS,
        REG_WS_BASE,
        REG_DESC_BASE,
        REG_DESC_STRIDE,
        REG_DESC_PTS_LO,
        REG_DESC_PTS_HI,
        REG_DESC_POST,
        REG_FRAME_SIZE,
        REG_IN_PERIOD,
        REG_SEARCH_RANGE,
        REG_ME_THRESH,
        REG_STATIC_THRESH,
        REG_SCENE_THRESH,
        REG_CADENCE_CTRL,
        REG_PTS_GAP,
        REG_OUT_PERIOD,
        REG_MODE_CTRL,
        REG_FALLBACK_CTRL,
        REG_POWER_CTRL,
        REG_CTRL,
        REG_ID
    };
    int unsigned posts = 0;
    env.hooks = this;
    void'(this.randomize());
    for (int i = 0; i < int'(operations); i++) begin
      logic [31:0] data;
      logic [1:0] resp;
      logic [CSR_ADDR_W-1:0] addr;
      int unsigned pick = $urandom_range(99);
      if (pick < 45) begin
        addr = map.mapped[$urandom_range(map.mapped.size()-1)];
        env.reg_read(addr, data, resp);
      end else if (pick < 50) begin
        addr = CSR_ADDR_W'($urandom_range(1023) * 4);
        env.reg_read(addr, data, resp);
      end else begin
        addr = writable[$urandom_range(writable.size()-1)];
        data = $urandom;
        // Mostly legal sizes and descriptors, so that posts are also accepted
        case (addr)
          REG_FRAME_SIZE:
          if ($urandom_range(3) != 0)
            data = {
              4'd0, 12'(64 + 4 * $urandom_range(500)), 4'd0, 12'(64 + 16 * $urandom_range(200))
            };
          REG_DESC_BASE: if ($urandom_range(3) != 0) data[5:0] = 0;
          REG_DESC_STRIDE: if ($urandom_range(3) != 0) data = 64 * $urandom_range(300);
          REG_CTRL: data[CTRL_ENABLE] = 1'b0;
          default: ;
        endcase
        if (addr == REG_DESC_POST) posts++;
        env.reg_write(addr, data, resp, ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF);
      end
    end
    tb_info($sformatf(
            "%0d register operations, %0d posts, %0d reads with bits predicted by the model",
            operations,
            posts,
            env.model_checked_reads
            ));
    if (env.model_checked_reads < operations / 4) tb_error("the model predicted too few reads");
    if (posts == 0) tb_error("no post was made");
  endtask
endclass

// STATUS busy bits: interpolation busy at every output frame start, ingest busy seen while
// later frames are read, and all three clear once the stream is quiet
class fst_test_status_busy extends fst_test;
  int unsigned records = 0;
  int unsigned ingest_seen = 0;

  function new(string name, fst_env env);
    super.new(name, env);
  endfunction

  virtual task after_record(int unsigned number);
    logic [31:0] status;
    read_reg(REG_STATUS, status);
    records++;
    if (!status[18]) tb_error($sformatf("output frame %0d: STATUS interpolation busy clear", number));
    if (status[16]) ingest_seen++;
  endtask

  task body();
    logic [31:0] status;
    env.cfg.uniform(6, 1024, 64, 1500);
    if (!env.cfg.randomize()) tb_error("stream settings did not randomize");
    env.cfg.min_checked = 6;
    env.apply_knobs();
    env.setup_stream();
    env.run_stream();
    if (records == 0) tb_error("no output frame record seen");
    if (ingest_seen == 0) tb_error("STATUS ingest busy never seen at an output frame start");
    env.wait_cycles(2000);
    read_reg(REG_STATUS, status);
    if (status[16] || status[17])
      tb_error($sformatf("STATUS %08h: ingest or estimation busy once the stream is quiet", status));
  endtask
endclass
