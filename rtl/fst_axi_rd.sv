// Read side of the AXI master.
// Six clients share the AR channel, the tile cache first while i_tile_priority is high and
// round robin otherwise. Each ID has an outstanding cap and a FIFO of issued line addresses
// in issue order, which routes every response beat back to its client (ID 7 keeps the
// issuing client with the address) and names the address of a failed read.
module fst_axi_rd
  import fst_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tile_priority,

    // Clients
    input  logic         [NUM_RD_CLIENTS-1:0] i_req_valid,
    output logic         [NUM_RD_CLIENTS-1:0] o_req_ready,
    input  fst_rd_req_t  [NUM_RD_CLIENTS-1:0] i_req,
    output logic         [NUM_RD_CLIENTS-1:0] o_resp_valid,
    output fst_rd_resp_t                      o_resp,

    // AR and R channels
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

    // Failed reads
    output logic                  o_err_valid,
    output logic [AXI_ADDR_W-1:0] o_err_addr,
    output logic [  AXI_ID_W-1:0] o_err_id
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned CLIENT_W = $clog2(NUM_RD_CLIENTS);
  localparam int unsigned CNT_W = $clog2(MAX_READS + 1);
  localparam int unsigned OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - OFS_W;
  localparam int unsigned TAG_W = LINE_ADDR_W + 1;
  localparam logic [AXI_ID_W-1:0] FIELD_ID = AXI_ID_W'(7);

  function automatic int unsigned id_cap(input int unsigned id);
    if (id < 4) return CAP_TILE_ID;
    if (id == 4) return CAP_INGEST;
    if (id == 5) return CAP_PREV;
    if (id == 6) return CAP_SWIN;
    return CAP_FIELD;
  endfunction

  // Owner of a response; ID 7 uses the client bit kept with the address
  function automatic logic [CLIENT_W-1:0] id_client(input logic [AXI_ID_W-1:0] id,
                                                    input logic plan);
    case (id)
      3'd4: return CLIENT_W'(RD_INGEST);
      3'd5: return CLIENT_W'(RD_PREV);
      3'd6: return CLIENT_W'(RD_SWIN);
      3'd7: return plan ? CLIENT_W'(RD_FIELD_PLAN) : CLIENT_W'(RD_FIELD_ME);
      default: return CLIENT_W'(RD_TILE);
    endcase
  endfunction

  typedef struct packed {
    logic plan;
    logic [LINE_ADDR_W-1:0] line;
  } tag_t;

  logic run_r;
  logic [NUM_IDS-1:0] room_r;
  logic total_room_r;
  logic [NUM_IDS-1:0][CNT_W-1:0] cnt_r;
  logic [CNT_W-1:0] total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Arbitration
  logic ar_ready;
  logic [NUM_RD_CLIENTS-1:0] eligible;
  logic grant_any;
  logic [CLIENT_W-1:0] grant_idx;
  logic [CLIENT_W-1:0] last_r;
  fst_rd_req_t grant_req;

  // The two field clients take turns on ID 7. Round robin alone favours the lower index
  // whenever ID 7 frees one slot at a time.
  logic plan_turn_r;
  logic field_both;
  logic [NUM_RD_CLIENTS-1:0] field_mask;

  assign field_both = i_req_valid[RD_FIELD_ME] && i_req_valid[RD_FIELD_PLAN];

  always_comb begin
    field_mask = '1;
    field_mask[RD_FIELD_ME] = !(field_both && plan_turn_r);
    field_mask[RD_FIELD_PLAN] = !(field_both && !plan_turn_r);
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      eligible[c] = run_r && ar_ready && total_room_r && i_req_valid[c] && field_mask[c]
          && room_r[i_req[c].id];
    end
  end

  always_comb begin
    logic [CLIENT_W-1:0] idx;
    grant_any = 1'b0;
    grant_idx = '0;
    idx = last_r;
    if (i_tile_priority && eligible[RD_TILE]) begin
      grant_any = 1'b1;
      grant_idx = CLIENT_W'(RD_TILE);
    end else begin
      for (int k = 0; k < NUM_RD_CLIENTS; k++) begin
        idx = (idx == CLIENT_W'(NUM_RD_CLIENTS - 1)) ? '0 : idx + 1'b1;
        if (!grant_any && eligible[idx]) begin
          grant_any = 1'b1;
          grant_idx = idx;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= CLIENT_W'(NUM_RD_CLIENTS - 1);
      plan_turn_r <= 1'b0;
    end else if (grant_any) begin
      last_r <= grant_idx;
      if (grant_idx == CLIENT_W'(RD_FIELD_ME)) begin
        plan_turn_r <= 1'b1;
      end else if (grant_idx == CLIENT_W'(RD_FIELD_PLAN)) begin
        plan_turn_r <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      o_req_ready[c] = grant_any && (grant_idx == CLIENT_W'(c));
    end
  end

  assign grant_req = i_req[grant_idx];

  // AR channel
  logic [AXI_ID_W+AXI_ADDR_W-1:0] ar_data;

  fst_axi_slice #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W)
  ) u_ar_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_any),
      .o_ready(ar_ready),
      .i_data ({grant_req.id, grant_req.addr}),
      .o_valid(o_mem_arvalid),
      .i_ready(i_mem_arready),
      .o_data (ar_data)
  );

  assign {o_mem_arid, o_mem_araddr} = ar_data;
  assign o_mem_arlen = 8'd1;
  assign o_mem_arsize = 3'd5;
  assign o_mem_arburst = 2'b01;

  // R input stage
  logic rready_r;
  logic r1_valid_r;
  logic [AXI_ID_W-1:0] r1_id_r;
  logic [AXI_DATA_W-1:0] r1_data_r;
  logic r1_err_r;
  logic r1_last_r;
  logic r1_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r   <= 1'b0;
      r1_valid_r <= 1'b0;
    end else begin
      rready_r   <= 1'b1;
      r1_valid_r <= i_mem_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rvalid && rready_r) begin
      r1_id_r   <= i_mem_rid;
      r1_data_r <= i_mem_rdata;
      r1_err_r  <= (i_mem_rresp == RESP_SLVERR) || (i_mem_rresp == RESP_DECERR);
      r1_last_r <= i_mem_rlast;
    end
  end

  assign o_mem_rready = rready_r;
  assign r1_done = r1_valid_r && r1_last_r;

  // Issued addresses per ID
  tag_t [NUM_IDS-1:0] head;
  logic [NUM_IDS-1:0] tag_valid;
  logic [NUM_IDS-1:0] tag_full;
  logic [NUM_IDS-1:0] tag_push;
  logic [NUM_IDS-1:0] tag_pop;
  tag_t grant_tag;

  assign grant_tag.plan = (grant_idx == CLIENT_W'(RD_FIELD_PLAN));
  assign grant_tag.line = grant_req.addr[AXI_ADDR_W-1:OFS_W];

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    localparam int unsigned DEPTH = id_cap(id);
    logic [$clog2(DEPTH+1)-1:0] level;

    assign tag_push[id] = grant_any && (grant_req.id == AXI_ID_W'(id));
    assign tag_pop[id]  = r1_done && (r1_id_r == AXI_ID_W'(id));

    /* verilator lint_off PINCONNECTEMPTY */
    // o_empty duplicates o_valid
    fst_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(DEPTH),
        .RAM_STORAGE(DEPTH >= 16)
    ) u_tags (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (tag_push[id]),
        .i_wdata(grant_tag),
        .o_full (tag_full[id]),
        .i_pop  (tag_pop[id]),
        .o_rdata(head[id]),
        .o_empty(),
        .o_valid(tag_valid[id]),
        .o_level(level)
    );
    /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
    a_level_matches_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(level) == 32'(cnt_r[id]));
`endif
  end

  // Outstanding counts and caps
  logic [NUM_IDS-1:0][CNT_W-1:0] cnt_nxt;
  logic [CNT_W-1:0] total_nxt;

  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      cnt_nxt[id] = cnt_r[id] + CNT_W'(tag_push[id]) - CNT_W'(tag_pop[id]);
    end
    total_nxt = total_r + CNT_W'(grant_any) - CNT_W'(r1_done);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
      total_r <= '0;
      room_r <= '0;
      total_room_r <= 1'b0;
    end else begin
      cnt_r   <= cnt_nxt;
      total_r <= total_nxt;
      for (int id = 0; id < NUM_IDS; id++) begin
        room_r[id] <= 32'(cnt_nxt[id]) < id_cap(id);
      end
      total_room_r <= 32'(total_nxt) < MAX_READS;
    end
  end

  // Response routing
  tag_t r1_tag;
  logic [CLIENT_W-1:0] r1_client;
  logic [NUM_IDS-1:0] err_first_r;
  logic r1_failed;

  assign r1_tag = head[r1_id_r];
  assign r1_client = id_client(r1_id_r, r1_tag.plan);
  assign r1_failed = r1_err_r || err_first_r[r1_id_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_first_r  <= '0;
      o_resp_valid <= '0;
      o_err_valid  <= 1'b0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if (r1_valid_r && (r1_id_r == AXI_ID_W'(id))) begin
          err_first_r[id] <= r1_err_r && !r1_last_r;
        end
      end
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        o_resp_valid[c] <= r1_valid_r && (r1_client == CLIENT_W'(c));
      end
      o_err_valid <= r1_done && r1_failed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      o_resp.id   <= r1_id_r;
      o_resp.data <= r1_data_r;
      o_resp.last <= r1_last_r;
      o_resp.err  <= r1_err_r;
    end
    if (r1_done) begin
      o_err_addr <= {r1_tag.line, OFS_W'(0)};
      o_err_id   <= r1_id_r;
    end
  end

`ifndef SYNTHESIS
  // Client contract
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_client_checks
    logic id_legal;
    always_comb begin
      case (c)
        RD_TILE:   id_legal = i_req[c].id < 3'd4;
        RD_INGEST: id_legal = i_req[c].id == 3'd4;
        RD_PREV:   id_legal = i_req[c].id == 3'd5;
        RD_SWIN:   id_legal = i_req[c].id == 3'd6;
        default:   id_legal = i_req[c].id == FIELD_ID;
      endcase
    end

    a_req_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid[c] |-> id_legal);
    a_req_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] |-> i_req[c].addr[OFS_W-1:0] == '0);
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req[c]
    ));
  end

  // Outstanding reads
  logic [NUM_IDS-1:0] beat_odd_r;
  logic [31:0] cnt_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_odd_r <= '0;
    end else if (i_mem_rvalid && rready_r) begin
      beat_odd_r[i_mem_rid] <= !beat_odd_r[i_mem_rid];
    end
  end

  always_comb begin
    cnt_sum = 0;
    for (int id = 0; id < NUM_IDS; id++) begin
      cnt_sum += 32'(cnt_r[id]);
    end
  end

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id_checks
    a_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cnt_r[id]) <= id_cap(id));
    a_no_tag_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_push[id] |-> !tag_full[id]);
  end

  a_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(total_r) <= MAX_READS && 32'(total_r) == cnt_sum);
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r1_valid_r |-> tag_valid[r1_id_r] && cnt_r[r1_id_r] != '0);
  a_rlast_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rvalid && rready_r |-> i_mem_rlast == beat_odd_r[i_mem_rid]);
  a_resp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_resp_valid));

  // AXI
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_arvalid && !i_mem_arready |=> o_mem_arvalid && $stable(
      {o_mem_arid, o_mem_araddr}
  ));
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_mem_arvalid && !o_mem_rready
                   && o_req_ready == '0 && o_resp_valid == '0);
`endif

endmodule
