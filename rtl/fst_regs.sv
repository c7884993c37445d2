// Register block of Forestay-FRC.
// It holds every control register behind the AXI4-Lite port, checks descriptor posts and
// queues the accepted ones for the scheduler, and collects errors, interrupts, the output
// frame record and the performance counters from the rest of the block. Frame settings are
// copied into each posted descriptor, and output settings are exported as they are written
// for the scheduler to sample at output frame start.
module fst_regs
  import fst_pkg::*;
#(
    parameter bit CADENCE_EN = 1'b1,
    parameter bit BIDIR_EN = 1'b1,
    parameter bit CMF_EN = 1'b1,
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned MAX_HEIGHT = 2160
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are ignored
    input  logic [           2:0] i_csr_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are ignored
    input  logic [           2:0] i_csr_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [CSR_DATA_W-1:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,
    output logic                  o_irq,

    // Settings
    output logic                          o_enable,
    output logic         [AXI_ADDR_W-1:0] o_ws_base,
    output fst_out_cfg_t                  o_ocfg,

    // Descriptor queue
    output logic      o_desc_valid,
    output fst_desc_t o_desc,
    input  logic      i_desc_pop,

    // Scheduler events
    input logic               i_ofr_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the output frame record are kept
    input fst_ofr_ctx_t       i_ofr_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               i_retire,
    input logic               i_pts_err,
    input logic               i_discont,
    input logic               i_ing_done,
    input fst_ing_res_t       i_ing_res,
    input logic               i_started,
    input logic         [2:0] i_free_slots,
    input logic         [2:0] i_busy,

    // Bus errors
    input logic         i_bus_err_valid,
    input fst_bus_err_t i_bus_err,

    // Counter events
    input logic [NUM_RD_CLIENTS-1:0] i_rd_beat,
    input logic                      i_wr_beat,
    input logic                      i_sad_en,
    input logic                      i_interp_en
);

  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BEAT_CNT_W = 32 - $clog2(AXI_DATA_W / 8);
  localparam logic [31:0] BUILD_VALUE = {
    4'd0, 12'(MAX_HEIGHT), 8'(MAX_WIDTH / BLOCK_SIZE), 5'd0, CMF_EN, BIDIR_EN, CADENCE_EN
  };

  // Build options
  if (MAX_WIDTH % BLOCK_SIZE != 0 || MAX_WIDTH < MIN_WIDTH || MAX_WIDTH > 4080 ||
      MAX_HEIGHT < MIN_HEIGHT || MAX_HEIGHT > 4095) begin : g_bad_size
    $error("fst_regs: MAX_WIDTH or MAX_HEIGHT out of range");
  end

  // ------------------------------------------------------------------
  // Bus port
  // ------------------------------------------------------------------
  logic wr_en;
  logic [CSR_ADDR_W-1:2] wr_addr;
  logic [CSR_DATA_W-1:0] wr_data;
  logic [3:0] wr_strb;
  logic [1:0] wr_resp;
  logic rd_en;
  logic [CSR_ADDR_W-1:2] rd_addr;
  logic [CSR_DATA_W-1:0] rd_data;
  logic [1:0] rd_resp;

  fst_regs_axil u_axil (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_csr_awvalid(i_csr_awvalid),
      .o_csr_awready(o_csr_awready),
      .i_csr_awaddr (i_csr_awaddr),
      .i_csr_wvalid (i_csr_wvalid),
      .o_csr_wready (o_csr_wready),
      .i_csr_wdata  (i_csr_wdata),
      .i_csr_wstrb  (i_csr_wstrb),
      .o_csr_bvalid (o_csr_bvalid),
      .i_csr_bready (i_csr_bready),
      .o_csr_bresp  (o_csr_bresp),
      .i_csr_arvalid(i_csr_arvalid),
      .o_csr_arready(o_csr_arready),
      .i_csr_araddr (i_csr_araddr),
      .o_csr_rvalid (o_csr_rvalid),
      .i_csr_rready (i_csr_rready),
      .o_csr_rdata  (o_csr_rdata),
      .o_csr_rresp  (o_csr_rresp),
      .o_wr_en      (wr_en),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .o_wr_strb    (wr_strb),
      .i_wr_resp    (wr_resp),
      .o_rd_en      (rd_en),
      .o_rd_addr    (rd_addr),
      .i_rd_data    (rd_data),
      .i_rd_resp    (rd_resp)
  );

  // Offsets in the map
  function automatic logic reg_mapped(input logic [CSR_ADDR_W-1:0] word);
    case (word)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_STATUS,
      REG_ERR_FIRST, REG_ERR_ADDR, REG_WS_BASE,
      REG_DESC_BASE, REG_DESC_STRIDE, REG_DESC_PTS_LO, REG_DESC_PTS_HI, REG_DESC_POST,
      REG_QUEUE_STATUS, REG_RETIRE_COUNT,
      REG_FRAME_SIZE, REG_IN_PERIOD, REG_SEARCH_RANGE, REG_ME_THRESH, REG_STATIC_THRESH,
      REG_SCENE_THRESH, REG_CADENCE_CTRL, REG_PTS_GAP,
      REG_OUT_PERIOD, REG_MODE_CTRL, REG_FALLBACK_CTRL, REG_POWER_CTRL,
      REG_OUT_COUNT, REG_OUT_SEQ, REG_OUT_PHASE, REG_OUT_FLAGS, REG_OUT_SIZE,
      REG_CYCLE_COUNT, REG_SAD_EN_COUNT, REG_INTERP_EN_COUNT, REG_RD_BYTES_TILE,
      REG_RD_BYTES_INGEST, REG_RD_BYTES_PREV, REG_RD_BYTES_SWIN, REG_RD_BYTES_FIELD,
      REG_WR_BYTES, REG_RD_BYTES_PLAN, REG_FRAME_STAT, REG_FRAME_SAD:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ------------------------------------------------------------------
  // Write decode
  // ------------------------------------------------------------------
  logic [CSR_ADDR_W-1:0] wr_word;
  logic wr_hit;
  logic wr_go;

  assign wr_word = {wr_addr, 2'b00};
  assign wr_hit  = reg_mapped(wr_word);

  // A write with any strobe clear is dropped but still answered OKAY
  assign wr_go   = wr_en && wr_hit && (&wr_strb);

  function automatic logic wr_sel(input logic go, input logic [CSR_ADDR_W-1:0] word,
                                  input logic [CSR_ADDR_W-1:0] target);
    return go && (word == target);
  endfunction

  // ------------------------------------------------------------------
  // Control and settings
  // ------------------------------------------------------------------
  logic enable_r;
  logic cnt_clear_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [AXI_ADDR_W-1:12] ws_base_r;
  logic [AXI_ADDR_W-1:0] desc_base_r;
  logic [STRIDE_W-1:0] desc_stride_r;
  logic [PTS_W-1:0] desc_pts_r;
  fst_frame_cfg_t frame_cfg_r;
  fst_out_cfg_t ocfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      cnt_clear_r <= 1'b0;
      irq_enable_r <= '0;
      ws_base_r <= '0;
    end else begin
      cnt_clear_r <= 1'b0;
      if (wr_sel(wr_go, wr_word, REG_CTRL)) begin
        enable_r <= wr_data[CTRL_ENABLE];
        cnt_clear_r <= wr_data[CTRL_CNT_CLEAR];
      end
      if (wr_sel(wr_go, wr_word, REG_IRQ_ENABLE)) begin
        irq_enable_r <= wr_data[NUM_IRQ-1:0];
      end
      if (wr_sel(wr_go, wr_word, REG_WS_BASE)) begin
        ws_base_r <= wr_data[AXI_ADDR_W-1:12];
      end
    end
  end

  // Descriptor registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_base_r   <= '0;
      desc_stride_r <= '0;
      desc_pts_r    <= '0;
    end else begin
      if (wr_sel(wr_go, wr_word, REG_DESC_BASE)) begin
        desc_base_r <= wr_data;
      end
      if (wr_sel(wr_go, wr_word, REG_DESC_STRIDE)) begin
        desc_stride_r <= wr_data[STRIDE_W-1:0];
      end
      if (wr_sel(wr_go, wr_word, REG_DESC_PTS_LO)) begin
        desc_pts_r[31:0] <= wr_data;
      end
      if (wr_sel(wr_go, wr_word, REG_DESC_PTS_HI)) begin
        desc_pts_r[32] <= wr_data[0];
      end
    end
  end

  // Frame settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_cfg_r.width <= RST_WIDTH;
      frame_cfg_r.height <= RST_HEIGHT;
      frame_cfg_r.in_period <= RST_IN_PERIOD;
      frame_cfg_r.range_x <= 7'(MAX_RANGE_X);
      frame_cfg_r.range_y <= 6'(MAX_RANGE_Y);
      frame_cfg_r.me_thresh <= 16'd512;
      frame_cfg_r.static_thresh <= 14'd64;
      frame_cfg_r.scene_thresh <= 9'd128;
      frame_cfg_r.cad_en <= CADENCE_EN;
      frame_cfg_r.cad_lock_run <= CADENCE_EN ? 8'd10 : 8'd0;
      frame_cfg_r.cad_rpt_thresh <= CADENCE_EN ? 8'd16 : 8'd0;
      frame_cfg_r.pts_gap <= RST_PTS_GAP;
    end else begin
      if (wr_sel(wr_go, wr_word, REG_FRAME_SIZE)) begin
        frame_cfg_r.width  <= wr_data[SIZE_W-1:0];
        frame_cfg_r.height <= wr_data[16+:SIZE_W];
      end
      if (wr_sel(wr_go, wr_word, REG_IN_PERIOD)) begin
        frame_cfg_r.in_period <= wr_data[IN_PERIOD_W-1:0];
      end
      if (wr_sel(wr_go, wr_word, REG_SEARCH_RANGE)) begin
        frame_cfg_r.range_x <= wr_data[6:0];
        frame_cfg_r.range_y <= wr_data[21:16];
      end
      if (wr_sel(wr_go, wr_word, REG_ME_THRESH)) begin
        frame_cfg_r.me_thresh <= wr_data[15:0];
      end
      if (wr_sel(wr_go, wr_word, REG_STATIC_THRESH)) begin
        frame_cfg_r.static_thresh <= wr_data[13:0];
      end
      if (wr_sel(wr_go, wr_word, REG_SCENE_THRESH)) begin
        frame_cfg_r.scene_thresh <= wr_data[8:0];
      end
      if (CADENCE_EN && wr_sel(wr_go, wr_word, REG_CADENCE_CTRL)) begin
        frame_cfg_r.cad_en <= wr_data[0];
        frame_cfg_r.cad_lock_run <= wr_data[15:8];
        frame_cfg_r.cad_rpt_thresh <= wr_data[23:16];
      end
      if (wr_sel(wr_go, wr_word, REG_PTS_GAP)) begin
        frame_cfg_r.pts_gap <= wr_data;
      end
    end
  end

  // Output settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ocfg_r.period <= RST_OUT_PERIOD;
      ocfg_r.mode <= MODE_AUTO;
      ocfg_r.conf_thresh <= 8'd128;
      ocfg_r.fb_en <= 1'b1;
      ocfg_r.fb_step <= 8'd32;
      ocfg_r.fb_low <= 8'd64;
      ocfg_r.fb_high <= 8'd160;
      ocfg_r.gate_en <= 1'b1;
      ocfg_r.skip_static <= 1'b1;
      ocfg_r.skip_repeat <= 1'b0;
    end else begin
      if (wr_sel(wr_go, wr_word, REG_OUT_PERIOD)) begin
        ocfg_r.period <= wr_data;
      end
      if (wr_sel(wr_go, wr_word, REG_MODE_CTRL)) begin
        ocfg_r.mode <= fst_mode_e'(wr_data[2:0]);
        ocfg_r.conf_thresh <= wr_data[15:8];
      end
      if (wr_sel(wr_go, wr_word, REG_FALLBACK_CTRL)) begin
        ocfg_r.fb_en   <= wr_data[0];
        ocfg_r.fb_step <= wr_data[15:8];
        ocfg_r.fb_low  <= wr_data[23:16];
        ocfg_r.fb_high <= wr_data[31:24];
      end
      if (wr_sel(wr_go, wr_word, REG_POWER_CTRL)) begin
        ocfg_r.gate_en <= wr_data[0];
        ocfg_r.skip_static <= wr_data[1];
        ocfg_r.skip_repeat <= wr_data[2];
      end
    end
  end

  assign o_enable  = enable_r;
  assign o_ws_base = {ws_base_r, 12'h000};
  assign o_ocfg    = ocfg_r;

  // ------------------------------------------------------------------
  // Descriptor post and queue
  // ------------------------------------------------------------------
  logic post;
  logic [3:0] post_err;
  logic post_reject;
  logic push;
  logic [LEVEL_W-1:0] queue_level;
  logic [SEQ_W-1:0] next_seq;
  logic [7:0] unretired;

  assign post = wr_sel(wr_go, wr_word, REG_DESC_POST);
  assign post_reject = post && !push;

  fst_regs_desc #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_desc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_post      (post),
      .i_base      (desc_base_r),
      .i_stride    (desc_stride_r),
      .i_pts       (desc_pts_r),
      .i_cfg       (frame_cfg_r),
      .o_post_err  (post_err),
      .o_push      (push),
      .o_desc_valid(o_desc_valid),
      .o_desc      (o_desc),
      .i_desc_pop  (i_desc_pop),
      .i_retire    (i_retire),
      .o_level     (queue_level),
      .o_next_seq  (next_seq),
      .o_unretired (unretired)
  );

  assign wr_resp = (!wr_hit || post_reject) ? RESP_SLVERR : RESP_OKAY;

  // ------------------------------------------------------------------
  // Errors
  // ------------------------------------------------------------------
  logic [NUM_ERR-1:0] err_status_r;
  logic [NUM_ERR-1:0] err_kept;
  logic [NUM_ERR-1:0] err_new;
  logic [3:0] err_cause;
  logic [3:0] err_cause_r;
  logic [AXI_ID_W-1:0] err_id_r;
  logic err_write_r;
  logic [AXI_ADDR_W-1:0] err_addr_r;
  logic bus_err_ingest;
  logic bus_err_est;
  logic err_clear;
  logic err_capture;

  // Read errors take their cause from the ID and write errors from the client
  always_comb begin
    bus_err_ingest = 1'b0;
    bus_err_est = 1'b0;
    if (i_bus_err.write) begin
      bus_err_ingest = (i_bus_err.id == AXI_ID_W'(WR_DECIM));
      bus_err_est = (i_bus_err.id != AXI_ID_W'(WR_DECIM));
    end else begin
      bus_err_ingest = (i_bus_err.id == 3'd4) || (i_bus_err.id == 3'd5);
      bus_err_est = (i_bus_err.id == 3'd6) || (i_bus_err.id == 3'd7);
    end
  end

  always_comb begin
    err_new = '0;
    if (post_reject) begin
      err_new[3:0] = post_err;
    end
    err_new[ERR_PTS] = i_pts_err;
    err_new[ERR_TILE_READ] = i_bus_err_valid && !bus_err_ingest && !bus_err_est;
    err_new[ERR_INGEST] = i_bus_err_valid && bus_err_ingest;
    err_new[ERR_EST] = i_bus_err_valid && bus_err_est;
  end

  always_comb begin
    err_cause = '0;
    for (int b = NUM_ERR - 1; b >= 0; b--) begin
      if (err_new[b]) begin
        err_cause = 4'(b);
      end
    end
  end

  // A new event wins over a clear of the same bit, and the capture looks at what the clear
  // leaves, so an error arriving with the clear of the last bit is captured.
  assign err_clear = wr_sel(wr_go, wr_word, REG_ERR_STATUS);
  assign err_kept = err_clear ? (err_status_r & ~wr_data[NUM_ERR-1:0]) : err_status_r;
  assign err_capture = !(|err_kept) && (|err_new);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
      err_cause_r  <= '0;
      err_id_r     <= '0;
      err_write_r  <= 1'b0;
      err_addr_r   <= '0;
    end else begin
      err_status_r <= err_kept | err_new;
      if (err_capture) begin
        err_cause_r <= err_cause;
        err_id_r    <= '0;
        err_write_r <= 1'b0;
        err_addr_r  <= '0;
        if (err_cause < 4'(ERR_PTS)) begin
          err_addr_r <= desc_base_r;
        end else if (err_cause > 4'(ERR_PTS)) begin
          err_id_r    <= i_bus_err.write ? '0 : i_bus_err.id;
          err_write_r <= i_bus_err.write;
          err_addr_r  <= i_bus_err.addr;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Interrupts
  // ------------------------------------------------------------------
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_kept;
  logic [NUM_IRQ-1:0] irq_new;
  logic irq_clear;
  logic irq_r;

  always_comb begin
    irq_new = '0;
    irq_new[IRQ_OUT_FRAME] = i_ofr_start;
    irq_new[IRQ_RETIRE] = i_retire;
    irq_new[IRQ_ERROR] = |err_new;
    irq_new[IRQ_DISCONT] = i_discont;
    irq_new[IRQ_SCENE_CUT] = i_ing_done && i_ing_res.scene_cut;
  end

  assign irq_clear = wr_sel(wr_go, wr_word, REG_IRQ_STATUS);
  assign irq_kept  = irq_clear ? (irq_status_r & ~wr_data[NUM_IRQ-1:0]) : irq_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= irq_kept | irq_new;
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // Masked by the reset input so the line is low from the first reset cycle
  assign o_irq = i_rst_n && irq_r;

  // ------------------------------------------------------------------
  // Output frame record and ingest result
  // ------------------------------------------------------------------
  logic [31:0] out_count_r;
  logic [31:0] retire_count_r;
  logic [31:0] rec_seq_r;
  logic [PHASE_W-1:0] rec_phase_r;
  logic [NUM_OFLAG-1:0] rec_flags_r;
  logic [FADE_W-1:0] rec_fade_r;
  logic [31:0] rec_size_r;
  logic [31:0] snap_seq_r;
  logic [PHASE_W-1:0] snap_phase_r;
  logic [NUM_OFLAG-1:0] snap_flags_r;
  logic [FADE_W-1:0] snap_fade_r;
  logic [31:0] snap_size_r;
  logic [31:0] frame_stat_r;
  logic [31:0] frame_sad_r;
  logic out_count_read;

  assign out_count_read = rd_en && ({rd_addr, 2'b00} == REG_OUT_COUNT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
      retire_count_r <= '0;
      rec_seq_r <= '0;
      rec_phase_r <= '0;
      rec_flags_r <= '0;
      rec_fade_r <= '0;
      rec_size_r <= '0;
      snap_seq_r <= '0;
      snap_phase_r <= '0;
      snap_flags_r <= '0;
      snap_fade_r <= '0;
      snap_size_r <= '0;
      frame_stat_r <= '0;
      frame_sad_r <= '0;
    end else begin
      if (i_ofr_start) begin
        out_count_r <= out_count_r + 1'b1;
        rec_seq_r   <= {i_ofr_ctx.seq_b, i_ofr_ctx.seq_a};
        rec_phase_r <= i_ofr_ctx.phase;
        rec_flags_r <= i_ofr_ctx.flags;
        rec_fade_r  <= FADE_FULL - i_ofr_ctx.blend_level;
        rec_size_r  <= {4'd0, i_ofr_ctx.height, 4'd0, i_ofr_ctx.width};
      end

      // The snapshot takes the record from before this cycle's start, which is the one
      // that goes with the count being returned.
      if (out_count_read) begin
        snap_seq_r   <= rec_seq_r;
        snap_phase_r <= rec_phase_r;
        snap_flags_r <= rec_flags_r;
        snap_fade_r  <= rec_fade_r;
        snap_size_r  <= rec_size_r;
      end

      if (i_retire) begin
        retire_count_r <= retire_count_r + 1'b1;
      end

      if (i_ing_done) begin
        frame_stat_r <= {
          i_ing_res.seq,
          12'd0,
          i_ing_res.repeat_frame,
          i_ing_res.scene_cut,
          i_ing_res.prev_valid,
          i_ing_res.bad
        };
        frame_sad_r <= i_ing_res.frame_sad;
      end
    end
  end

  // ------------------------------------------------------------------
  // Performance counters
  // ------------------------------------------------------------------
  logic [31:0] cycle_count_r;
  logic [31:0] sad_en_count_r;
  logic [31:0] interp_en_count_r;
  logic [BEAT_CNT_W-1:0] rd_tile_r;
  logic [BEAT_CNT_W-1:0] rd_ingest_r;
  logic [BEAT_CNT_W-1:0] rd_prev_r;
  logic [BEAT_CNT_W-1:0] rd_swin_r;
  logic [BEAT_CNT_W-1:0] rd_field_r;
  logic [BEAT_CNT_W-1:0] rd_plan_r;
  logic [BEAT_CNT_W-1:0] wr_beats_r;

  // The clear is a pulse in the cycle after the CTRL write and wins over that cycle's
  // increments. Byte counters hold beats and read back shifted, as every beat is 32 bytes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_count_r <= '0;
      sad_en_count_r <= '0;
      interp_en_count_r <= '0;
      rd_tile_r <= '0;
      rd_ingest_r <= '0;
      rd_prev_r <= '0;
      rd_swin_r <= '0;
      rd_field_r <= '0;
      rd_plan_r <= '0;
      wr_beats_r <= '0;
    end else if (cnt_clear_r) begin
      cycle_count_r <= '0;
      sad_en_count_r <= '0;
      interp_en_count_r <= '0;
      rd_tile_r <= '0;
      rd_ingest_r <= '0;
      rd_prev_r <= '0;
      rd_swin_r <= '0;
      rd_field_r <= '0;
      rd_plan_r <= '0;
      wr_beats_r <= '0;
    end else begin
      cycle_count_r <= cycle_count_r + 1'b1;
      sad_en_count_r <= sad_en_count_r + 32'(i_sad_en);
      interp_en_count_r <= interp_en_count_r + 32'(i_interp_en);
      rd_tile_r <= rd_tile_r + BEAT_CNT_W'(i_rd_beat[RD_TILE]);
      rd_ingest_r <= rd_ingest_r + BEAT_CNT_W'(i_rd_beat[RD_INGEST]);
      rd_prev_r <= rd_prev_r + BEAT_CNT_W'(i_rd_beat[RD_PREV]);
      rd_swin_r <= rd_swin_r + BEAT_CNT_W'(i_rd_beat[RD_SWIN]);
      rd_field_r <= rd_field_r + BEAT_CNT_W'(i_rd_beat[RD_FIELD_ME]);
      rd_plan_r <= rd_plan_r + BEAT_CNT_W'(i_rd_beat[RD_FIELD_PLAN]);
      wr_beats_r <= wr_beats_r + BEAT_CNT_W'(i_wr_beat);
    end
  end

  // ------------------------------------------------------------------
  // Read mux
  // ------------------------------------------------------------------
  logic [CSR_ADDR_W-1:0] rd_word;

  assign rd_word = {rd_addr, 2'b00};
  assign rd_resp = reg_mapped(rd_word) ? RESP_OKAY : RESP_SLVERR;

  always_comb begin
    rd_data = '0;
    case (rd_word)
      REG_ID: rd_data = ID_VALUE;
      REG_BUILD: rd_data = BUILD_VALUE;
      REG_CTRL: rd_data[CTRL_ENABLE] = enable_r;
      REG_STATUS: rd_data = {13'd0, i_busy, unretired, 1'b0, i_free_slots, i_started, queue_level};
      REG_IRQ_STATUS: rd_data[NUM_IRQ-1:0] = irq_status_r;
      REG_IRQ_ENABLE: rd_data[NUM_IRQ-1:0] = irq_enable_r;
      REG_ERR_STATUS: rd_data[NUM_ERR-1:0] = err_status_r;
      REG_ERR_FIRST: rd_data = {|err_status_r, 23'd0, err_write_r, err_id_r, err_cause_r};
      REG_ERR_ADDR: rd_data = err_addr_r;
      REG_WS_BASE: rd_data = o_ws_base;
      REG_DESC_BASE: rd_data = desc_base_r;
      REG_DESC_STRIDE: rd_data = 32'(desc_stride_r);
      REG_DESC_PTS_LO: rd_data = desc_pts_r[31:0];
      REG_DESC_PTS_HI: rd_data[0] = desc_pts_r[32];
      REG_QUEUE_STATUS: rd_data = {next_seq, 13'd0, queue_level};
      REG_RETIRE_COUNT: rd_data = retire_count_r;
      REG_FRAME_SIZE: rd_data = {4'd0, frame_cfg_r.height, 4'd0, frame_cfg_r.width};
      REG_IN_PERIOD: rd_data = 32'(frame_cfg_r.in_period);
      REG_SEARCH_RANGE: rd_data = {10'd0, frame_cfg_r.range_y, 9'd0, frame_cfg_r.range_x};
      REG_ME_THRESH: rd_data = 32'(frame_cfg_r.me_thresh);
      REG_STATIC_THRESH: rd_data = 32'(frame_cfg_r.static_thresh);
      REG_SCENE_THRESH: rd_data = 32'(frame_cfg_r.scene_thresh);
      REG_CADENCE_CTRL:
      rd_data = {
        8'd0, frame_cfg_r.cad_rpt_thresh, frame_cfg_r.cad_lock_run, 7'd0, frame_cfg_r.cad_en
      };
      REG_PTS_GAP: rd_data = frame_cfg_r.pts_gap;
      REG_OUT_PERIOD: rd_data = ocfg_r.period;
      REG_MODE_CTRL: rd_data = {16'd0, ocfg_r.conf_thresh, 5'd0, ocfg_r.mode};
      REG_FALLBACK_CTRL:
      rd_data = {ocfg_r.fb_high, ocfg_r.fb_low, ocfg_r.fb_step, 7'd0, ocfg_r.fb_en};
      REG_POWER_CTRL: rd_data = {29'd0, ocfg_r.skip_repeat, ocfg_r.skip_static, ocfg_r.gate_en};
      REG_OUT_COUNT: rd_data = out_count_r;
      REG_OUT_SEQ: rd_data = snap_seq_r;
      REG_OUT_PHASE: rd_data = 32'(snap_phase_r);
      REG_OUT_FLAGS: begin
        rd_data[NUM_OFLAG-1:0] = snap_flags_r;
        rd_data[OFLAG_FADE_LSB+:FADE_W] = snap_fade_r;
      end
      REG_OUT_SIZE: rd_data = snap_size_r;
      REG_CYCLE_COUNT: rd_data = cycle_count_r;
      REG_SAD_EN_COUNT: rd_data = sad_en_count_r;
      REG_INTERP_EN_COUNT: rd_data = interp_en_count_r;
      REG_RD_BYTES_TILE: rd_data = {rd_tile_r, 5'd0};
      REG_RD_BYTES_INGEST: rd_data = {rd_ingest_r, 5'd0};
      REG_RD_BYTES_PREV: rd_data = {rd_prev_r, 5'd0};
      REG_RD_BYTES_SWIN: rd_data = {rd_swin_r, 5'd0};
      REG_RD_BYTES_FIELD: rd_data = {rd_field_r, 5'd0};
      REG_WR_BYTES: rd_data = {wr_beats_r, 5'd0};
      REG_RD_BYTES_PLAN: rd_data = {rd_plan_r, 5'd0};
      REG_FRAME_STAT: rd_data = frame_stat_r;
      REG_FRAME_SAD: rd_data = frame_sad_r;
      default: rd_data = '0;
    endcase
  end

`ifndef SYNTHESIS
  a_err_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   err_capture |=> err_status_r[err_cause_r[2:0]]);
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));
  a_post_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) post |-> post_reject == (|post_err));
  a_irq_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);
`endif

endmodule
