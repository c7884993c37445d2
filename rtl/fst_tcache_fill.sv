// Tile cache miss handling: turns each tile miss into its 64-byte reads and writes the
// returned beats into the data banks. Reads go out on IDs 0 to 3 in turn, each ID keeps a
// FIFO of the slots it will fill in issue order, and a failed read writes zero for both of
// its beats so that the tile reads as zero there.
module fst_tcache_fill
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter  int unsigned SETS       = 64,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned TSLOT_W    = SET_W + WAY_W,
    localparam int unsigned BANK_DEPTH = SETS / 2 * WAYS * TILE_READS,
    localparam int unsigned BANK_AW    = $clog2(BANK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame
    input logic [1:0][AXI_ADDR_W-1:0] i_base,
    input logic [1:0][  STRIDE_W-1:0] i_stride,

    // Misses from the lookup, one per side and row parity and cycle, at 2 * side + parity
    input  logic [3:0]              i_miss_valid,
    input  logic [3:0][TSLOT_W-1:0] i_miss_slot,
    input  logic [3:0][ SIZE_W-1:0] i_miss_row,
    input  logic [3:0][ TCOL_W-1:0] i_miss_col,
    input  logic [3:0][        2:0] i_miss_reads,
    output logic                    o_idle,

    // Tile read client
    output logic         o_rd_req_valid,
    input  logic         i_rd_req_ready,
    output fst_rd_req_t  o_rd_req,
    input  logic         i_rd_resp_valid,
    input  fst_rd_resp_t i_rd_resp,

    // Bank writes, one side and row parity per cycle, even and odd word
    output logic                               o_wr_side,
    output logic                               o_wr_parity,
    output logic [        1:0]                 o_wr_en,
    output logic [BANK_AW-1:0]                 o_wr_addr,
    output logic [        1:0][AXI_DATA_W-1:0] o_wr_data,

    // Completed reads
    output logic [        1:0] o_done,
    output logic [TSLOT_W-1:0] o_done_slot,
    output logic               o_done_err
);

  localparam int unsigned QUEUE_W = TSLOT_W + SIZE_W + TCOL_W + 3;
  localparam int unsigned ROUTE_W = 1 + TSLOT_W + 2;
  localparam int unsigned ID_CAP = CAP_TILE_ID;
  localparam int unsigned CNT_W = $clog2(ID_CAP + 1);
  localparam int unsigned IDX_W = $clog2(TILE_IDS);

  typedef struct packed {
    logic [TSLOT_W-1:0] slot;
    logic [SIZE_W-1:0] row;
    logic [TCOL_W-1:0] col;
    logic [2:0] reads;
  } miss_t;

  typedef struct packed {
    logic side;
    logic [TSLOT_W-1:0] slot;
    logic [1:0] read;
  } route_t;

  // Miss queues
  logic  [3:0] queue_valid;
  logic  [3:0] queue_pop;
  miss_t [3:0] queue_head;
  logic  [3:0] queue_full;

  for (genvar stream = 0; stream < 4; stream++) begin : g_queue
    miss_t queue_in;
    /* verilator lint_off UNUSEDSIGNAL */
    // Level and empty duplicate o_full and o_valid
    logic [$clog2(MAX_MISSES+1)-1:0] level;
    logic empty;
    /* verilator lint_on UNUSEDSIGNAL */

    assign queue_in = '{
            slot: i_miss_slot[stream],
            row: i_miss_row[stream],
            col: i_miss_col[stream],
            reads: i_miss_reads[stream]
        };

    fst_fifo #(
        .WIDTH(QUEUE_W),
        .DEPTH(MAX_MISSES)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_miss_valid[stream]),
        .i_wdata(queue_in),
        .o_full (queue_full[stream]),
        .i_pop  (queue_pop[stream]),
        .o_rdata(queue_head[stream]),
        .o_empty(empty),
        .o_valid(queue_valid[stream]),
        .o_level(level)
    );
  end

  // Address pipeline
  logic m1_valid_r;
  logic m1_side_r;
  miss_t m1_r;
  logic m2_valid_r;
  logic m2_side_r;
  logic [TSLOT_W-1:0] m2_slot_r;
  logic [TCOL_W-1:0] m2_col_r;
  logic [2:0] m2_reads_r;
  logic [AXI_ADDR_W-1:0] m2_offset_r;
  logic issue_valid_r;
  logic issue_side_r;
  logic [TSLOT_W-1:0] issue_slot_r;
  logic [AXI_ADDR_W-1:0] issue_addr_r;
  logic [1:0] issue_read_r;
  logic [1:0] issue_last_r;
  logic [1:0] turn_r;

  logic req_valid_r;
  fst_rd_req_t req_r;
  logic req_hs;
  logic req_load;
  logic issue_done;
  logic issue_take;
  logic m2_take;
  logic m1_take;
  logic [1:0] pick;
  logic pick_any;

  logic [TILE_IDS-1:0][CNT_W-1:0] id_cnt_r;
  logic [TILE_IDS-1:0] id_room;
  logic [IDX_W-1:0] id_next_r;
  logic [IDX_W-1:0] id_sel;
  logic id_ok;

  assign req_hs = req_valid_r && i_rd_req_ready;
  assign req_load = issue_valid_r && (!req_valid_r || req_hs) && id_ok;
  assign issue_done = req_load && (issue_read_r == issue_last_r);
  assign issue_take = !issue_valid_r || issue_done;
  assign m2_take = !m2_valid_r || issue_take;
  assign m1_take = !m1_valid_r || m2_take;

  // Streams in turn, starting after the one served last
  always_comb begin
    pick = turn_r;
    pick_any = 1'b0;
    for (int k = 3; k >= 0; k--) begin
      logic [1:0] stream;
      stream = turn_r + 2'(k);
      if (queue_valid[stream]) begin
        pick = stream;
        pick_any = 1'b1;
      end
    end
    queue_pop = '0;
    if (m1_take && pick_any) begin
      queue_pop[pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r <= 1'b0;
      m2_valid_r <= 1'b0;
      issue_valid_r <= 1'b0;
      turn_r <= '0;
    end else begin
      if (m1_take) begin
        m1_valid_r <= pick_any;
        if (pick_any) begin
          turn_r <= pick + 1'b1;
        end
      end
      if (m2_take) begin
        m2_valid_r <= m1_valid_r;
      end
      if (issue_take) begin
        issue_valid_r <= m2_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (m1_take) begin
      m1_side_r <= pick[1];
      m1_r <= queue_head[pick];
    end
    if (m2_take) begin
      m2_side_r <= m1_side_r;
      m2_slot_r <= m1_r.slot;
      m2_col_r <= m1_r.col;
      m2_reads_r <= m1_r.reads;
      m2_offset_r <= AXI_ADDR_W'(m1_r.row * i_stride[m1_side_r]);
    end
    if (issue_take) begin
      issue_side_r <= m2_side_r;
      issue_slot_r <= m2_slot_r;
      issue_addr_r <= i_base[m2_side_r] + m2_offset_r + AXI_ADDR_W'({m2_col_r, 8'h00});
      issue_read_r <= '0;
      issue_last_r <= 2'(m2_reads_r - 3'd1);
    end else if (req_load) begin
      issue_addr_r <= issue_addr_r + AXI_ADDR_W'(LINE_BYTES);
      issue_read_r <= issue_read_r + 1'b1;
    end
  end

  // ID choice: the next ID in turn that has room
  always_comb begin
    for (int id = 0; id < TILE_IDS; id++) begin
      id_room[id] = 32'(id_cnt_r[id]) < ID_CAP;
    end
    id_ok  = 1'b0;
    id_sel = id_next_r;
    for (int k = TILE_IDS - 1; k >= 0; k--) begin
      logic [IDX_W-1:0] id;
      id = id_next_r + IDX_W'(k);
      if (id_room[id]) begin
        id_ok  = 1'b1;
        id_sel = id;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      id_next_r   <= '0;
    end else begin
      if (req_load) begin
        req_valid_r <= 1'b1;
        id_next_r   <= id_sel + 1'b1;
      end else if (req_hs) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_r.addr <= issue_addr_r;
      req_r.id   <= AXI_ID_W'(id_sel);
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req = req_r;

  // Response stage
  logic resp_valid_r;
  fst_rd_resp_t resp_r;
  logic [TILE_IDS-1:0] err_first_r;
  route_t [TILE_IDS-1:0] route_head;
  logic [TILE_IDS-1:0] route_valid;
  logic [TILE_IDS-1:0] route_full;
  logic [TILE_IDS-1:0] route_push;
  logic [TILE_IDS-1:0] route_pop;
  logic [IDX_W-1:0] resp_id;
  route_t route;
  logic resp_done;
  logic resp_failed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= 1'b0;
    end else begin
      resp_valid_r <= i_rd_resp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_resp_valid) begin
      resp_r <= i_rd_resp;
    end
  end

  assign resp_id = resp_r.id[IDX_W-1:0];
  assign route = route_head[resp_id];
  assign resp_done = resp_valid_r && resp_r.last;
  assign resp_failed = resp_r.err || err_first_r[resp_id];

  for (genvar id = 0; id < TILE_IDS; id++) begin : g_route
    route_t route_in;
    /* verilator lint_off UNUSEDSIGNAL */
    // Level and empty duplicate o_full and o_valid
    logic [$clog2(ID_CAP+1)-1:0] level;
    logic empty;
    /* verilator lint_on UNUSEDSIGNAL */

    assign route_in = '{side: issue_side_r, slot: issue_slot_r, read: issue_read_r};
    assign route_push[id] = req_load && (id_sel == IDX_W'(id));
    assign route_pop[id] = resp_done && (resp_id == IDX_W'(id));

    fst_fifo #(
        .WIDTH(ROUTE_W),
        .DEPTH(ID_CAP)
    ) u_route (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (route_push[id]),
        .i_wdata(route_in),
        .o_full (route_full[id]),
        .i_pop  (route_pop[id]),
        .o_rdata(route_head[id]),
        .o_empty(empty),
        .o_valid(route_valid[id]),
        .o_level(level)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_first_r <= '0;
      id_cnt_r <= '0;
    end else begin
      for (int id = 0; id < TILE_IDS; id++) begin
        if (resp_valid_r && resp_id == IDX_W'(id)) begin
          err_first_r[id] <= resp_r.err && !resp_r.last;
        end
        id_cnt_r[id] <= id_cnt_r[id] + CNT_W'(route_push[id]) - CNT_W'(route_pop[id]);
      end
    end
  end

  // Bank writes. The even beat of a read that fails only on its odd beat is written again
  // as zero, so the whole 64-byte part reads as zero.
  assign o_wr_side = route.side;
  assign o_wr_parity = route.slot[WAY_W];
  assign o_wr_addr = {route.slot[TSLOT_W-1:WAY_W+1], route.slot[WAY_W-1:0], route.read};
  assign o_wr_en[0] = resp_valid_r && (!resp_r.last || (resp_r.err && !err_first_r[resp_id]));
  assign o_wr_en[1] = resp_valid_r && resp_r.last;
  assign o_wr_data[0] = (resp_r.err || resp_r.last) ? '0 : resp_r.data;
  assign o_wr_data[1] = resp_failed ? '0 : resp_r.data;

  assign o_done[0] = resp_done && !route.side;
  assign o_done[1] = resp_done && route.side;
  assign o_done_slot = route.slot;
  assign o_done_err = resp_failed;

  assign o_idle = !(|queue_valid) && !m1_valid_r && !m2_valid_r && !issue_valid_r
      && !req_valid_r && id_cnt_r == '0;

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));
  a_req_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> o_rd_req.addr[5:0] == '0 && o_rd_req.id < AXI_ID_W'(TILE_IDS));
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resp_valid_r |-> resp_r.id < AXI_ID_W'(TILE_IDS) && route_valid[resp_id]);
  for (genvar stream = 0; stream < 4; stream++) begin : g_queue_checks
    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_miss_valid[stream] |-> !queue_full[stream]);
  end
  for (genvar id = 0; id < TILE_IDS; id++) begin : g_id_checks
    a_id_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(id_cnt_r[id]) <= ID_CAP);
    a_route_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) route_push[id] |-> !route_full[id]);
  end
`endif

endmodule
