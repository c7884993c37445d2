// Forestay-FRC top level
module fst_frc_top
  import fst_pkg::*;
  import fst_plan_pkg::*;
  import fst_me_pkg::*;
#(
    parameter bit CADENCE_EN = 1'b1,
    parameter bit BIDIR_EN = 1'b1,
    parameter bit CMF_EN = 1'b1,
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned MAX_HEIGHT = 2160
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // AXI4-Lite slave
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [           2:0] i_csr_awprot,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [          31:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [           2:0] i_csr_arprot,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [          31:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,
    output logic                  o_irq,

    // AXI4 master
    output logic                  o_mem_arvalid,
    input  logic                  i_mem_arready,
    output logic [  AXI_ID_W-1:0] o_mem_arid,
    output logic [AXI_ADDR_W-1:0] o_mem_araddr,
    output logic [           7:0] o_mem_arlen,
    output logic [           2:0] o_mem_arsize,
    output logic [           1:0] o_mem_arburst,
    input  logic                  i_mem_rvalid,
    output logic                  o_mem_rready,
    input  logic [  AXI_ID_W-1:0] i_mem_rid,
    input  logic [AXI_DATA_W-1:0] i_mem_rdata,
    input  logic [           1:0] i_mem_rresp,
    input  logic                  i_mem_rlast,
    output logic                  o_mem_awvalid,
    input  logic                  i_mem_awready,
    output logic [  AXI_ID_W-1:0] o_mem_awid,
    output logic [AXI_ADDR_W-1:0] o_mem_awaddr,
    output logic [           7:0] o_mem_awlen,
    output logic [           2:0] o_mem_awsize,
    output logic [           1:0] o_mem_awburst,
    output logic                  o_mem_wvalid,
    input  logic                  i_mem_wready,
    output logic [AXI_DATA_W-1:0] o_mem_wdata,
    output logic [AXI_STRB_W-1:0] o_mem_wstrb,
    output logic                  o_mem_wlast,
    input  logic                  i_mem_bvalid,
    output logic                  o_mem_bready,
    input  logic [  AXI_ID_W-1:0] i_mem_bid,
    input  logic [           1:0] i_mem_bresp,

    // AXI4-Stream video out
    output logic                   o_vid_tvalid,
    input  logic                   i_vid_tready,
    output logic [AXIS_DATA_W-1:0] o_vid_tdata,
    output logic [            0:0] o_vid_tuser,
    output logic                   o_vid_tlast
);

  // Register block and scheduler
  logic enable;
  logic [AXI_ADDR_W-1:0] ws_base;
  fst_out_cfg_t ocfg;
  logic desc_valid;
  fst_desc_t desc;
  logic desc_pop;

  logic ing_valid;
  logic ing_ready;
  fst_ing_ctx_t ing_ctx;
  logic ing_done;
  fst_ing_res_t ing_res;

  logic est_valid;
  logic est_ready;
  fst_est_ctx_t est_ctx;
  logic est_done;
  fst_est_res_t est_res;

  logic sched_ofr_valid;
  logic sched_ofr_ready;
  fst_ofr_ctx_t sched_ofr_ctx;
  logic ofr_valid;
  logic ofr_ready;
  fst_ofr_ctx_t ofr_ctx;
  logic ofr_done;
  logic ofr_start;
  logic retire;
  logic pts_err;
  logic discont;
  logic started;
  logic [2:0] free_slots;
  logic [2:0] busy;

  // Memory clients
  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  fst_rd_req_t [NUM_RD_CLIENTS-1:0] rd_req;
  logic [NUM_RD_CLIENTS-1:0] rd_resp_valid;
  fst_rd_resp_t [NUM_RD_CLIENTS-1:0] rd_resp;
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  fst_wr_req_t [NUM_WR_CLIENTS-1:0] wr_req;
  logic [NUM_WR_CLIENTS-1:0] wr_done_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_done_err;
  logic bus_err_valid;
  fst_bus_err_t bus_err;
  logic [NUM_RD_CLIENTS-1:0] rd_beat;
  logic wr_beat;
  logic tile_priority;

  // Interpolation path
  logic tap_valid;
  logic tap_ready;
  fst_tap_beat_t tap;
  logic beat_valid;
  logic beat_ready;
  fst_out_beat_t beat;
  logic interp_dp_en;
  logic interp_en;
  logic sad_clk_en;
  logic sad_en;
  logic me_clk;
  logic rec_valid;
  logic rec_ready;
  fst_plan_rec_t rec;
  logic me_busy;
  logic plan_clk;

  fst_regs #(
      .CADENCE_EN(CADENCE_EN),
      .BIDIR_EN  (BIDIR_EN),
      .CMF_EN    (CMF_EN),
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_csr_awvalid  (i_csr_awvalid),
      .o_csr_awready  (o_csr_awready),
      .i_csr_awaddr   (i_csr_awaddr),
      .i_csr_awprot   (i_csr_awprot),
      .i_csr_wvalid   (i_csr_wvalid),
      .o_csr_wready   (o_csr_wready),
      .i_csr_wdata    (i_csr_wdata),
      .i_csr_wstrb    (i_csr_wstrb),
      .o_csr_bvalid   (o_csr_bvalid),
      .i_csr_bready   (i_csr_bready),
      .o_csr_bresp    (o_csr_bresp),
      .i_csr_arvalid  (i_csr_arvalid),
      .o_csr_arready  (o_csr_arready),
      .i_csr_araddr   (i_csr_araddr),
      .i_csr_arprot   (i_csr_arprot),
      .o_csr_rvalid   (o_csr_rvalid),
      .i_csr_rready   (i_csr_rready),
      .o_csr_rdata    (o_csr_rdata),
      .o_csr_rresp    (o_csr_rresp),
      .o_irq          (o_irq),
      .o_enable       (enable),
      .o_ws_base      (ws_base),
      .o_ocfg         (ocfg),
      .o_desc_valid   (desc_valid),
      .o_desc         (desc),
      .i_desc_pop     (desc_pop),
      .i_ofr_start    (ofr_start),
      .i_ofr_ctx      (ofr_ctx),
      .i_retire       (retire),
      .i_pts_err      (pts_err),
      .i_discont      (discont),
      .i_ing_done     (ing_done),
      .i_ing_res      (ing_res),
      .i_started      (started),
      .i_free_slots   (free_slots),
      .i_busy         (busy),
      .i_bus_err_valid(bus_err_valid),
      .i_bus_err      (bus_err),
      .i_rd_beat      (rd_beat),
      .i_wr_beat      (wr_beat),
      .i_sad_en       (sad_en),
      .i_interp_en    (interp_en)
  );

  fst_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (enable),
      .i_ws_base   (ws_base),
      .i_ocfg      (ocfg),
      .i_desc_valid(desc_valid),
      .i_desc      (desc),
      .o_desc_pop  (desc_pop),
      .o_ing_valid (ing_valid),
      .i_ing_ready (ing_ready),
      .o_ing_ctx   (ing_ctx),
      .i_ing_done  (ing_done),
      .i_ing_res   (ing_res),
      .o_est_valid (est_valid),
      .i_est_ready (est_ready),
      .o_est_ctx   (est_ctx),
      .i_est_done  (est_done),
      .i_est_res   (est_res),
      .o_ofr_valid (sched_ofr_valid),
      .i_ofr_ready (sched_ofr_ready),
      .o_ofr_ctx   (sched_ofr_ctx),
      .i_ofr_done  (ofr_done),
      /* verilator lint_off PINCONNECTEMPTY */
      // The register block records each frame as the fallback passes it on
      .o_ofr_start (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_retire    (retire),
      .o_pts_err   (pts_err),
      .o_discont   (discont),
      .o_started   (started),
      .o_free_slots(free_slots),
      .o_busy      (busy)
  );

  // Reliability fallback between the scheduler and the interpolation path
  fst_fallback u_fallback (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ing_done (ing_done),
      .i_ing_res  (ing_res),
      .i_est_done (est_done),
      .i_est_res  (est_res),
      .i_ofr_valid(sched_ofr_valid),
      .o_ofr_ready(sched_ofr_ready),
      .i_ofr_ctx  (sched_ofr_ctx),
      .o_ofr_valid(ofr_valid),
      .i_ofr_ready(ofr_ready),
      .o_ofr_ctx  (ofr_ctx),
      .o_ofr_start(ofr_start)
  );

  // Power manager
  fst_pwr u_pwr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_mode   (i_test_mode),
      .i_gate_en     (ocfg.gate_en),
      .i_me_start    (est_valid),
      .i_me_busy     (me_busy),
      .o_me_clk      (me_clk),
      .i_plan_valid  (ofr_valid),
      .i_plan_busy   (!ofr_ready || rec_valid),
      .o_plan_clk    (plan_clk),
      .i_sad_clk_en  (sad_clk_en),
      .i_interp_dp_en(interp_dp_en),
      .o_sad_en      (sad_en),
      .o_interp_en   (interp_en)
  );

  // Ingest
  fst_decim #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_decim (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_mode      (i_test_mode),
      .i_gate_en        (ocfg.gate_en),
      .i_ing_valid      (ing_valid),
      .o_ing_ready      (ing_ready),
      .i_ing_ctx        (ing_ctx),
      .o_ing_done       (ing_done),
      .o_ing_res        (ing_res),
      .o_new_req_valid  (rd_req_valid[RD_INGEST]),
      .i_new_req_ready  (rd_req_ready[RD_INGEST]),
      .o_new_req        (rd_req[RD_INGEST]),
      .i_new_resp_valid (rd_resp_valid[RD_INGEST]),
      .i_new_resp       (rd_resp[RD_INGEST]),
      .o_prev_req_valid (rd_req_valid[RD_PREV]),
      .i_prev_req_ready (rd_req_ready[RD_PREV]),
      .o_prev_req       (rd_req[RD_PREV]),
      .i_prev_resp_valid(rd_resp_valid[RD_PREV]),
      .i_prev_resp      (rd_resp[RD_PREV]),
      .o_wr_req_valid   (wr_req_valid[WR_DECIM]),
      .i_wr_req_ready   (wr_req_ready[WR_DECIM]),
      .o_wr_req         (wr_req[WR_DECIM]),
      .i_wr_done_valid  (wr_done_valid[WR_DECIM]),
      .i_wr_done_err    (wr_done_err[WR_DECIM])
  );

  // Estimation stage
  logic est_start;
  logic me_ready;
  logic vpp_ready;
  logic swin_start;
  fst_swin_ctx_t swin_ctx;
  logic [BROW_W-1:0] swin_row;
  logic swin_row_ready;
  logic swin_row_release;
  logic swin_rd_valid;
  fst_swin_req_t swin_rd_req;
  logic swin_rd_data_valid;
  fst_swin_data_t swin_rd_data;
  logic swin_err;
  logic sad_in_valid;
  fst_blk_t sad_cur;
  fst_blk_t sad_cand;
  fst_sad_tag_t sad_in_tag;
  logic sad_out_valid;
  logic [SAD_W-1:0] sad_value;
  fst_sad_tag_t sad_out_tag;
  logic vec_valid;
  logic vec_ready;
  fst_raw_vec_t vec;
  logic me_err;
  /* verilator lint_off UNUSEDSIGNAL */
  // The window and the post-processor gate their own clocks
  logic swin_busy;
  logic vpp_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign est_ready = me_ready && vpp_ready;
  assign est_start = est_valid && est_ready;

  fst_me #(
      .BIDIR_EN (BIDIR_EN),
      .MAX_WIDTH(MAX_WIDTH)
  ) u_me (
      .i_clk             (me_clk),
      .i_rst_n           (i_rst_n),
      .i_test_mode       (i_test_mode),
      .i_gate_en         (ocfg.gate_en),
      .i_est_valid       (est_valid && vpp_ready),
      .o_est_ready       (me_ready),
      .i_est_ctx         (est_ctx),
      .o_swin_start      (swin_start),
      .o_swin_ctx        (swin_ctx),
      .o_swin_row        (swin_row),
      .i_swin_row_ready  (swin_row_ready),
      .o_swin_row_release(swin_row_release),
      .o_swin_rd_valid   (swin_rd_valid),
      .o_swin_rd_req     (swin_rd_req),
      .i_swin_rd_valid   (swin_rd_data_valid),
      .i_swin_rd_data    (swin_rd_data),
      .i_swin_err        (swin_err),
      .o_sad_valid       (sad_in_valid),
      .o_sad_cur         (sad_cur),
      .o_sad_cand        (sad_cand),
      .o_sad_tag         (sad_in_tag),
      .i_sad_valid       (sad_out_valid),
      .i_sad             (sad_value),
      .i_sad_tag         (sad_out_tag),
      .o_fld_req_valid   (rd_req_valid[RD_FIELD_ME]),
      .i_fld_req_ready   (rd_req_ready[RD_FIELD_ME]),
      .o_fld_req         (rd_req[RD_FIELD_ME]),
      .i_fld_resp_valid  (rd_resp_valid[RD_FIELD_ME]),
      .i_fld_resp        (rd_resp[RD_FIELD_ME]),
      .o_vec_valid       (vec_valid),
      .i_vec_ready       (vec_ready),
      .o_vec             (vec),
      .o_err             (me_err),
      .o_busy            (me_busy)
  );

  fst_swin #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_swin (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_mode  (i_test_mode),
      .i_gate_en    (ocfg.gate_en),
      .i_start      (swin_start),
      .i_ctx        (swin_ctx),
      .i_row        (swin_row),
      .o_row_ready  (swin_row_ready),
      .i_row_release(swin_row_release),
      .i_rd_valid   (swin_rd_valid),
      .i_rd_req     (swin_rd_req),
      .o_rd_valid   (swin_rd_data_valid),
      .o_rd_data    (swin_rd_data),
      .o_req_valid  (rd_req_valid[RD_SWIN]),
      .i_req_ready  (rd_req_ready[RD_SWIN]),
      .o_req        (rd_req[RD_SWIN]),
      .i_resp_valid (rd_resp_valid[RD_SWIN]),
      .i_resp       (rd_resp[RD_SWIN]),
      .o_err        (swin_err),
      .o_busy       (swin_busy)
  );

  fst_sad_array u_sad (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_gate_en  (ocfg.gate_en),
      .i_valid    (sad_in_valid),
      .i_cur      (sad_cur),
      .i_cand     (sad_cand),
      .i_tag      (sad_in_tag),
      .o_valid    (sad_out_valid),
      .o_sad      (sad_value),
      .o_tag      (sad_out_tag),
      .o_clk_en   (sad_clk_en)
  );

  fst_vpp #(
      .BIDIR_EN (BIDIR_EN),
      .MAX_WIDTH(MAX_WIDTH)
  ) u_vpp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_mode    (i_test_mode),
      .i_gate_en      (ocfg.gate_en),
      .i_start        (est_start),
      .i_ctx          (est_ctx),
      .o_ready        (vpp_ready),
      .i_vec_valid    (vec_valid),
      .o_vec_ready    (vec_ready),
      .i_vec          (vec),
      .i_me_err       (me_err),
      .o_wr_req_valid (wr_req_valid[WR_VPP]),
      .i_wr_req_ready (wr_req_ready[WR_VPP]),
      .o_wr_req       (wr_req[WR_VPP]),
      .i_wr_done_valid(wr_done_valid[WR_VPP]),
      .i_wr_done_err  (wr_done_err[WR_VPP]),
      .o_done         (est_done),
      .o_res          (est_res),
      .o_busy         (vpp_busy)
  );

  // Planner and tile cache

  fst_plan #(
      .BIDIR_EN (BIDIR_EN),
      .MAX_WIDTH(MAX_WIDTH)
  ) u_plan (
      .i_clk           (plan_clk),
      .i_rst_n         (i_rst_n),
      .i_ofr_valid     (ofr_valid),
      .o_ofr_ready     (ofr_ready),
      .i_ofr_ctx       (ofr_ctx),
      .o_fld_req_valid (rd_req_valid[RD_FIELD_PLAN]),
      .i_fld_req_ready (rd_req_ready[RD_FIELD_PLAN]),
      .o_fld_req       (rd_req[RD_FIELD_PLAN]),
      .i_fld_resp_valid(rd_resp_valid[RD_FIELD_PLAN]),
      .i_fld_resp      (rd_resp[RD_FIELD_PLAN]),
      .o_rec_valid     (rec_valid),
      .i_rec_ready     (rec_ready),
      .o_rec           (rec)
  );

  fst_tcache #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_tcache (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_mode    (i_test_mode),
      .i_gate_en      (ocfg.gate_en),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .o_rd_req_valid (rd_req_valid[RD_TILE]),
      .i_rd_req_ready (rd_req_ready[RD_TILE]),
      .o_rd_req       (rd_req[RD_TILE]),
      .i_rd_resp_valid(rd_resp_valid[RD_TILE]),
      .i_rd_resp      (rd_resp[RD_TILE]),
      .o_tap_valid    (tap_valid),
      .i_tap_ready    (tap_ready),
      .o_tap          (tap),
      .o_ofr_done     (ofr_done),
      /* verilator lint_off PINCONNECTEMPTY */
      // Read by the power manager once it is built
      .o_busy         ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fst_interp #(
      .CMF_EN(CMF_EN)
  ) u_interp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_mode (i_test_mode),
      .i_gate_en   (ocfg.gate_en),
      .i_tap_valid (tap_valid),
      .o_tap_ready (tap_ready),
      .i_tap       (tap),
      .o_beat_valid(beat_valid),
      .i_beat_ready(beat_ready),
      .o_beat      (beat),
      .o_dp_en     (interp_dp_en)
  );

  fst_out u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat      (beat),
      .o_vid_tvalid(o_vid_tvalid),
      .i_vid_tready(i_vid_tready),
      .o_vid_tdata (o_vid_tdata),
      .o_vid_tuser (o_vid_tuser),
      .o_vid_tlast (o_vid_tlast),
      .o_below_half(tile_priority)
  );

  // Memory
  fst_axi_master u_axi (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tile_priority(tile_priority),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_resp_valid(rd_resp_valid),
      .o_rd_resp      (rd_resp),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .o_wr_done_valid(wr_done_valid),
      .o_wr_done_err  (wr_done_err),
      .o_bus_err_valid(bus_err_valid),
      .o_bus_err      (bus_err),
      .o_rd_beat      (rd_beat),
      .o_wr_beat      (wr_beat),
      .o_mem_arvalid  (o_mem_arvalid),
      .i_mem_arready  (i_mem_arready),
      .o_mem_arid     (o_mem_arid),
      .o_mem_araddr   (o_mem_araddr),
      .o_mem_arlen    (o_mem_arlen),
      .o_mem_arsize   (o_mem_arsize),
      .o_mem_arburst  (o_mem_arburst),
      .i_mem_rvalid   (i_mem_rvalid),
      .o_mem_rready   (o_mem_rready),
      .i_mem_rid      (i_mem_rid),
      .i_mem_rdata    (i_mem_rdata),
      .i_mem_rresp    (i_mem_rresp),
      .i_mem_rlast    (i_mem_rlast),
      .o_mem_awvalid  (o_mem_awvalid),
      .i_mem_awready  (i_mem_awready),
      .o_mem_awid     (o_mem_awid),
      .o_mem_awaddr   (o_mem_awaddr),
      .o_mem_awlen    (o_mem_awlen),
      .o_mem_awsize   (o_mem_awsize),
      .o_mem_awburst  (o_mem_awburst),
      .o_mem_wvalid   (o_mem_wvalid),
      .i_mem_wready   (i_mem_wready),
      .o_mem_wdata    (o_mem_wdata),
      .o_mem_wstrb    (o_mem_wstrb),
      .o_mem_wlast    (o_mem_wlast),
      .i_mem_bvalid   (i_mem_bvalid),
      .o_mem_bready   (o_mem_bready),
      .i_mem_bid      (i_mem_bid),
      .i_mem_bresp    (i_mem_bresp)
  );

