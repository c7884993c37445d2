// Unit testbench of the storage wrappers fst_fifo, fst_ram_1p and fst_ram_1r1w
`timescale 1ns / 1ps

module tb_storage;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 20000;

  logic clk;
  logic rst_n;
  int fails;
  int pops_total;
  string test_name;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Flop and RAM storage, power-of-two and odd depths
  for (genvar g = 0; g < 4; g++) begin : g_dut
    localparam int unsigned DEPTH = (g % 2 == 1) ? 5 : 8;
    localparam bit RAM_STORAGE = (g >= 2);

    logic push;
    logic pop;
    logic full;
    logic empty;
    logic valid;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;
    logic [$clog2(DEPTH+1)-1:0] level;
    logic [WIDTH-1:0] model[$];
    int push_pct;

    fst_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .RAM_STORAGE(RAM_STORAGE)
    ) u_fifo (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_push (push),
        .i_wdata(wdata),
        .o_full (full),
        .i_pop  (pop),
        .o_rdata(rdata),
        .o_empty(empty),
        .o_valid(valid),
        .o_level(level)
    );

    // Push rate drifts so the FIFO runs both nearly empty and nearly full
    always @(negedge clk) begin
      if ($urandom % 500 == 0) push_pct = 20 + $urandom % 60;
      push  = rst_n && !full && ($urandom % 100) < 32'(push_pct);
      wdata = WIDTH'($urandom);
      pop   = rst_n && valid && ($urandom % 100) < 50;
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (valid != (model.size() != 0) || empty == valid) begin
          fails++;
          $display("FIFO %0d: valid or empty wrong", g);
        end
        if (32'(level) != model.size() || full != (model.size() == DEPTH)) begin
          fails++;
          $display("FIFO %0d: level or full wrong", g);
        end
        if (pop) begin
          if (rdata != model[0]) begin
            fails++;
            $display("FIFO %0d: read %h, expected %h", g, rdata, model[0]);
          end
          void'(model.pop_front());
          pops_total++;
        end
        if (push) model.push_back(wdata);
      end
    end

    initial push_pct = 50;
  end

  // RAMs, one small and one over 4,096 bits, so the macro grid is covered too
  int ram_reads[2];
  int tp_reads[2];
  int tp_collisions[2];

  for (genvar g = 0; g < 2; g++) begin : g_ram
    localparam int unsigned RAM_WIDTH = (g == 0) ? 16 : 100;
    localparam int unsigned RAM_DEPTH = (g == 0) ? 24 : 300;
    localparam int unsigned TP_WIDTH = (g == 0) ? 16 : 70;
    localparam int unsigned TP_DEPTH = (g == 0) ? 24 : 200;

    // Single-port RAM, read-first
    logic ram_en;
    logic ram_we;
    logic [$clog2(RAM_DEPTH)-1:0] ram_addr;
    logic [RAM_WIDTH-1:0] ram_wdata;
    logic [RAM_WIDTH-1:0] ram_rdata;
    logic [RAM_WIDTH-1:0] ram_model[int];
    bit ram_check;
    logic [RAM_WIDTH-1:0] ram_expect;

    fst_ram_1p #(
        .WIDTH(RAM_WIDTH),
        .DEPTH(RAM_DEPTH)
    ) u_ram_1p (
        .i_clk  (clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata)
    );

    // Two-port RAM, a read of the address being written returns the old word
    logic tp_we;
    logic tp_re;
    logic [$clog2(TP_DEPTH)-1:0] tp_waddr;
    logic [$clog2(TP_DEPTH)-1:0] tp_raddr;
    logic [TP_WIDTH-1:0] tp_wdata;
    logic [TP_WIDTH-1:0] tp_rdata;
    logic [TP_WIDTH-1:0] tp_model[int];
    bit tp_check;
    logic [TP_WIDTH-1:0] tp_expect;

    fst_ram_1r1w #(
        .WIDTH(TP_WIDTH),
        .DEPTH(TP_DEPTH)
    ) u_ram_1r1w (
        .i_clk  (clk),
        .i_we   (tp_we),
        .i_waddr(tp_waddr),
        .i_wdata(tp_wdata),
        .i_re   (tp_re),
        .i_raddr(tp_raddr),
        .o_rdata(tp_rdata)
    );

    always @(negedge clk) begin
      ram_en = ($urandom % 100) < 70;
      ram_we = ($urandom % 100) < 40;
      ram_addr = $bits(ram_addr)'($urandom % RAM_DEPTH);
      ram_wdata = RAM_WIDTH'({$urandom, $urandom, $urandom, $urandom});
      tp_we = ($urandom % 100) < 50;
      tp_re = ($urandom % 100) < 50;
      tp_waddr = $bits(tp_waddr)'($urandom % TP_DEPTH);
      tp_raddr = ($urandom % 4 == 0) ? tp_waddr : $bits(tp_raddr)'($urandom % TP_DEPTH);
      tp_wdata = TP_WIDTH'({$urandom, $urandom, $urandom});
    end

    always @(posedge clk) begin
      // Data of the previous edge's reads
      if (ram_check) begin
        ram_reads[g]++;
        if (ram_rdata != ram_expect) begin
          fails++;
          $display("fst_ram_1p %0dx%0d: read %h, expected %h", RAM_DEPTH, RAM_WIDTH, ram_rdata,
                   ram_expect);
        end
      end
      if (tp_check) begin
        tp_reads[g]++;
        if (tp_rdata != tp_expect) begin
          fails++;
          $display("fst_ram_1r1w %0dx%0d: read %h, expected %h", TP_DEPTH, TP_WIDTH, tp_rdata,
                   tp_expect);
        end
      end

      ram_check = ram_en && ram_model.exists(int'(ram_addr));
      if (ram_check) ram_expect = ram_model[int'(ram_addr)];
      if (ram_en && ram_we) ram_model[int'(ram_addr)] = ram_wdata;

      tp_check = tp_re && tp_model.exists(int'(tp_raddr));
      if (tp_check) tp_expect = tp_model[int'(tp_raddr)];
      if (tp_check && tp_we && tp_waddr == tp_raddr) tp_collisions[g]++;
      if (tp_we) tp_model[int'(tp_waddr)] = tp_wdata;
    end
  end

  // Clock gate: an enable changed while the clock is high takes effect at the next edge
  logic gate_en;
  logic gate_test;
  logic gated_clk;
  int   gated_edges;
  int   expected_edges;

  fst_clkgate u_clkgate (
      .i_clk    (clk),
      .i_en     (gate_en),
      .i_test_en(gate_test),
      .o_gclk   (gated_clk)
  );

  always @(posedge gated_clk) gated_edges++;

  always @(posedge clk) begin
    if (gate_en || gate_test) expected_edges++;
    #0.5;
    gate_en   = ($urandom % 100) < 50;
    gate_test = ($urandom % 100) < 10;
  end

  initial begin
    gate_en   = 1'b0;
    gate_test = 1'b0;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "storage";
    fails = 0;
    pops_total = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (pops_total < 4 * CYCLES / 4) begin
      fails++;
      $display("too few pops: %0d", pops_total);
    end
    for (int g = 0; g < 2; g++) begin
      if (ram_reads[g] < 1000 || tp_reads[g] < 1000 || tp_collisions[g] < 100) begin
        fails++;
        $display("too few RAM reads: %0d %0d %0d", ram_reads[g], tp_reads[g], tp_collisions[g]);
      end
      $display(
          "RAM set %0d: fst_ram_1p reads %0d, fst_ram_1r1w reads %0d (%0d on the written word)", g,
          ram_reads[g], tp_reads[g], tp_collisions[g]);
    end
    if (gated_edges != expected_edges || expected_edges < CYCLES / 4) begin
      fails++;
      $display("clock gate: %0d edges, expected %0d", gated_edges, expected_edges);
    end
    $display("FIFO pops %0d, gated clock edges %0d", pops_total, gated_edges);
`ifdef FST_RAM_MACROS
    // Names the macro grids, so this build fails if the wrappers kept their arrays
    $display("fst_ram_1p %0d x %0d macros, fst_ram_1r1w %0d x %0d macros",
             g_ram[1].u_ram_1p.g_macros.ROWS, g_ram[1].u_ram_1p.g_macros.COLS,
             g_ram[1].u_ram_1r1w.g_macros.ROWS, g_ram[1].u_ram_1r1w.g_macros.COLS);
`endif
    if (fails == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, fails);
    $finish;
  end

endmodule
