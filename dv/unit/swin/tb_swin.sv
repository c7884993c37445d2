// Unit testbench of the search-window buffer
`include "tb_read_server.svh"

module tb_swin
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840
);

  localparam int unsigned MAX_HEIGHT = 2160;
  localparam int unsigned SWIN_ID = 6;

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

  // DUT
  logic test_mode = 1'b0;
  logic gate_en = 1'b1;
  logic start = 1'b0;
  fst_swin_ctx_t ctx = '0;
  logic [BROW_W-1:0] row = '0;
  logic row_ready;
  logic row_release = 1'b0;
  logic rd_valid = 1'b0;
  fst_swin_req_t rd_req = '0;
  logic rd_out_valid;
  fst_swin_data_t rd_data;
  logic req_valid;
  logic req_ready = 1'b0;
  fst_rd_req_t req;
  logic resp_valid = 1'b0;
  fst_rd_resp_t resp = '0;
  logic err;
  logic busy;

  fst_swin #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_swin (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_mode  (test_mode),
      .i_gate_en    (gate_en),
      .i_start      (start),
      .i_ctx        (ctx),
      .i_row        (row),
      .o_row_ready  (row_ready),
      .i_row_release(row_release),
      .i_rd_valid   (rd_valid),
      .i_rd_req     (rd_req),
      .o_rd_valid   (rd_out_valid),
      .o_rd_data    (rd_data),
      .o_req_valid  (req_valid),
      .i_req_ready  (req_ready),
      .o_req        (req),
      .i_resp_valid (resp_valid),
      .i_resp       (resp),
      .o_err        (err),
      .o_busy       (busy)
  );

  // ------------------------------------------------------------------
  // Memory
  // ------------------------------------------------------------------
  tb_mem mem = new();
  tb_read_server server = new("swin reads", mem, 3'(SWIN_ID), CAP_SWIN);

  logic req_valid_q = 1'b0;
  fst_rd_req_t req_q;
  bit in_reset_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      server.reset();
      req_ready  <= 1'b0;
      resp_valid <= 1'b0;
      if (in_reset_q && (req_valid || rd_out_valid || row_ready))
        fail("valid or ready output high in reset");
      in_reset_q  <= 1'b1;
      req_valid_q <= 1'b0;
    end else begin
      fst_rd_resp_t beat;
      in_reset_q <= 1'b0;

      // Requests hold until taken
      if (req_valid_q && !(req_valid && req == req_q)) fail("read request dropped or changed");
      req_valid_q <= req_valid && !req_ready;
      req_q <= req;

      if (req_valid && req_ready) server.accept(req, cycle);
      req_ready <= server.next_ready();

      resp_valid <= server.respond(cycle, beat);
      resp <= beat;
    end
  end

  // ------------------------------------------------------------------
  // Reference planes and read scoreboard
  // ------------------------------------------------------------------
  int width2;
  int height2;
  int pitch;
  logic [31:0] plane_addr[2];
  logic [7:0] plane[2][];
  int num_rows;

  typedef struct {
    longint unsigned due;
    fst_swin_req_t req;
    fst_swin_data_t data;
  } expect_t;

  expect_t expected[$];
  longint unsigned reads_checked = 0;
  int err_pulses = 0;
  bit reading = 1'b0;

  function automatic int clampi(int value, int lo, int hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  function automatic logic [7:0] plane_at(int p, int x, int y);
    return plane[p][clampi(y, 0, height2 - 1)*width2+clampi(x, 0, width2 - 1)];
  endfunction

  function automatic fst_swin_data_t expect_data(fst_swin_req_t r);
    fst_swin_data_t data;
    for (int j = 0; j < BLK; j++) begin
      for (int i = 0; i < REGION; i++) data[j][i] = plane_at(int'(r.plane), int'(r.x) + i, int'(r.y) + j);
    end
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (rd_valid) begin
        expect_t e;
        e.due  = cycle + SWIN_RD_LAT;
        e.req  = rd_req;
        e.data = expect_data(rd_req);
        expected.push_back(e);
        if (!row_ready) fail($sformatf("window read in row %0d without o_row_ready", row));
      end
      if (reading && !row_ready) fail($sformatf("o_row_ready fell while row %0d was in use", row));
      if (err) err_pulses++;
      if (rd_out_valid) begin
        if (expected.size() == 0) begin
          fail("o_rd_valid without a read");
        end else begin
          expect_t e;
          e = expected.pop_front();
          if (e.due != cycle) fail($sformatf("read returned after %0d cycles", cycle - e.due + SWIN_RD_LAT));
          if (rd_data != e.data) begin
            for (int j = 0; j < BLK; j++) begin
              for (int i = 0; i < REGION; i++) begin
                if (rd_data[j][i] != e.data[j][i])
                  fail($sformatf("plane %0d read (%0d, %0d) byte (%0d, %0d): %h, expected %h",
                                 int'(e.req.plane), int'(e.req.x), int'(e.req.y), i, j, rd_data[j][i], e.data[j][i]));
              end
            end
          end
          reads_checked++;
        end
      end
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail("window read not returned");
        void'(expected.pop_front());
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------
  int read_gap_pct = 10;
  int reads_per_row = 48;
  int err_lines = 0;
  longint unsigned row_wait_cycles = 0;

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int cycles = 4);
    rst_n <= 1'b0;
    start <= 1'b0;
    rd_valid <= 1'b0;
    row_release <= 1'b0;
    reading = 1'b0;
    tick(cycles);
    rst_n <= 1'b1;
  endtask

  // Random plane contents, reference copies with error beats taken as zero
  task automatic setup_pair(int w2, int h2, int num_err);
    width2  = w2;
    height2 = h2;
    pitch   = ((w2 + 63) / 64) * 64;
    num_rows = (h2 + 7) / 8;
    plane_addr[0] = 32'h0100_0000 + 32'($urandom_range(0, 255) * 64);
    plane_addr[1] = 32'h0400_0000 + 32'($urandom_range(0, 255) * 64);
    server.legal_lo.delete();
    server.legal_hi.delete();
    server.err_line.delete();
    server.clear_counts();
    mem.clear();
    for (int p = 0; p < 2; p++) begin
      plane[p] = new[w2 * h2];
      server.add_legal(plane_addr[p], plane_addr[p] + 32'(h2 * pitch));
      for (int v = 0; v < h2; v++) begin
        for (int u = 0; u < pitch; u++) begin
          logic [7:0] value = 8'($urandom());
          mem.write_byte(plane_addr[p] + 32'(v * pitch + u), value);
          if (u < w2) plane[p][v*w2+u] = value;
        end
      end
    end

    // Error lines: the first and last line of a plane and random ones
    for (int k = 0; k < num_err; k++) begin
      int p = k % 2;
      int v = k < 2 ? 0 : (k < 4 ? h2 - 1 : $urandom_range(0, h2 - 1));
      int chunk = k < 2 ? 0 : (k < 4 ? pitch / 64 - 1 : $urandom_range(0, pitch / 64 - 1));
      logic [31:0] line = plane_addr[p] + 32'(v * pitch + 64 * chunk);
      logic [1:0] beats = k < 4 ? 2'b11 : 2'($urandom_range(1, 3));
      server.err_line[line] = beats;
      for (int b = 0; b < 2; b++) begin
        if (beats[b]) begin
          for (int u = 64 * chunk + 32 * b; u < 64 * chunk + 32 * b + 32; u++) begin
            if (u < w2) plane[p][v*w2+u] = 8'd0;
          end
        end
      end
    end
  endtask

  task automatic pulse_start();
    ctx.a_plane <= plane_addr[0];
    ctx.b_plane <= plane_addr[1];
    ctx.pitch <= SIZE_W'(pitch);
    ctx.width2 <= SIZE_W'(width2);
    ctx.height2 <= SIZE_W'(height2);
    row <= '0;
    start <= 1'b1;
    tick();
    start <= 1'b0;
    err_pulses = 0;
    reads_checked = 0;
    row_wait_cycles = 0;
  endtask

  // Positions inside the window of row by: every x mod 16, both vertical limits, x past
  // both edges
  function automatic fst_swin_req_t pick_read(int by, int k);
    fst_swin_req_t r;
    int ylo = 8 * by - 24;
    int yhi = 8 * by + 24;
    int x;
    int y;
    r.plane = fst_plane_e'($urandom_range(0, 1));
    x = $urandom_range(0, width2 + 103) - 56;
    y = ylo + $urandom_range(0, 48);
    if (k < 16) x = 16 * $urandom_range(0, (width2 + 48) / 16) - 48 + k;
    if (k == 16) y = ylo;
    if (k == 17) y = yhi;
    if (k == 18) x = -56 + $urandom_range(0, 8);
    if (k == 19) x = width2 - $urandom_range(0, 9);
    if (k == 20) x = width2 + 40;
    if (k == 21) begin
      x = -1;
      y = ylo;
    end
    if (k == 22) begin
      x = width2 - 1;
      y = yhi;
    end
    r.x = fst_coord_t'(x);
    r.y = fst_coord_t'(y);
    return r;
  endfunction

  task automatic wait_row_ready(int by);
    longint unsigned t0 = cycle;
    tick();
    while (!row_ready) begin
      if (cycle - t0 > 400000) begin
        fail($sformatf("row %0d never ready", by));
        return;
      end
      tick();
    end
    row_wait_cycles += cycle - t0 - 1;
  endtask

  // Steps through every block row; stop_row < 0 runs the pair to the end
  task automatic run_rows(int stop_row = -1, int stop_read = 0);
    for (int by = 0; by < num_rows; by++) begin
      int n = reads_per_row;
      wait_row_ready(by);
      reading = 1'b1;
      for (int k = 0; k < n;) begin
        if ($urandom_range(99) < read_gap_pct) begin
          rd_valid <= 1'b0;
        end else begin
          rd_valid <= 1'b1;
          rd_req <= pick_read(by, k);
          k++;
        end
        tick();
        if (by == stop_row && k == stop_read) begin
          rd_valid <= 1'b0;
          return;
        end
      end
      // Release with the last read, just after it, or once its data is back
      case ($urandom_range(0, 3))
        0: ;
        1: rd_valid <= 1'b0;
        default: begin
          rd_valid <= 1'b0;
          tick(SWIN_RD_LAT + $urandom_range(0, 3));
        end
      endcase
      reading = 1'b0;
      row_release <= 1'b1;
      tick();
      rd_valid <= 1'b0;
      row_release <= 1'b0;
      row <= row + 1'b1;
    end
  endtask

  // End of pair: idle, every line read exactly once, every read returned
  task automatic finish_pair();
    longint unsigned t0 = cycle;
    while (busy || !server.idle()) begin
      if (cycle - t0 > 2000) begin
        fail($sformatf("o_busy %0d and %0d reads in flight long after the last row", busy,
                       server.pend.size()));
        break;
      end
      tick();
    end
    tick(SWIN_RD_LAT + 2);
    if (busy) fail("o_busy high after the pair");
    for (int p = 0; p < 2; p++) begin
      for (int v = 0; v < height2; v++) begin
        for (int c = 0; c < pitch / 64; c++) begin
          logic [31:0] line = plane_addr[p] + 32'(v * pitch + 64 * c);
          if (!server.read_count.exists(line)) fail($sformatf("plane %0d line %0d word %0d never read", p, v, c));
          else if (server.read_count[line] != 1)
            fail($sformatf("plane %0d line %0d word %0d read %0d times", p, v, c, server.read_count[line]));
        end
      end
    end
    if (server.accepted != server.returned) fail("reads accepted and returned differ");
    if (err_pulses != int'(server.err_beats))
      fail($sformatf("%0d o_err pulses for %0d error beats", err_pulses, server.err_beats));
    $display("pair %0dx%0d: %0d window reads checked, %0d memory reads, %0d error beats, most outstanding %0d, row wait %0d cycles",
             width2, height2, reads_checked, server.accepted, server.err_beats, server.max_outstanding, row_wait_cycles);
    server.errors = 0;
  endtask

  task automatic run_pair(int w2, int h2, int num_err = 0);
    setup_pair(w2, h2, num_err);
    pulse_start();
    run_rows();
    finish_pair();
  endtask

  function automatic int rand_w2();
    return 8 * $urandom_range(4, 40);
  endfunction

  function automatic int rand_h2();
    return 2 * $urandom_range(16, 90);
  endfunction

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  initial begin
    int seed_errors;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 3000000;
    rst_n = 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick();

    case (test_name)
      "basic": begin
        server.stall_pct = 10;
        server.gap_pct = 10;
        repeat (3) run_pair(rand_w2(), rand_h2());
      end
      "edges": begin
        server.stall_pct = 5;
        run_pair(32, 32);
        run_pair(320, 180);
        reads_per_row = 32;
        run_pair(1920, 32);
        run_pair(8 * $urandom_range(4, 12), 34);
      end
      "stall": begin
        server.stall_pct = 60;
        server.gap_pct = 50;
        read_gap_pct = 40;
        reads_per_row = 24;
        repeat (2) run_pair(rand_w2(), rand_h2());
      end
      "err": begin
        server.gap_pct = 20;
        run_pair(rand_w2(), rand_h2(), 8);
        run_pair(rand_w2(), 32, 4);
        // A clean pair after errors
        run_pair(rand_w2(), rand_h2());
      end
      "reset": begin
        server.stall_pct = 20;
        server.gap_pct = 20;
        setup_pair(rand_w2(), 2 * $urandom_range(40, 90), 0);
        pulse_start();
        run_rows($urandom_range(1, num_rows - 2), $urandom_range(1, 40));
        tick($urandom_range(0, 300));
        do_reset($urandom_range(1, 6));
        setup_pair(rand_w2(), rand_h2(), 0);
        pulse_start();
        run_rows();
        finish_pair();

        // Reset while loading the first rows, then a start in the first cycle after it
        setup_pair(rand_w2(), rand_h2(), 0);
        pulse_start();
        tick($urandom_range(20, 400));
        do_reset(2);
        setup_pair(rand_w2(), rand_h2(), 2);
        pulse_start();
        run_rows();
        finish_pair();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    errors += server.errors;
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
