// Vector post-processor. Raw vectors of both fields are kept in rings of six block rows,
// and the pair proceeds in steps. Step s filters median row s of both fields once raw row
// s + 1 is in, and then checks and writes record row s - 3, whose landing blocks lie in median
// rows up to s. Records leave as 64-byte lines, and the pair record follows once every field
// write has been answered. The unit's clock stops while it is idle.
module fst_vpp
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    parameter bit          BIDIR_EN  = 1'b1,
    parameter int unsigned MAX_WIDTH = 3840
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gate_en,

    // Pair
    input  logic         i_start,
    input  fst_est_ctx_t i_ctx,
    output logic         o_ready,

    // Raw vectors
    input  logic         i_vec_valid,
    output logic         o_vec_ready,
    input  fst_raw_vec_t i_vec,
    input  logic         i_me_err,

    // Field writes
    output logic        o_wr_req_valid,
    input  logic        i_wr_req_ready,
    output fst_wr_req_t o_wr_req,
    input  logic        i_wr_done_valid,
    input  logic        i_wr_done_err,

    // Result
    output logic         o_done,
    output fst_est_res_t o_res,
    output logic         o_busy
);

  localparam int unsigned RAW_ROWS = 6;
  localparam int unsigned RAW_W = $clog2(RAW_ROWS);
  localparam int unsigned MED_ROWS = 8;
  localparam int unsigned MED_W = $clog2(MED_ROWS);
  localparam int unsigned COLUMN_ROWS = 3;
  localparam int unsigned TOP = 0;
  localparam int unsigned MID = 1;
  localparam int unsigned BOT = 2;
  localparam int unsigned STEP_W = BROW_W + 1;
  localparam int unsigned TICK_W = BCOL_W + 1;
  localparam int unsigned NUM_FIELDS = BIDIR_EN ? 2 : 1;
  localparam int unsigned LINE_RECS = LINE_BYTES / 4;
  localparam int unsigned REC_IDX_W = $clog2(LINE_RECS);
  localparam int unsigned WR_DEPTH = 4;
  localparam int unsigned WR_LEVEL_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned CREDIT_W = WR_LEVEL_W + 1;
  localparam int unsigned WR_CNT_W = 16;

  // The record row trails the median row by the landing reach, and the median ring holds
  // the rows from three above to three below it. Raw row r reuses the slot of row r - 6, which
  // the median of row r - 5 reads last, so it is taken up to LEAD_ROWS rows past the step.
  localparam int unsigned REC_LAG = (MAX_RANGE_Y + BLOCK_SIZE / 2) / BLOCK_SIZE;
  localparam int unsigned LEAD_ROWS = RAW_ROWS - 2;
  localparam logic [RAW_W-1:0] LAST_SLOT = RAW_W'(RAW_ROWS - 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_MED_WAIT,
    ST_MED_RUN,
    ST_MED_DRAIN,
    ST_REC_RUN,
    ST_NEXT,
    ST_FLUSH,
    ST_PAIR,
    ST_PAIR_WAIT
  } state_e;

  // Clock gate, open through reset and from the start pulse to the done pulse
  logic   gclk;
  logic   gate_open;
  state_e state_r;
  logic   ready_r;
  logic   done_r;

  assign gate_open = !i_gate_en || !i_rst_n || i_start || (state_r != ST_IDLE) || !ready_r
      || done_r;

  fst_clkgate u_gate (
      .i_clk    (i_clk),
      .i_en     (gate_open),
      .i_test_en(i_test_mode),
      .o_gclk   (gclk)
  );

  // Pair setup
  logic [AXI_ADDR_W-1:0] slot_base_r;
  logic pair_bad_r;
  logic [BCOL_W-1:0] last_col_r;
  logic [BROW_W-1:0] rows_r;
  logic [BROW_W-1:0] last_row_r;
  logic [BROW_W-1:0] block_rows;

  assign block_rows = BROW_W'(i_ctx.cfg.height[SIZE_W-1:4]) + BROW_W'(i_ctx.cfg.height[3:0] != '0);

  always_ff @(posedge gclk) begin
    if (i_start) begin
      slot_base_r <= i_ctx.b_slot_base;
      pair_bad_r <= i_ctx.pair_bad;
      last_col_r <= BCOL_W'(i_ctx.cfg.width[SIZE_W-1:4] - 1'b1);
      rows_r <= block_rows;
      last_row_r <= block_rows - 1'b1;
    end
  end

  // Raw vector intake, raster order per field
  logic [STEP_W-1:0] step_r;
  logic [RAW_W-1:0] step_slot_r;
  logic [STEP_W-1:0] lead_limit;
  logic [NUM_FIELDS-1:0] field_open;
  logic [NUM_FIELDS-1:0] field_take;
  logic [NUM_FIELDS-1:0][BROW_W-1:0] in_row_r;
  logic [NUM_FIELDS-1:0][BCOL_W-1:0] in_col_r;
  logic [NUM_FIELDS-1:0][RAW_W-1:0] in_slot_r;

  assign lead_limit = step_r + STEP_W'(LEAD_ROWS);

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_intake
    assign field_open[f] = (state_r != ST_IDLE) && (in_row_r[f] < rows_r)
        && ((in_row_r[f] < BROW_W'(RAW_ROWS)) || (STEP_W'(in_row_r[f]) <= lead_limit));
    assign field_take[f] = i_vec_valid && o_vec_ready && (i_vec.field == fst_field_e'(f));

    always_ff @(posedge gclk) begin
      if (!i_rst_n) begin
        in_row_r[f]  <= '0;
        in_col_r[f]  <= '0;
        in_slot_r[f] <= '0;
      end else if (i_start) begin
        in_row_r[f]  <= '0;
        in_col_r[f]  <= '0;
        in_slot_r[f] <= '0;
      end else if (field_take[f]) begin
        if (in_col_r[f] == last_col_r) begin
          in_col_r[f]  <= '0;
          in_row_r[f]  <= in_row_r[f] + 1'b1;
          in_slot_r[f] <= (in_slot_r[f] == LAST_SLOT) ? '0 : in_slot_r[f] + 1'b1;
        end else begin
          in_col_r[f] <= in_col_r[f] + 1'b1;
        end
      end
    end
  end

  if (BIDIR_EN) begin : g_ready_both
    assign o_vec_ready = (i_vec.field == FIELD_FWD) ? field_open[FIELD_FWD] : field_open[FIELD_BWD];
  end else begin : g_ready_fwd
    assign o_vec_ready = (i_vec.field == FIELD_FWD) && field_open[FIELD_FWD];
  end

  // Step control
  logic [TICK_W-1:0] tick_r;
  logic [STEP_W-1:0] two_ahead;
  logic [STEP_W-1:0] need_rows;
  logic rows_in;
  logic med_read;
  logic med_in_valid_r;
  logic med_busy;
  logic rec_start_r;
  logic rec_busy;
  logic line_pend;
  logic [WR_CNT_W-1:0] wr_issued_r;
  logic [WR_CNT_W-1:0] wr_answered_r;
  logic wr_empty;
  logic pair_push;

  assign two_ahead = step_r + STEP_W'(2);
  assign need_rows = (two_ahead > STEP_W'(rows_r)) ? STEP_W'(rows_r) : two_ahead;
  assign rows_in = (STEP_W'(in_row_r[FIELD_FWD]) >= need_rows)
      && (!BIDIR_EN || (STEP_W'(in_row_r[NUM_FIELDS-1]) >= need_rows));
  assign med_read = (state_r == ST_MED_RUN);
  assign pair_push = (state_r == ST_PAIR);

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      ready_r <= 1'b0;
      done_r <= 1'b0;
      rec_start_r <= 1'b0;
      step_r <= '0;
      step_slot_r <= '0;
      tick_r <= '0;
    end else begin
      done_r <= 1'b0;
      rec_start_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          ready_r <= !i_start;
          step_r <= '0;
          step_slot_r <= '0;
          if (i_start) begin
            state_r <= ST_MED_WAIT;
          end
        end
        ST_MED_WAIT: begin
          tick_r <= '0;
          if (step_r >= STEP_W'(rows_r)) begin
            state_r <= ST_REC_RUN;
            rec_start_r <= 1'b1;
          end else if (rows_in) begin
            state_r <= ST_MED_RUN;
          end
        end
        ST_MED_RUN: begin
          tick_r <= tick_r + 1'b1;
          if (tick_r == TICK_W'(last_col_r) + TICK_W'(2)) begin
            state_r <= ST_MED_DRAIN;
          end
        end
        ST_MED_DRAIN: begin
          if (!med_in_valid_r && !med_busy) begin
            if (step_r >= STEP_W'(REC_LAG)) begin
              state_r <= ST_REC_RUN;
              rec_start_r <= 1'b1;
            end else begin
              state_r <= ST_NEXT;
            end
          end
        end
        ST_REC_RUN: begin
          if (!rec_start_r && !rec_busy && !line_pend) begin
            state_r <= ST_NEXT;
          end
        end
        ST_NEXT: begin
          step_r <= step_r + 1'b1;
          step_slot_r <= (step_slot_r == LAST_SLOT) ? '0 : step_slot_r + 1'b1;
          if (step_r == STEP_W'(last_row_r) + STEP_W'(REC_LAG)) begin
            state_r <= ST_FLUSH;
          end else begin
            state_r <= ST_MED_WAIT;
          end
        end
        ST_FLUSH: begin
          if (wr_empty && (wr_issued_r == wr_answered_r)) begin
            state_r <= ST_PAIR;
          end
        end
        ST_PAIR: state_r <= ST_PAIR_WAIT;
        ST_PAIR_WAIT: begin
          if (i_wr_done_valid) begin
            state_r <= ST_IDLE;
            ready_r <= 1'b1;
            done_r  <= 1'b1;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Median reads cover columns 0, 0, 1, ..., last, last, so both row ends repeat their edge
  // column. Windows are emitted from the third column on.
  logic [BCOL_W-1:0] med_col;
  logic [BROW_W-1:0] rec_row;
  logic [COLUMN_ROWS-1:0][RAW_W-1:0] med_slot;
  logic med_in_emit_r;
  logic [BCOL_W-1:0] med_in_col_r;

  always_comb begin
    if (tick_r == '0) begin
      med_col = '0;
    end else if (tick_r > TICK_W'(last_col_r)) begin
      med_col = last_col_r;
    end else begin
      med_col = BCOL_W'(tick_r - 1'b1);
    end
    med_slot[MID] = step_slot_r;
    if (step_r == '0) begin
      med_slot[TOP] = step_slot_r;
    end else begin
      med_slot[TOP] = (step_slot_r == '0) ? LAST_SLOT : step_slot_r - 1'b1;
    end
    if (step_r == STEP_W'(last_row_r)) begin
      med_slot[BOT] = step_slot_r;
    end else begin
      med_slot[BOT] = (step_slot_r == LAST_SLOT) ? '0 : step_slot_r + 1'b1;
    end
  end

  assign rec_row = BROW_W'(step_r - STEP_W'(REC_LAG));

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      med_in_valid_r <= 1'b0;
    end else begin
      med_in_valid_r <= med_read;
    end
  end

  always_ff @(posedge gclk) begin
    if (med_read) begin
      med_in_emit_r <= (tick_r >= TICK_W'(2));
      med_in_col_r  <= BCOL_W'(tick_r - TICK_W'(2));
    end
  end

  // Rings and medians, one per field
  logic [NUM_FIELDS-1:0][COLUMN_ROWS-1:0] unused_field_bits;
  fst_raw_vec_t [NUM_FIELDS-1:0][COLUMN_ROWS-1:0] ring_rdata;
  fst_raw_cost_t [NUM_FIELDS-1:0] med_raw;
  logic [NUM_FIELDS-1:0] med_valid;
  logic [NUM_FIELDS-1:0] med_field_busy;
  logic [NUM_FIELDS-1:0][BCOL_W-1:0] med_out_col;
  fst_vcomp_t [NUM_FIELDS-1:0] med_vx;
  fst_vcomp_t [NUM_FIELDS-1:0] med_vy;

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
    fst_vcomp_t [COLUMN_ROWS-1:0] col_vx;
    fst_vcomp_t [COLUMN_ROWS-1:0] col_vy;
    logic [COLUMN_ROWS-1:0] col_static;

    fst_vpp_ring #(
        .MAX_WIDTH(MAX_WIDTH),
        .RING_ROWS(RAW_ROWS)
    ) u_ring (
        .i_clk  (gclk),
        .i_we   (field_take[f]),
        .i_wslot(in_slot_r[f]),
        .i_wcol (in_col_r[f]),
        .i_wdata(i_vec),
        .i_re   (med_read),
        .i_rcol (med_col),
        .i_rslot(med_slot),
        .o_rdata(ring_rdata[f])
    );

    for (genvar r = 0; r < COLUMN_ROWS; r++) begin : g_row
      assign col_vx[r] = ring_rdata[f][r].vx;
      assign col_vy[r] = ring_rdata[f][r].vy;
      assign col_static[r] = ring_rdata[f][r].static_block;
      assign unused_field_bits[f][r] = ring_rdata[f][r].field;
    end

    fst_vpp_median u_median (
        .i_clk   (gclk),
        .i_rst_n (i_rst_n),
        .i_valid (med_in_valid_r),
        .i_emit  (med_in_emit_r),
        .i_col   (med_in_col_r),
        .i_vx    (col_vx),
        .i_vy    (col_vy),
        .i_static(col_static),
        .i_raw   ('{static_block: ring_rdata[f][MID].static_block, sad: ring_rdata[f][MID].sad}),
        .o_valid (med_valid[f]),
        .o_col   (med_out_col[f]),
        .o_vx    (med_vx[f]),
        .o_vy    (med_vy[f]),
        .o_raw   (med_raw[f]),
        .o_busy  (med_field_busy[f])
    );
  end

  assign med_busy = |med_field_busy;

  // Consistency check and records
  logic line_ok;
  logic line_open;
  logic rec_valid;
  logic [BCOL_W-1:0] rec_col;
  fst_field_rec_t fwd_rec;
  fst_field_rec_t bwd_rec;
  fst_vpp_check #(
      .BIDIR_EN (BIDIR_EN),
      .MAX_WIDTH(MAX_WIDTH),
      .RING_ROWS(MED_ROWS)
  ) u_check (
      .i_clk      (gclk),
      .i_rst_n    (i_rst_n),
      .i_last_col (last_col_r),
      .i_last_row (last_row_r),
      .i_med_valid(med_valid[FIELD_FWD]),
      .i_med_slot (MED_W'(step_r)),
      .i_med_col  (med_out_col[FIELD_FWD]),
      .i_fwd_vx   (med_vx[FIELD_FWD]),
      .i_fwd_vy   (med_vy[FIELD_FWD]),
      .i_fwd_raw  (med_raw[FIELD_FWD]),
      .i_bwd_vx   (med_vx[NUM_FIELDS-1]),
      .i_bwd_vy   (med_vy[NUM_FIELDS-1]),
      .i_bwd_raw  (med_raw[NUM_FIELDS-1]),
      .i_row_start(rec_start_r),
      .i_row      (rec_row),
      .i_line_ok  (line_ok),
      .o_line_open(line_open),
      .o_rec_valid(rec_valid),
      .o_rec_col  (rec_col),
      .o_fwd_rec  (fwd_rec),
      .o_bwd_rec  (bwd_rec),
      .o_busy     (rec_busy)
  );

  // Pair counts
  logic [31:0] unreliable_r;
  logic [31:0] conf_sum_r;
  logic [SEQ_W-1:0] seq_b_r;

  always_ff @(posedge gclk) begin
    if (i_start) begin
      unreliable_r <= '0;
      conf_sum_r   <= '0;
      seq_b_r      <= i_ctx.seq_b;
    end else if (rec_valid) begin
      unreliable_r <= unreliable_r + 32'(fwd_rec.cls == CLASS_UNRELIABLE);
      conf_sum_r   <= conf_sum_r + 32'(fwd_rec.confidence);
    end
  end

  // Line assembly. The forward line goes to the write FIFO the cycle after its last record and
  // the backward line the cycle after that, before the next record can arrive.
  logic [LINE_RECS-1:0][31:0] fwd_line_r;
  logic [LINE_RECS-1:0][31:0] bwd_line_r;
  logic line_end;
  logic fwd_push_r;
  logic bwd_push_r;
  logic [AXI_ADDR_W-1:0] fwd_addr_r;
  logic [AXI_ADDR_W-1:0] bwd_addr_r;

  assign line_end  = rec_valid && ((rec_col[REC_IDX_W-1:0] == '1) || (rec_col == last_col_r));
  assign line_pend = fwd_push_r || bwd_push_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      fwd_push_r <= 1'b0;
      bwd_push_r <= 1'b0;
    end else begin
      fwd_push_r <= line_end;
      bwd_push_r <= BIDIR_EN && fwd_push_r;
    end
  end

  always_ff @(posedge gclk) begin
    if (i_start || fwd_push_r) begin
      fwd_line_r <= '0;
    end
    if (i_start || bwd_push_r) begin
      bwd_line_r <= '0;
    end
    if (rec_valid) begin
      fwd_line_r[rec_col[REC_IDX_W-1:0]] <= fwd_rec;
      bwd_line_r[rec_col[REC_IDX_W-1:0]] <= bwd_rec;
    end
  end

  // Records of consecutive rows are contiguous because the pitch is whole lines
  always_ff @(posedge gclk) begin
    if (i_start) begin
      fwd_addr_r <= i_ctx.b_slot_base + WS_FWD_OFS;
      bwd_addr_r <= i_ctx.b_slot_base + WS_BWD_OFS;
    end else begin
      if (fwd_push_r) begin
        fwd_addr_r <= fwd_addr_r + AXI_ADDR_W'(LINE_BYTES);
      end
      if (bwd_push_r) begin
        bwd_addr_r <= bwd_addr_r + AXI_ADDR_W'(LINE_BYTES);
      end
    end
  end

  // Pair record
  logic pair_bad;
  logic field_err_r;
  logic record_bad_r;
  fst_wr_req_t pair_line;

  assign pair_bad = pair_bad_r || i_me_err || field_err_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      field_err_r <= 1'b0;
    end else if (i_start) begin
      field_err_r <= 1'b0;
    end else if (i_wr_done_valid && i_wr_done_err) begin
      field_err_r <= 1'b1;
    end
  end

  always_ff @(posedge gclk) begin
    if (pair_push) begin
      record_bad_r <= pair_bad;
    end
  end

  always_comb begin
    pair_line = '0;
    pair_line.addr = slot_base_r + WS_PREC_OFS;
    pair_line.data[0] = pair_bad;
    pair_line.data[1] = 1'b1;
    pair_line.data[63:32] = unreliable_r;
    pair_line.data[95:64] = conf_sum_r;
  end

  // Write FIFO. A line is started only with FIFO room set aside for it in every field.
  logic wr_push;
  fst_wr_req_t wr_line;
  logic wr_full;
  logic wr_issue;
  logic [WR_LEVEL_W-1:0] wr_level;
  logic [CREDIT_W-1:0] reserved_r;
  logic [CREDIT_W-1:0] wr_free;

  assign wr_push  = fwd_push_r || bwd_push_r || pair_push;
  assign wr_issue = o_wr_req_valid && i_wr_req_ready;
  assign wr_free  = CREDIT_W'(WR_DEPTH) - CREDIT_W'(wr_level) - reserved_r;
  assign line_ok  = (wr_free >= CREDIT_W'(NUM_FIELDS));

  always_comb begin
    if (fwd_push_r) begin
      wr_line.addr = fwd_addr_r;
      wr_line.data = fwd_line_r;
    end else if (bwd_push_r) begin
      wr_line.addr = bwd_addr_r;
      wr_line.data = bwd_line_r;
    end else begin
      wr_line = pair_line;
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + (line_open ? CREDIT_W'(NUM_FIELDS) : '0)
          - CREDIT_W'(fwd_push_r) - CREDIT_W'(bwd_push_r);
    end
  end

  fst_fifo #(
      .WIDTH($bits(fst_wr_req_t)),
      .DEPTH(WR_DEPTH)
  ) u_wr_fifo (
      .i_clk  (gclk),
      .i_rst_n(i_rst_n),
      .i_push (wr_push),
      .i_wdata(wr_line),
      .o_full (wr_full),
      .i_pop  (wr_issue),
      .o_rdata(o_wr_req),
      .o_empty(wr_empty),
      .o_valid(o_wr_req_valid),
      .o_level(wr_level)
  );

  // Writes issued and answered in this pair
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      wr_issued_r   <= '0;
      wr_answered_r <= '0;
    end else if (i_start) begin
      wr_issued_r   <= '0;
      wr_answered_r <= '0;
    end else begin
      wr_issued_r   <= wr_issued_r + WR_CNT_W'(wr_issue);
      wr_answered_r <= wr_answered_r + WR_CNT_W'(i_wr_done_valid);
    end
  end

  // Result
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      o_res <= '0;
    end else if ((state_r == ST_PAIR_WAIT) && i_wr_done_valid) begin
      o_res.seq_b <= seq_b_r;
      o_res.bad <= record_bad_r || i_wr_done_err;
      o_res.field_valid <= 1'b1;
      o_res.unreliable <= UNREL_W'(unreliable_r);
      o_res.conf_sum <= CONF_SUM_W'(conf_sum_r);
    end
  end

  assign o_ready = ready_r;
  assign o_done  = done_r;
  assign o_busy  = (state_r != ST_IDLE);

  logic unused;
  assign unused = ^{i_ctx.seq_a, i_ctx.a_slot_base, i_ctx.prev_field_valid,
                    i_ctx.cfg, unused_field_bits, wr_full, med_valid, med_out_col};

`ifndef SYNTHESIS
  // Pair bookkeeping for the checks below
  logic owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else if (i_start) begin
      owed_r <= 1'b1;
    end else if (o_done) begin
      owed_r <= 1'b0;
    end
  end

  a_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ready_r && (!owed_r || o_done));
  a_size_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> 32'(i_ctx.cfg.width) <= MAX_WIDTH && i_ctx.cfg.width[3:0] == '0
          && i_ctx.cfg.width >= SIZE_W'(MIN_WIDTH) && i_ctx.cfg.height >= SIZE_W'(MIN_HEIGHT));
  a_vec_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      field_take[FIELD_FWD] |-> in_row_r[FIELD_FWD] < rows_r);
  a_vec_count_bwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      field_take[NUM_FIELDS-1] |-> in_row_r[NUM_FIELDS-1] < rows_r);
  a_vec_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vec_valid && o_vec_ready |-> i_vec.vx >= -fst_vcomp_t'(MAX_RANGE_X)
          && i_vec.vx <= fst_vcomp_t'(MAX_RANGE_X) && i_vec.vy >= -fst_vcomp_t'(MAX_RANGE_Y)
          && i_vec.vy <= fst_vcomp_t'(MAX_RANGE_Y));
  a_vec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vec_valid && !o_vec_ready |=> i_vec_valid && $stable(
      i_vec
  ));
  a_raw_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      field_take[FIELD_FWD] |-> in_row_r[FIELD_FWD] < BROW_W'(RAW_ROWS)
          || STEP_W'(in_row_r[FIELD_FWD]) <= step_r + STEP_W'(LEAD_ROWS));
  a_raw_row_free_bwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      field_take[NUM_FIELDS-1] |-> in_row_r[NUM_FIELDS-1] < BROW_W'(RAW_ROWS)
          || STEP_W'(in_row_r[NUM_FIELDS-1]) <= step_r + STEP_W'(LEAD_ROWS));
  a_median_rows_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      med_read |-> STEP_W'(in_row_r[FIELD_FWD]) >= need_rows
          && STEP_W'(in_row_r[NUM_FIELDS-1]) >= need_rows);
  a_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_answered_r <= wr_issued_r);
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_done_valid |-> wr_answered_r != wr_issued_r);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> owed_r);
  a_done_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> wr_answered_r == wr_issued_r && wr_empty && wr_issued_r != '0);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
  a_wr_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_push && wr_full));
  a_wr_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {fwd_push_r, bwd_push_r, pair_push}
  ));
  a_wr_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wr_level) + 32'(reserved_r) <= WR_DEPTH);
  a_pair_after_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_push |-> wr_empty && !line_pend && !rec_busy && wr_answered_r == wr_issued_r);
  if (!BIDIR_EN) begin : g_fwd_checks
    a_vec_fwd_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_vec_valid |-> i_vec.field == FIELD_FWD);
    a_normal_without_bwd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rec_valid |-> fwd_rec.cls == CLASS_NORMAL && bwd_rec.cls == CLASS_NORMAL);
  end
  a_no_traffic_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_IDLE |-> !o_wr_req_valid && !i_wr_done_valid && !o_vec_ready);
`endif

endmodule
