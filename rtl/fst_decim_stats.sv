// Ingest statistics: takes plane bytes four at a time in raster order with the matching
// previous-plane bytes, packs the luma plane lines, and accumulates the block SADs of one
// block row, the frame SAD, the static count and the histogram. Block statistics and the
// static map are packed as the last plane row of each block row passes. A beat that
// completes any line is taken only when the write FIFO has room for all its lines, and no
// other beat is taken until those lines are pushed, so the pushes never meet.
module fst_decim_stats
  import fst_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH  = 3840,
    localparam int unsigned MAX_BLOCKS = MAX_WIDTH / BLOCK_SIZE,
    localparam int unsigned HIST_W     = 2 * (SIZE_W - 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame setup, held for the whole frame
    input logic                  i_start,
    input logic                  i_prev_en,
    input logic [    SIZE_W-4:0] i_beat_last,
    input logic [    SIZE_W-2:0] i_row_last,
    input logic [    SIZE_W-1:0] i_plane_pitch,
    input logic [    SIZE_W-3:0] i_stat_pitch,
    input logic [          13:0] i_static_thresh,
    input logic [AXI_ADDR_W-1:0] i_slot_base,

    // plane bytes and previous-plane beats
    input  logic                  i_plane_valid,
    input  logic [          31:0] i_plane_data,
    output logic                  o_plane_pop,
    input  logic                  i_prev_valid,
    input  logic [AXI_DATA_W-1:0] i_prev_data,
    output logic                  o_prev_pop,

    // write lines
    output logic              o_push,
    output fst_wr_req_t       o_line,
    input  logic        [2:0] i_wr_free,

    // results
    output logic                             o_done,
    output logic [         31:0]             o_frame_sad,
    output logic [         31:0]             o_static_count,
    output logic [HIST_BINS-1:0][HIST_W-1:0] o_hist
);

  localparam int unsigned BLOCK_W = SIZE_W - 4;
  localparam int unsigned RAM_ADDR_W = (MAX_BLOCKS > 1) ? $clog2(MAX_BLOCKS) : 1;
  localparam int unsigned SAD_W = 14;
  localparam int unsigned WORDS_PER_LINE = LINE_BYTES / 2;

  // Pop decision
  logic active_r;
  logic [SIZE_W-4:0] beat_r;
  logic [SIZE_W-2:0] row_r;
  logic last_row_r;
  logic row_end;
  logic first_row;
  logic stat_row;
  logic plane_end;
  logic stat_end;
  logic map_end;
  logic [1:0] lines_needed;
  logic event_busy;
  logic pop;
  logic [31:0] prev_bytes;

  assign row_end = (beat_r == i_beat_last);
  assign first_row = (row_r[2:0] == 3'd0);
  assign stat_row = (row_r[2:0] == 3'd7) || last_row_r;
  assign plane_end = (beat_r[3:0] == 4'd15) || row_end;
  assign stat_end = stat_row && ((beat_r[5:0] == 6'd63) || row_end);
  assign map_end = stat_row && row_end;
  assign lines_needed = 2'(plane_end) + 2'(stat_end) + 2'(map_end);

  assign pop = active_r && i_plane_valid && (!i_prev_en || i_prev_valid) && !event_busy
      && (i_wr_free >= {1'b0, lines_needed});
  assign o_plane_pop = pop;
  assign o_prev_pop = pop && i_prev_en && ((beat_r[2:0] == 3'd7) || row_end);
  assign prev_bytes = i_prev_data[32*beat_r[2:0]+:32];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      beat_r <= '0;
      row_r <= '0;
      last_row_r <= 1'b0;
    end else begin
      last_row_r <= !i_start && (row_r == i_row_last);
      if (i_start) begin
        active_r <= 1'b1;
        beat_r <= '0;
        row_r <= '0;
      end else if (pop) begin
        if (row_end) begin
          beat_r <= '0;
          row_r  <= row_r + 1'b1;
          if (last_row_r) begin
            active_r <= 1'b0;
          end
        end else begin
          beat_r <= beat_r + 1'b1;
        end
      end
    end
  end

  // Stage 1: taken bytes
  logic s1_valid_r;
  logic s1_first_r;
  logic s1_first_row_r;
  logic s1_stat_row_r;
  logic s1_plane_end_r;
  logic s1_stat_end_r;
  logic s1_map_end_r;
  logic s1_row_end_r;
  logic [BLOCK_W-1:0] s1_block_r;
  logic [31:0] s1_luma_r;
  logic [31:0] s1_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      s1_first_r <= !beat_r[0];
      s1_first_row_r <= first_row;
      s1_stat_row_r <= stat_row;
      s1_plane_end_r <= plane_end;
      s1_stat_end_r <= stat_end;
      s1_map_end_r <= map_end;
      s1_row_end_r <= row_end;
      s1_block_r <= beat_r[SIZE_W-4:1];
      s1_luma_r <= i_plane_data;
      s1_prev_r <= prev_bytes;
    end
  end

  // Block-row accumulators, read when a block's first beat is taken
  logic [SAD_W-1:0] acc_rdata;
  logic acc_we;
  logic [RAM_ADDR_W-1:0] acc_waddr;
  logic [SAD_W-1:0] acc_wdata;

  fst_ram_1r1w #(
      .WIDTH(SAD_W),
      .DEPTH(MAX_BLOCKS)
  ) u_acc_ram (
      .i_clk  (i_clk),
      .i_we   (acc_we),
      .i_waddr(acc_waddr),
      .i_wdata(acc_wdata),
      .i_re   (pop && !beat_r[0] && !first_row),
      .i_raddr(RAM_ADDR_W'(beat_r[SIZE_W-4:1])),
      .o_rdata(acc_rdata)
  );

  // Stage 2: differences and bin counts
  logic s2_valid_r;
  logic s2_first_r;
  logic s2_stat_row_r;
  logic s2_stat_end_r;
  logic s2_map_end_r;
  logic s2_row_end_r;
  logic [BLOCK_W-1:0] s2_block_r;
  logic [SAD_W-1:0] s2_acc_r;
  logic [3:0][7:0] s2_diff_r;
  logic [HIST_BINS-1:0][2:0] s2_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_first_r <= s1_first_r;
      s2_stat_row_r <= s1_stat_row_r;
      s2_stat_end_r <= s1_stat_end_r;
      s2_map_end_r <= s1_map_end_r;
      s2_row_end_r <= s1_row_end_r;
      s2_block_r <= s1_block_r;
      s2_acc_r <= s1_first_row_r ? '0 : acc_rdata;
      for (int k = 0; k < 4; k++) begin
        logic [8:0] up;
        logic [7:0] down;
        up   = {1'b0, s1_luma_r[8*k+:8]} - {1'b0, s1_prev_r[8*k+:8]};
        down = s1_prev_r[8*k+:8] - s1_luma_r[8*k+:8];
        if (!i_prev_en) begin
          s2_diff_r[k] <= '0;
        end else begin
          s2_diff_r[k] <= up[8] ? down : up[7:0];
        end
      end
      for (int b = 0; b < HIST_BINS; b++) begin
        logic [2:0] count;
        count = '0;
        for (int k = 0; k < 4; k++) begin
          count = count + 3'(s1_luma_r[8*k+4+:4] == 4'(b));
        end
        s2_count_r[b] <= count;
      end
    end
  end

  // Stage 3: beat SAD and histogram
  logic s3_valid_r;
  logic s3_first_r;
  logic s3_stat_row_r;
  logic s3_stat_end_r;
  logic s3_map_end_r;
  logic s3_row_end_r;
  logic [BLOCK_W-1:0] s3_block_r;
  logic [SAD_W-1:0] s3_acc_r;
  logic [9:0] s3_sad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_first_r <= s2_first_r;
      s3_stat_row_r <= s2_stat_row_r;
      s3_stat_end_r <= s2_stat_end_r;
      s3_map_end_r <= s2_map_end_r;
      s3_row_end_r <= s2_row_end_r;
      s3_block_r <= s2_block_r;
      s3_acc_r <= s2_acc_r;
      s3_sad_r <= ({2'd0, s2_diff_r[0]} + {2'd0, s2_diff_r[1]})
          + ({2'd0, s2_diff_r[2]} + {2'd0, s2_diff_r[3]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_hist <= '0;
    end else if (s2_valid_r) begin
      for (int b = 0; b < HIST_BINS; b++) begin
        o_hist[b] <= o_hist[b] + HIST_W'(s2_count_r[b]);
      end
    end
  end

  // Stage 4: block sum on the block's second beat
  logic [SAD_W-1:0] run_r;
  logic s4_valid_r;
  logic s4_stat_row_r;
  logic s4_stat_end_r;
  logic s4_map_end_r;
  logic s4_row_end_r;
  logic [BLOCK_W-1:0] s4_block_r;
  logic [SAD_W-1:0] s4_sad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r && !s3_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r && s3_first_r) begin
      run_r <= s3_acc_r + SAD_W'(s3_sad_r);
    end
    if (s3_valid_r && !s3_first_r) begin
      s4_stat_row_r <= s3_stat_row_r;
      s4_stat_end_r <= s3_stat_end_r;
      s4_map_end_r <= s3_map_end_r;
      s4_row_end_r <= s3_row_end_r;
      s4_block_r <= s3_block_r;
      s4_sad_r <= run_r + SAD_W'(s3_sad_r);
    end
  end

  assign acc_we = s4_valid_r && !s4_stat_row_r;
  assign acc_waddr = RAM_ADDR_W'(s4_block_r);
  assign acc_wdata = s4_sad_r;

  // Stage 5: finished blocks
  logic block_final;
  logic block_static;
  logic s5_valid_r;
  logic s5_stat_end_r;
  logic s5_map_end_r;
  logic s5_row_end_r;
  logic s6_valid_r;
  logic s6_map_end_r;
  logic [WORDS_PER_LINE-1:0][15:0] stat_line_r;
  logic [MAX_BLOCKS-1:0] map_r;
  logic push_plane;
  logic push_stat;
  logic push_map;

  assign block_final  = s4_valid_r && s4_stat_row_r;
  assign block_static = i_prev_en && (s4_sad_r <= i_static_thresh);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_stat_end_r <= s4_stat_end_r;
      s5_map_end_r  <= s4_map_end_r;
      s5_row_end_r  <= s4_row_end_r;
    end
    if (s5_valid_r) begin
      s6_map_end_r <= s5_map_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_frame_sad <= '0;
      o_static_count <= '0;
    end else if (block_final) begin
      o_frame_sad <= o_frame_sad + 32'(s4_sad_r);
      o_static_count <= o_static_count + 32'(block_static);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start || push_stat) begin
      stat_line_r <= '0;
    end else if (block_final) begin
      stat_line_r[s4_block_r[4:0]] <= {block_static, 1'b0, s4_sad_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start || push_map) begin
      map_r <= '0;
    end else if (block_final) begin
      map_r[s4_block_r] <= block_static;
    end
  end

  // Plane line packing
  logic [LINE_BYTES/4-1:0][31:0] plane_line_r;

  always_ff @(posedge i_clk) begin
    if (i_start || push_plane) begin
      plane_line_r <= '0;
    end else if (pop) begin
      plane_line_r[beat_r[3:0]] <= i_plane_data;
    end
  end

  // Line pushes and addresses. The workspace offsets are far more aligned than any
  // pitch, so the first row ends are formed with an OR instead of an add.
  logic [AXI_ADDR_W-1:0] plane_addr_r;
  logic [AXI_ADDR_W-1:0] plane_next_row_r;
  logic [AXI_ADDR_W-1:0] stat_addr_r;
  logic [AXI_ADDR_W-1:0] stat_next_row_r;
  logic [AXI_ADDR_W-1:0] map_addr_r;

  assign push_plane = s1_valid_r && s1_plane_end_r;
  assign push_stat  = s5_valid_r && s5_stat_end_r;
  assign push_map   = s6_valid_r && s6_map_end_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      plane_addr_r <= i_slot_base + WS_LUMA_OFS;
      plane_next_row_r <= i_slot_base + (WS_LUMA_OFS | AXI_ADDR_W'(i_plane_pitch));
      stat_addr_r <= i_slot_base + WS_BSTAT_OFS;
      stat_next_row_r <= i_slot_base + (WS_BSTAT_OFS | AXI_ADDR_W'(i_stat_pitch));
      map_addr_r <= i_slot_base + WS_SMAP_OFS;
    end else begin
      if (push_plane) begin
        if (s1_row_end_r) begin
          plane_addr_r <= plane_next_row_r;
          plane_next_row_r <= plane_next_row_r + AXI_ADDR_W'(i_plane_pitch);
        end else begin
          plane_addr_r <= plane_addr_r + AXI_ADDR_W'(LINE_BYTES);
        end
      end
      if (push_stat) begin
        if (s5_row_end_r) begin
          stat_addr_r <= stat_next_row_r;
          stat_next_row_r <= stat_next_row_r + AXI_ADDR_W'(i_stat_pitch);
        end else begin
          stat_addr_r <= stat_addr_r + AXI_ADDR_W'(LINE_BYTES);
        end
      end
      if (push_map) begin
        map_addr_r <= map_addr_r + AXI_ADDR_W'(LINE_BYTES);
      end
    end
  end

  assign event_busy = (s1_valid_r && (s1_plane_end_r || s1_stat_end_r || s1_map_end_r))
      || (s2_valid_r && (s2_stat_end_r || s2_map_end_r))
      || (s3_valid_r && (s3_stat_end_r || s3_map_end_r))
      || (s4_valid_r && (s4_stat_end_r || s4_map_end_r))
      || (s5_valid_r && (s5_stat_end_r || s5_map_end_r))
      || (s6_valid_r && s6_map_end_r);

  always_comb begin
    o_push = push_plane || push_stat || push_map;
    o_line = '0;
    if (push_plane) begin
      o_line.addr = plane_addr_r;
      o_line.data = plane_line_r;
    end else if (push_stat) begin
      o_line.addr = stat_addr_r;
      o_line.data = stat_line_r;
    end else begin
      o_line.addr = map_addr_r;
      o_line.data = LINE_W'(map_r);
    end
  end

  assign o_done = !active_r && !s1_valid_r && !s2_valid_r && !s3_valid_r && !s4_valid_r
      && !s5_valid_r && !s6_valid_r;

`ifndef SYNTHESIS
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(push_plane) + 32'(push_stat) + 32'(push_map) <= 1);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> i_wr_free != '0);
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> i_plane_valid && (!i_prev_en || i_prev_valid));
  a_prev_pop_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prev_pop |-> i_prev_en);
  a_events_on_second_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop && (plane_end || stat_end) |-> beat_r[0]);
  a_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> 32'(beat_r[SIZE_W-4:1]) < MAX_BLOCKS);
  a_last_row_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> last_row_r == (row_r == i_row_last));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_done);
`endif

endmodule
