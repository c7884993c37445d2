// One expected output frame, as given by the scoreboard
class fst_out_frame;
  int unsigned index;
  int unsigned width;
  int unsigned height;
  bit check_pixels = 1'b0;
  int expected[];
  int unsigned undefined;
  int unsigned received[];
  int unsigned mismatches;
  longint unsigned announce_cycle;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
endclass

// AXI4-Stream sink with frame structure checks
class fst_axis_sink;
  virtual fst_axis_if vif;

  // Knobs
  int unsigned stall_pct = 0;
  int unsigned line_hold_pct = 0;
  int unsigned max_report = 5;

  // Frames announced by the scoreboard, and finished frames back to it
  fst_out_frame expected[$];
  mailbox #(fst_out_frame) done;

  // State
  fst_out_frame current;
  int unsigned beat;
  int unsigned hold;
  int unsigned frames_done;
  int unsigned pixel_errors;
  int unsigned structure_errors;
  longint unsigned beats_accepted;
  longint unsigned stall_cycles;
  longint unsigned cycle;

  function new(virtual fst_axis_if vif);
    this.vif = vif;
    done = new();
  endfunction

  function void clear_state();
    expected.delete();
    current = null;
    beat = 0;
    hold = 0;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        clear_state();
        vif.tready <= 1'b0;
        continue;
      end
      cycle++;
      if (vif.tvalid && vif.tready) take(vif.tdata, vif.tuser[0], vif.tlast);
      if (vif.tvalid && !vif.tready) stall_cycles++;
      vif.tready <= next_ready();
    end
  endtask

  // Frames start only once the scoreboard has announced them
  function bit next_ready();
    if (current == null) begin
      if (expected.size() == 0) return 1'b0;
      current = expected.pop_front();
      current.received = new[current.width * current.height];
      beat = 0;
    end
    if (hold != 0) begin
      hold--;
      return 1'b0;
    end
    return stall_pct == 0 || $urandom_range(99) >= stall_pct;
  endfunction

  function void structure_error(string msg);
    structure_errors++;
    tb_error($sformatf("axis frame %0d beat %0d: %s", current.index, beat, msg));
  endfunction

  function void take(logic [AXIS_DATA_W-1:0] data, logic user, logic last);
    int unsigned beats_per_line = current.width / PIX_PER_BEAT;
    int unsigned total = beats_per_line * current.height;
    bit line_end = (beat % beats_per_line) == beats_per_line - 1;
    beats_accepted++;
    if (beat == 0) current.first_cycle = cycle;
    current.last_cycle = cycle;

    if (user != (beat == 0)) structure_error($sformatf("tuser %0b", user));
    if (last != line_end)
      structure_error(
          $sformatf(
          "tlast %0b at column beat %0d of %0d", last, beat % beats_per_line, beats_per_line));
    if (data[127:120] != 0) structure_error($sformatf("tdata[127:120] = %02h", data[127:120]));
    for (int k = 0; k < PIX_PER_BEAT; k++)
    current.received[beat*PIX_PER_BEAT+k] = data[k*PIX_W+:PIX_W];
    beat++;

    if (line_end && line_hold_pct != 0 && $urandom_range(99) < line_hold_pct)
      hold = beats_per_line * (1 + $urandom_range(1));

    if (beat == total) finish_frame();
  endfunction

  function void finish_frame();
    if (current.check_pixels) begin
      foreach (current.expected[i]) begin
        if (current.expected[i] < 0) continue;
        if (current.received[i] != int'(current.expected[i])) begin
          if (current.mismatches < max_report)
            tb_error($sformatf(
                     "axis frame %0d pixel (%0d, %0d): %08h, expected %08h",
                     current.index,
                     i % current.width,
                     i / current.width,
                     current.received[i],
                     current.expected[i]
                     ));
          current.mismatches++;
        end
      end
      if (current.mismatches != 0) begin
        pixel_errors += current.mismatches;
        tb_error($sformatf(
                 "axis frame %0d: %0d of %0d pixels differ",
                 current.index,
                 current.mismatches,
                 current.expected.size()
                 ));
      end
    end
    // Full-size frames are large, and only their cycles are looked at afterwards
    current.expected.delete();
    current.received.delete();
    frames_done++;
    tb_debug($sformatf("axis frame %0d done, %0dx%0d", current.index, current.width, current.height
             ));
    void'(done.try_put(current));
    current = null;
  endfunction

  // True while a beat waits that no announced frame accounts for
  function bit unexpected_beat();
    return current == null && expected.size() == 0 && vif.tvalid;
  endfunction

  function bit mid_frame();
    return current != null && beat != 0;
  endfunction
endclass