`ifndef SYNTHESIS
  // Frame structure at the stream
  localparam int unsigned SIZE_Q = 4;
  localparam int unsigned BEAT_X_W = SIZE_W - 2;

  logic [SIZE_Q-1:0][2*SIZE_W-1:0] inv_size_q_r;
  logic [2:0] inv_size_count_r;
  logic [BEAT_X_W-1:0] inv_beat_x_r;
  logic [SIZE_W-1:0] inv_line_y_r;
  logic inv_ofr_push;
  logic inv_beat;
  logic [SIZE_W-1:0] inv_width;
  logic [SIZE_W-1:0] inv_height;
  logic inv_line_end;
  logic inv_frame_end;
  logic inv_first_exp;

  assign inv_ofr_push = ofr_valid && ofr_ready;
  assign inv_beat = o_vid_tvalid && i_vid_tready;
  assign {inv_width, inv_height} = inv_size_q_r[0];
  assign inv_line_end = inv_beat_x_r == BEAT_X_W'((inv_width >> 2) - 1'b1);
  assign inv_frame_end = inv_line_end && inv_line_y_r == inv_height - 1'b1;
  assign inv_first_exp = inv_beat_x_r == '0 && inv_line_y_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_size_q_r <= '0;
      inv_size_count_r <= '0;
      inv_beat_x_r <= '0;
      inv_line_y_r <= '0;
    end else begin
      if (inv_beat && inv_frame_end) begin
        for (int k = 0; k < SIZE_Q - 1; k++) begin
          inv_size_q_r[k] <= inv_size_q_r[k+1];
        end
      end
      if (inv_ofr_push) begin
        inv_size_q_r[3'(inv_size_count_r) - 3'(inv_beat && inv_frame_end)] <=
            {ofr_ctx.width, ofr_ctx.height};
      end
      inv_size_count_r <= inv_size_count_r + 3'(inv_ofr_push) - 3'(inv_beat && inv_frame_end);
      if (inv_beat) begin
        inv_beat_x_r <= inv_line_end ? '0 : inv_beat_x_r + 1'b1;
        if (inv_line_end) begin
          inv_line_y_r <= inv_frame_end ? '0 : inv_line_y_r + 1'b1;
        end
      end
    end
  end

  // Reads issued and returned at the memory port
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  logic [NUM_IDS-1:0][6:0] inv_rd_out_r;
  logic [7:0] inv_rd_total;
  logic inv_ar;
  logic inv_r_last;

  assign inv_ar = o_mem_arvalid && i_mem_arready;
  assign inv_r_last = i_mem_rvalid && o_mem_rready && i_mem_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_rd_out_r <= '0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        inv_rd_out_r[id] <= inv_rd_out_r[id] + 7'(inv_ar && o_mem_arid == AXI_ID_W'(id)) -
            7'(inv_r_last && i_mem_rid == AXI_ID_W'(id));
      end
    end
  end

  always_comb begin
    inv_rd_total = '0;
    for (int id = 0; id < NUM_IDS; id++) begin
      inv_rd_total += 8'(inv_rd_out_r[id]);
    end
  end

  // Vectors inside the programmed range, raw and as written
  localparam int unsigned RECS_PER_LINE = LINE_W / 32;

  logic [6:0] inv_range_x_r;
  logic [5:0] inv_range_y_r;
  logic [AXI_ADDR_W-1:0] inv_field_lo_r;
  logic [AXI_ADDR_W-1:0] inv_field_hi_r;
  logic inv_vec_in_range;
  logic inv_line_in_range;
  logic inv_field_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_range_x_r  <= '0;
      inv_range_y_r  <= '0;
      inv_field_lo_r <= '0;
      inv_field_hi_r <= '0;
    end else if (est_start) begin
      inv_range_x_r  <= est_ctx.cfg.range_x > 7'(MAX_RANGE_X) ? 7'(MAX_RANGE_X) : est_ctx.cfg.range_x;
      inv_range_y_r  <= est_ctx.cfg.range_y > 6'(MAX_RANGE_Y) ? 6'(MAX_RANGE_Y) : est_ctx.cfg.range_y;
      inv_field_lo_r <= est_ctx.b_slot_base + WS_FWD_OFS;
      inv_field_hi_r <= est_ctx.b_slot_base + WS_PREC_OFS;
    end
  end

  function automatic logic comp_in_range(input logic signed [VEC_W-1:0] value,
                                         input logic [6:0] range);
    return value >= -$signed({1'b0, range}) && value <= $signed({1'b0, range});
  endfunction

  assign inv_vec_in_range = comp_in_range(vec.vx, inv_range_x_r) &&
      comp_in_range(vec.vy, {1'b0, inv_range_y_r});
  assign inv_field_write = wr_req_valid[WR_VPP] && wr_req_ready[WR_VPP] &&
      wr_req[WR_VPP].addr >= inv_field_lo_r && wr_req[WR_VPP].addr < inv_field_hi_r;

  always_comb begin
    inv_line_in_range = 1'b1;
    for (int k = 0; k < RECS_PER_LINE; k++) begin
      inv_line_in_range &= comp_in_range(wr_req[WR_VPP].data[32*k+:VEC_W], inv_range_x_r) &&
          comp_in_range(wr_req[WR_VPP].data[32*k+VEC_W+:VEC_W], {1'b0, inv_range_y_r});
    end
  end

  a_vec_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vec_valid && vec_ready |-> inv_vec_in_range);
  a_record_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_field_write |-> inv_line_in_range);

  a_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_beat |-> inv_size_count_r != '0);
  a_size_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inv_size_count_r < 3'(SIZE_Q) || !inv_ofr_push);
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inv_beat |-> o_vid_tuser[0] == inv_first_exp);
  a_line_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inv_beat |-> o_vid_tlast == inv_line_end);
  a_read_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rvalid |-> inv_rd_out_r[i_mem_rid] != '0);
  a_read_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_rvalid |-> o_mem_rready);
  a_read_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inv_rd_total) <= MAX_READS);

`ifdef FORMAL
  // One-expression forms for the proof flow
  f_first_beat :
  assert property (@(posedge i_clk) !i_rst_n || !inv_beat || o_vid_tuser[0] == inv_first_exp);
  f_line_end :
  assert property (@(posedge i_clk) !i_rst_n || !inv_beat || o_vid_tlast == inv_line_end);
  f_read_expected :
  assert property (@(posedge i_clk) !i_rst_n || !i_mem_rvalid || inv_rd_out_r[i_mem_rid] != '0);
  f_vec_range :
  assert property (@(posedge i_clk) !i_rst_n || !(vec_valid && vec_ready) || inv_vec_in_range);
  f_record_range :
  assert property (@(posedge i_clk) !i_rst_n || !inv_field_write || inv_line_in_range);
  f_read_total :
  assert property (@(posedge i_clk) !i_rst_n || 32'(inv_rd_total) <= MAX_READS);
`endif
`endif

endmodule
