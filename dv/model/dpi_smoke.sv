// Binds every import of fst_model_dpi.svh and calls the model through it
module dpi_smoke;
`include "fst_model_dpi.svh"

  int passed = 0;
  int failed = 0;

  task automatic check(input bit cond, input string what);
    if (cond) passed++;
    else begin
      failed++;
      $display("FAIL dpi: %s", what);
    end
  endtask

  initial begin
    int unsigned data, mask, lo, hi, seq_a, seq_b, phase, flags, size, sad;
    int unsigned line[16];
    int unsigned expect_line[16];
    int result;
    int vx, vy, mode, side, substitute;

    fst_model_init(1, 1, 1, 3840, 2160);
    fst_model_reset();
    void'(fst_model_reg_read(32'h000, data, mask));
    check(data == 32'h4653_5401 && mask == '1, "ID through DPI");
    check(fst_model_reg_read(32'h200, data, mask) == 2, "unmapped read");

    // red frame, 64x64, stride 256
    foreach (line[k]) line[k] = 32'h3ff0_0000;
    for (int y = 0; y < 64; y++)
      for (int x = 0; x < 64; x += 16) fst_model_mem_write_line(32'h0010_0000 + y * 256 + x * 4, line);
    fst_model_mem_write_word(32'h0010_0000, 32'h3ff0_0000);
    check(fst_model_mem_read_word(32'h0010_0004) == 32'h3ff0_0000, "memory image");

    void'(fst_model_reg_write(32'h080, 64 | (64 << 16), 15, -1));
    void'(fst_model_reg_write(32'h040, 32'h0010_0000, 15, -1));
    void'(fst_model_reg_write(32'h044, 256, 15, -1));
    fst_model_queue_level(0);
    check(fst_model_reg_write(32'h050, 0, 15, -1) == 0, "post accepted");
    check(fst_model_frame_count() == 1 && fst_model_frame_seq(0) == 0, "frame list");
    check(fst_model_frame_pts(0, lo, hi) == FST_OK && lo == 0 && hi == 0, "used timestamp");

    // luma of full red is 308, plane byte (308 + 308) >> 3 = 77
    result = fst_model_check_write(32'h0000_0000, line, expect_line);
    check(result == FST_MISMATCH && expect_line[0] == 32'h4d4d_4d4d && expect_line[8] == 0,
          "plane row through DPI");
    check(fst_model_last_error().len() > 0, "error text");
    check(fst_model_frame_slot(0) == 0, "slot of frame 0");
    check(fst_model_expected_line(0, 32'h0022_4040, expect_line) == FST_OK &&
          expect_line[4] == 32 * 32, "histogram line");
    check(fst_model_frame_stat(0, flags, sad) == FST_OK && flags == 0 && sad == 0, "frame stat");

    // the frame record's two lines finish the ingest
    for (int k = 0; k < 2; k++) begin
      void'(fst_model_expected_line(0, 32'h0022_4000 + k * 64, line));
      check(fst_model_check_write(32'h0022_4000 + k * 64, line, expect_line) == FST_OK,
            "frame record line");
    end

    fst_model_strict_timing(0);
    void'(fst_model_reg_write(32'h008, 1, 15, -1));
    result = fst_model_out_start(0, seq_a, seq_b, phase, flags, size);
    check(result == FST_OK && flags == (7 | (256 << 16)) && seq_a == 0 && seq_b == 0 && size == (64 | (64 << 16)),
          "first output record");
    check(fst_model_out_count() == 1 && fst_model_out_a_index() == 0, "output count");
    check(fst_model_retire_max() == 0, "retire bound");
    result = fst_model_out_start(32'h20, seq_a, seq_b, phase, flags, size);
    check(result == FST_INCONSISTENT && phase == 0, "ADVANCE without a second frame");
    check(fst_model_out_pixel(0, 63, 63) == 32'h3ff0_0000, "output pixel");
    fst_model_read_error(0, 32'h0010_0000, 1, -1);
    check(fst_model_out_pixel(0, 15, 0) == 0, "persistent tile error");
    fst_model_read_error(4, 32'h0010_0020, 0, -1);
    fst_model_write_error(32'h0000_0040);
    fst_model_queue_level(FST_LEVEL_UNKNOWN);
    fst_model_settle();
    check(fst_model_irq() == 0 && fst_model_irq() != FST_UNKNOWN, "interrupts disabled");

    // planner on an empty field set: confidence 0 switches softly
    fst_model_pair_field(0, 32'h0100_0000, 2);
    check(fst_model_plan_memory(32'h0100_0000, 64, 64, 0, 0, 128, 1, 1) == FST_OK, "plan");
    check(fst_model_plan_block(1, 1, vx, vy, mode, side, substitute) == FST_OK && vx == 0 &&
          vy == 0 && mode == 5 && side == 0 && substitute == 0, "plan block");
    check(fst_model_plan_row_charge(0, 1) == 16, "plan row charge");
    check(fst_model_out_block(0, 0, 0, vx, vy, mode, side, substitute) == FST_UNKNOWN,
          "LONE frame has no plan");

    // estimation of two black 64x64 planes: zero vectors at full confidence
    check(fst_model_me_pair(32'h0200_0000, 32'h0200_0000, 64, 32'h0210_0000, 64, 0, 0, 0, 64, 64,
                            64, 96, 48, 512, 1, 0) == FST_OK, "estimation");
    check(fst_model_me_raw(1, 3, 3, vx, vy, result) == FST_OK && vx == 0 && vy == 0 && result == 0,
          "raw vector");
    check(fst_model_me_record(0, 2, 1) == 32'hff00_0000, "field record");
    check(fst_model_me_pair_word(0) == 2 && fst_model_me_pair_word(2) == 16 * 255, "pair words");
    check(fst_model_me_row_candidates(0, 0) == 4 * 15, "row candidates");
    check(fst_model_me_path(1, 0, 0) == 1, "block path, predictors only");

    check(fst_model_luma10(32'h3ff0_0000) == 308, "luma");
    check(fst_model_mode_pixel(1, 100, 300, 0, 0, 128) == 200, "mode pixel");
    check(fst_model_overlap(80, 160, 3, 0, 0) == 110, "overlap");
    check(fst_model_disp_a(5, 13107) == -16 && fst_model_disp_b(5, 13107) == 64, "displacements");

    $display("dpi: %0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
