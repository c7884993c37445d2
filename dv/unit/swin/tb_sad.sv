// Unit testbench of the SAD array
module tb_sad
  import fst_pkg::*;
  import fst_me_pkg::*;
;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  string test_name;
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // DUT
  logic test_mode = 1'b0;
  logic gate_en = 1'b1;
  logic in_valid = 1'b0;
  fst_blk_t cur = '0;
  fst_blk_t cand = '0;
  fst_sad_tag_t tag = '0;
  logic out_valid;
  logic [SAD_W-1:0] sad;
  fst_sad_tag_t out_tag;
  logic clk_en;

  fst_sad_array u_sad (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_test_mode(test_mode),
      .i_gate_en  (gate_en),
      .i_valid    (in_valid),
      .i_cur      (cur),
      .i_cand     (cand),
      .i_tag      (tag),
      .o_valid    (out_valid),
      .o_sad      (sad),
      .o_tag      (out_tag),
      .o_clk_en   (clk_en)
  );

  // ------------------------------------------------------------------
  // Scoreboard
  // ------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    int sad;
    fst_sad_tag_t tag;
  } expect_t;

  expect_t expected[$];
  logic [SAD_LAT+1:0] valid_history = '0;
  longint unsigned checked = 0;
  longint unsigned idle_cycles = 0;
  longint unsigned gated_cycles = 0;
  bit in_reset_q = 1'b0;

  function automatic int block_sad(fst_blk_t a, fst_blk_t b);
    int sum = 0;
    for (int k = 0; k < BLK_PIX; k++) sum += a[k] > b[k] ? int'(a[k]) - int'(b[k]) : int'(b[k]) - int'(a[k]);
    return sum;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      valid_history <= '0;
      if (in_reset_q && out_valid) fail("o_valid high in reset");
      in_reset_q <= 1'b1;
    end else begin
      logic [SAD_LAT+1:0] history;
      in_reset_q <= 1'b0;
      history = {valid_history[SAD_LAT:0], in_valid};
      valid_history <= history;
      if (in_valid) begin
        expect_t e;
        e.due = cycle + SAD_LAT;
        e.sad = block_sad(cur, cand);
        e.tag = tag;
        expected.push_back(e);
      end

      // Result exactly SAD_LAT cycles later
      if (out_valid) begin
        if (expected.size() == 0 || expected[0].due != cycle) begin
          fail("o_valid without a candidate due");
        end else begin
          expect_t e;
          e = expected.pop_front();
          if (int'(sad) != e.sad || out_tag != e.tag)
            fail($sformatf("SAD %0d tag %h, expected %0d tag %h", sad, out_tag, e.sad, e.tag));
          checked++;
        end
      end
      if (expected.size() != 0 && expected[0].due <= cycle) begin
        fail("candidate result missing");
        void'(expected.pop_front());
      end

      // Clock enable: open while a candidate is inside, shut once the tree has drained
      if (test_mode || !gate_en) begin
        if (!clk_en) fail($sformatf("o_clk_en low with the gate forced open (test mode %0d, gate enable %0d)", test_mode, gate_en));
      end else begin
        if (history[SAD_LAT-1:1] != '0 && !clk_en) fail("o_clk_en low with a candidate in the tree");
        if (history == '0) begin
          idle_cycles++;
          if (clk_en) fail("o_clk_en high with the array idle");
          else gated_cycles++;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  function automatic fst_blk_t rand_block(int kind);
    fst_blk_t b;
    for (int k = 0; k < BLK_PIX; k++) begin
      case (kind)
        0: b[k] = 8'd0;
        1: b[k] = 8'd255;
        default: b[k] = 8'($urandom());
      endcase
    end
    return b;
  endfunction

  // Candidates at full rate with random gaps and idle stretches
  task automatic traffic(int count, int gap_pct, int idle_pct);
    for (int n = 0; n < count;) begin
      int roll = $urandom_range(99);
      if (roll < idle_pct) begin
        in_valid <= 1'b0;
        tick($urandom_range(1, 12));
      end else if (roll < idle_pct + gap_pct) begin
        in_valid <= 1'b0;
        tick();
      end else begin
        int kind = $urandom_range(0, 9);
        in_valid <= 1'b1;
        tag <= fst_sad_tag_t'($urandom());
        case (kind)
          0: begin
            cur  <= rand_block(0);
            cand <= rand_block(1);
          end
          1: begin
            cur  <= rand_block(1);
            cand <= rand_block(0);
          end
          2: begin
            fst_blk_t b = rand_block(2);
            cur  <= b;
            cand <= b;
          end
          default: begin
            cur  <= rand_block(2);
            cand <= rand_block(2);
          end
        endcase
        tick();
        n++;
      end
    end
    in_valid <= 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sad_rand";
    rst_n = 1'b0;
    tick(3);
    rst_n <= 1'b1;

    case (test_name)
      "sad_rand": begin
        traffic(20000, 20, 5);
        tick(20);
      end
      "sad_gate": begin
        traffic(2000, 30, 20);
        tick(30);
        test_mode <= 1'b1;
        traffic(2000, 30, 20);
        tick(30);
        test_mode <= 1'b0;
        gate_en <= 1'b0;
        traffic(2000, 30, 20);
        tick(30);
        gate_en <= 1'b1;
        traffic(2000, 10, 2);

        // Reset with candidates inside, and a candidate in the first cycle after it
        rst_n <= 1'b0;
        in_valid <= 1'b0;
        tick($urandom_range(1, 4));
        rst_n <= 1'b1;
        traffic(2000, 30, 20);
        tick(30);
        if (gated_cycles == 0) fail("the array was never gated");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (expected.size() != 0) fail($sformatf("%0d results missing", expected.size()));
    $display("%0d SADs checked, %0d idle cycles gated", checked, gated_cycles);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

endmodule
