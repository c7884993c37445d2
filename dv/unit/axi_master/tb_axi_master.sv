// Unit testbench of fst_axi_master
`timescale 1ns / 1ps

module tb_axi_master;
  import fst_pkg::*;

  localparam int unsigned READ_LATENCY = 160;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned READ_LINES = 4096;
  localparam logic [31:0] READ_BASE = 32'h1000_0000;
  localparam logic [31:0] WRITE_BASE = 32'h4000_0000;
  localparam int unsigned DRAIN_LIMIT = 50000;
  localparam int unsigned STARVE_LIMIT = 4000;

  // Test settings
  string test_name;
  int traffic_cycles;
  int ar_ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int r_valid_pct;
  int b_valid_pct;
  int priority_pct;
  bit errors_on;
  bit error_storm;
  bit saturate;
  bit check_starve;

  logic clk;
  logic rst_n;
  longint cycle;
  longint reset_release;
  int fails;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic tile_priority;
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

  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;

  fst_axi_master u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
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
      .o_mem_arvalid  (arvalid),
      .i_mem_arready  (arready),
      .o_mem_arid     (arid),
      .o_mem_araddr   (araddr),
      .o_mem_arlen    (arlen),
      .o_mem_arsize   (arsize),
      .o_mem_arburst  (arburst),
      .i_mem_rvalid   (rvalid),
      .o_mem_rready   (rready),
      .i_mem_rid      (rid),
      .i_mem_rdata    (rdata),
      .i_mem_rresp    (rresp),
      .i_mem_rlast    (rlast),
      .o_mem_awvalid  (awvalid),
      .i_mem_awready  (awready),
      .o_mem_awid     (awid),
      .o_mem_awaddr   (awaddr),
      .o_mem_awlen    (awlen),
      .o_mem_awsize   (awsize),
      .o_mem_awburst  (awburst),
      .o_mem_wvalid   (wvalid),
      .i_mem_wready   (wready),
      .o_mem_wdata    (wdata),
      .o_mem_wstrb    (wstrb),
      .o_mem_wlast    (wlast),
      .i_mem_bvalid   (bvalid),
      .o_mem_bready   (bready),
      .i_mem_bid      (bid),
      .i_mem_bresp    (bresp)
  );

  // Memory contents and error map, both fixed by the address
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [LINE_W-1:0] read_line(input logic [31:0] addr);
    logic [LINE_W-1:0] line;
    for (int k = 0; k < LINE_W / 32; k++) begin
      line[32*k+:32] = mix(addr + 32'(4 * k));
    end
    return line;
  endfunction

  function automatic logic [1:0] read_resp(input logic [31:0] addr, input int beat);
    logic [31:0] h;
    if (!errors_on) return RESP_OKAY;
    h = mix(addr ^ 32'h5bd1_e995) % (error_storm ? 3 : 40);
    if (h == 0 && beat == 0) return RESP_SLVERR;
    if (h == 1 && beat == 1) return RESP_DECERR;
    if (h == 2) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic bit read_fails(input logic [31:0] addr);
    return read_resp(addr, 0) != RESP_OKAY || read_resp(addr, 1) != RESP_OKAY;
  endfunction

  function automatic logic [1:0] write_resp(input logic [31:0] addr);
    if (!errors_on) return RESP_OKAY;
    if (error_storm) return RESP_SLVERR;
    return (mix(addr ^ 32'h2545_f491) % 12 == 0) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  function automatic bit [35:0] err_key(input logic write, input logic [2:0] id,
                                        input logic [31:0] addr);
    return {write, id, addr};
  endfunction

  function automatic int id_cap(input int id);
    if (id < 4) return CAP_TILE_ID;
    if (id == 4) return CAP_INGEST;
    if (id == 5) return CAP_PREV;
    if (id == 6) return CAP_SWIN;
    return CAP_FIELD;
  endfunction

  function automatic logic [2:0] client_id(input int c);
    case (c)
      RD_TILE:   return 3'($urandom % 4);
      RD_INGEST: return 3'd4;
      RD_PREV:   return 3'd5;
      RD_SWIN:   return 3'd6;
      default:   return 3'd7;
    endcase
  endfunction

  function automatic bit id_owned(input int c, input logic [2:0] id);
    case (c)
      RD_TILE:   return id < 3'd4;
      RD_INGEST: return id == 3'd4;
      RD_PREV:   return id == 3'd5;
      RD_SWIN:   return id == 3'd6;
      default:   return id == 3'd7;
    endcase
  endfunction

  task automatic fail(input string msg);
    fails++;
    if (fails <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  // Memory model state
  typedef struct {
    logic [31:0] addr;
    longint due;
  } rd_pend_t;

  typedef struct {
    longint due;
    logic [1:0] resp;
  } b_pend_t;

  rd_pend_t rd_pend[NUM_IDS][$];
  int rd_pend_beat[NUM_IDS];
  logic [31:0] aw_queue[$];
  logic [AXI_DATA_W-1:0] w_first;
  bit w_have_first;
  logic [LINE_W-1:0] w_lines[$];
  b_pend_t b_pend[$];
  logic [LINE_W-1:0] written[logic [31:0]];
  int write_commits[logic [31:0]];

  // Client state
  logic [31:0] rd_exp[NUM_RD_CLIENTS][NUM_IDS][$];
  int rd_exp_beat[NUM_RD_CLIENTS][NUM_IDS];
  int rd_rate[NUM_RD_CLIENTS];
  int wr_rate[NUM_WR_CLIENTS];
  bit rd_taken[NUM_RD_CLIENTS];
  bit wr_taken[NUM_WR_CLIENTS];
  int wr_seq[NUM_WR_CLIENTS];
  fst_wr_req_t wr_exp[NUM_WR_CLIENTS][$];
  fst_wr_req_t wr_all[$];
  int err_pending[bit [35:0]];
  int rd_wait[NUM_RD_CLIENTS];
  bit generating;

  // Measurements
  int accepted_cnt[NUM_IDS];
  int bus_cnt[NUM_IDS];
  int bus_max[NUM_IDS];
  int bus_total;
  int bus_total_max;
  int reads_done[NUM_RD_CLIENTS];
  int rd_beats_seen[NUM_RD_CLIENTS];
  int rd_beat_pulses[NUM_RD_CLIENTS];
  int wr_beat_pulses;
  int w_beats_seen;
  int writes_done;
  int rd_err_events;
  int wr_err_events;
  int interleaves;
  int priority_wins;
  int max_wait[NUM_RD_CLIENTS];
  int passed_over[NUM_RD_CLIENTS];
  int wr_passed_over[NUM_WR_CLIENTS];
  int err_queue_max;
  bit plan_turn;
  logic [2:0] last_rid;
  bit last_rid_open;
  bit b_fired;
  bit r_fired;

  function automatic bit memory_idle();
    for (int id = 0; id < NUM_IDS; id++) begin
      if (rd_pend[id].size() != 0) return 0;
    end
    return aw_queue.size() == 0 && w_lines.size() == 0 && b_pend.size() == 0 && !w_have_first;
  endfunction

  function automatic bit clients_idle();
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (rd_req_valid[c]) return 0;
      for (int id = 0; id < NUM_IDS; id++) begin
        if (rd_exp[c][id].size() != 0) return 0;
      end
    end
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (wr_req_valid[c] || wr_exp[c].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Drive on the falling edge
  always @(negedge clk) begin
    // Memory ready signals
    arready = ($urandom % 100) < 32'(ar_ready_pct);
    awready = ($urandom % 100) < 32'(aw_ready_pct);
    wready  = ($urandom % 100) < 32'(w_ready_pct);

    // R channel, picking a random ID among those due, so bursts interleave by beat
    if (!rvalid || r_fired) begin
      int due_ids[$];
      due_ids.delete();
      rvalid = 1'b0;
      for (int id = 0; id < NUM_IDS; id++) begin
        if (rd_pend[id].size() != 0 && rd_pend[id][0].due <= cycle) due_ids.push_back(id);
      end
      if (rst_n && due_ids.size() != 0 && ($urandom % 100) < 32'(r_valid_pct)) begin
        int id;
        int beat;
        logic [LINE_W-1:0] line;
        id = due_ids[$urandom%due_ids.size()];
        beat = rd_pend_beat[id];
        line = read_line(rd_pend[id][0].addr);
        rvalid = 1'b1;
        rid = 3'(id);
        rdata = line[AXI_DATA_W*beat+:AXI_DATA_W];
        rresp = read_resp(rd_pend[id][0].addr, beat);
        rlast = (beat == 1);
      end
    end

    // B channel
    if (!bvalid || b_fired) begin
      bvalid = 1'b0;
      if (rst_n && b_pend.size() != 0 && b_pend[0].due <= cycle &&
          ($urandom % 100) < 32'(b_valid_pct)) begin
        bvalid = 1'b1;
        bid = '0;
        bresp = b_pend[0].resp;
      end
    end

    // Tile priority in random phases
    if (($urandom % 400) == 0) tile_priority = ($urandom % 100) < 32'(priority_pct);

    // Phase rates when saturating
    if (saturate && (cycle % 3000) == 0) begin
      int levels[4] = '{0, 20, 60, 100};
      for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_rate[c] = levels[$urandom%4];
      for (int c = 0; c < NUM_WR_CLIENTS; c++) wr_rate[c] = levels[$urandom%4];
    end

    // Read clients hold a request until it is taken
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (rd_taken[c]) rd_req_valid[c] = 1'b0;
      if (!rd_req_valid[c] && generating && ($urandom % 100) < 32'(rd_rate[c])) begin
        rd_req_valid[c] = 1'b1;
        rd_req[c].id = client_id(c);
        rd_req[c].addr = READ_BASE + 32'(c) * 32'h0010_0000 + ($urandom % READ_LINES) * 64;
      end
    end

    // Write clients, each line written once
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (wr_taken[c]) wr_req_valid[c] = 1'b0;
      if (!wr_req_valid[c] && generating && ($urandom % 100) < 32'(wr_rate[c])) begin
        wr_req_valid[c] = 1'b1;
        wr_req[c].addr  = WRITE_BASE + 32'(c) * 32'h0100_0000 + 32'(wr_seq[c]) * 64;
        for (int k = 0; k < LINE_W / 32; k++) wr_req[c].data[32*k+:32] = $urandom;
        wr_seq[c]++;
      end
    end
  end

  // Sample and check on the rising edge
  always @(posedge clk) begin
    cycle++;
    r_fired = rvalid && rready;
    b_fired = bvalid && bready;

    if (!rst_n) begin
      if (arvalid || awvalid || wvalid || rready || bready || rd_req_ready != '0 ||
          wr_req_ready != '0 || rd_resp_valid != '0 || wr_done_valid != '0 || bus_err_valid) begin
        if (cycle > 1) fail("DUT active in reset");
      end
    end else begin
      // Ready held high from the first edge out of reset
      if ((!rready || !bready) && cycle > reset_release + 1) fail("rready or bready low");

      // AR
      if (arvalid && arready) begin
        if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01 || araddr[5:0] != 0)
          fail($sformatf("bad AR %h len %0d size %0d burst %0d", araddr, arlen, arsize, arburst));
        rd_pend[arid].push_back('{addr: araddr, due: cycle + READ_LATENCY});
        bus_cnt[arid]++;
        bus_total++;
        if (bus_cnt[arid] > id_cap(arid)) fail($sformatf("ID %0d over its cap", arid));
        if (bus_total > MAX_READS) fail("more than MAX_READS outstanding");
        if (bus_cnt[arid] > bus_max[arid]) bus_max[arid] = bus_cnt[arid];
        if (bus_total > bus_total_max) bus_total_max = bus_total;
      end

      // R
      if (r_fired) begin
        if (last_rid_open && rid != last_rid) interleaves++;
        last_rid = rid;
        last_rid_open = !rlast;
        rd_pend_beat[rid]++;
        if (rlast) begin
          void'(rd_pend[rid].pop_front());
          rd_pend_beat[rid] = 0;
          bus_cnt[rid]--;
          bus_total--;
        end
      end

      // AW and W
      if (awvalid && awready) begin
        if (awid != 0 || awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01 || awaddr[5:0] != 0)
          fail($sformatf("bad AW %h", awaddr));
        aw_queue.push_back(awaddr);
      end
      if (wvalid && wready) begin
        w_beats_seen++;
        if (wstrb != '1) fail("partial wstrb");
        if (wlast != w_have_first) fail("wlast not on the second beat");
        if (w_have_first) begin
          w_lines.push_back({wdata, w_first});
          w_have_first = 0;
        end else begin
          w_first = wdata;
          w_have_first = 1;
        end
      end
      while (aw_queue.size() != 0 && w_lines.size() != 0) begin
        logic [31:0] addr;
        logic [LINE_W-1:0] line;
        addr = aw_queue.pop_front();
        line = w_lines.pop_front();
        written[addr] = line;
        write_commits[addr] = write_commits.exists(addr) ? write_commits[addr] + 1 : 1;
        b_pend.push_back('{due: cycle + 4 + ($urandom % 40), resp: write_resp(addr)});
      end
      if (b_fired) void'(b_pend.pop_front());

      // Read responses at the clients
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (rd_beat[c] != rd_resp_valid[c]) fail("rd_beat differs from the response valid");
        if (rd_beat[c]) rd_beat_pulses[c]++;
        if (rd_resp_valid[c]) begin
          fst_rd_resp_t resp;
          resp = rd_resp[c];
          rd_beats_seen[c]++;
          if (!id_owned(c, resp.id)) begin
            fail($sformatf("client %0d got ID %0d", c, resp.id));
          end else if (rd_exp[c][resp.id].size() == 0) begin
            fail($sformatf("client %0d got an unexpected beat on ID %0d", c, resp.id));
          end else begin
            logic [31:0] addr;
            int beat;
            logic [LINE_W-1:0] line;
            addr = rd_exp[c][resp.id][0];
            beat = rd_exp_beat[c][resp.id];
            line = read_line(addr);
            if (resp.data != line[AXI_DATA_W*beat+:AXI_DATA_W])
              fail($sformatf(
                   "client %0d ID %0d addr %h beat %0d data mismatch", c, resp.id, addr, beat));
            if (resp.last != (beat == 1))
              fail($sformatf("client %0d ID %0d last flag wrong", c, resp.id));
            if (resp.err != (read_resp(addr, beat) != RESP_OKAY))
              fail($sformatf("client %0d ID %0d addr %h err flag wrong", c, resp.id, addr));
            if (beat == 1) begin
              void'(rd_exp[c][resp.id].pop_front());
              rd_exp_beat[c][resp.id] = 0;
              accepted_cnt[resp.id]--;
              reads_done[c]++;
            end else begin
              rd_exp_beat[c][resp.id] = 1;
            end
          end
        end
      end

      // Tile priority, checked against the counts the DUT sees this cycle
      if (tile_priority && rd_req_valid[RD_TILE] && !rd_req_ready[RD_TILE] &&
          rd_req_ready != '0 && accepted_cnt[rd_req[RD_TILE].id] < CAP_TILE_ID)
        fail("another client won over the tile cache while it had priority");
      if (tile_priority && rd_req_ready[RD_TILE] && rd_req_valid != 6'b000001) priority_wins++;

      // Round robin: a client that stays eligible is passed over at most five times in a row.
      // A grant by tile priority moves the pointer back to the tile cache, so it restarts the
      // count.
      if (rd_req_ready != '0) begin
        int granted;
        int total_accepted;
        bit field_both;
        granted = $clog2(rd_req_ready);
        total_accepted = 0;
        for (int id = 0; id < NUM_IDS; id++) total_accepted += accepted_cnt[id];
        field_both = rd_req_valid[RD_FIELD_ME] && rd_req_valid[RD_FIELD_PLAN];
        for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
          bit eligible;
          eligible = rd_req_valid[c] && accepted_cnt[rd_req[c].id] < id_cap(rd_req[c].id) &&
              total_accepted < MAX_READS;
          if (field_both && c == RD_FIELD_ME && plan_turn) eligible = 0;
          if (field_both && c == RD_FIELD_PLAN && !plan_turn) eligible = 0;
          if (c == granted || !eligible || (tile_priority && granted == RD_TILE)) begin
            passed_over[c] = 0;
          end else begin
            passed_over[c]++;
            if (passed_over[c] > NUM_RD_CLIENTS - 1)
              fail($sformatf("client %0d passed over %0d times", c, passed_over[c]));
          end
        end
        if (granted == RD_FIELD_ME) plan_turn = 1;
        if (granted == RD_FIELD_PLAN) plan_turn = 0;
      end

      // Read requests taken
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        rd_taken[c] = rd_req_valid[c] && rd_req_ready[c];
        if (rd_req_ready[c] && !rd_req_valid[c]) fail("ready without valid");
        if (rd_taken[c]) begin
          rd_exp[c][rd_req[c].id].push_back(rd_req[c].addr);
          accepted_cnt[rd_req[c].id]++;
          if (accepted_cnt[rd_req[c].id] > id_cap(rd_req[c].id))
            fail($sformatf("ID %0d accepted over its cap", rd_req[c].id));
          if (read_fails(rd_req[c].addr)) begin
            bit [35:0] key;
            key = err_key(1'b0, rd_req[c].id, rd_req[c].addr);
            err_pending[key] = err_pending.exists(key) ? err_pending[key] + 1 : 1;
          end
          rd_wait[c] = 0;
        end else if (rd_req_valid[c]) begin
          rd_wait[c]++;
          if (rd_wait[c] > max_wait[c]) max_wait[c] = rd_wait[c];
        end
      end

      // Write round robin: a waiting client is passed over at most once
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_req_ready != '0 && !wr_req_ready[c] && wr_req_valid[c]) begin
          wr_passed_over[c]++;
          if (wr_passed_over[c] > NUM_WR_CLIENTS - 1)
            fail($sformatf("write client %0d passed over %0d times", c, wr_passed_over[c]));
        end else if (wr_req_ready[c] || !wr_req_valid[c]) begin
          wr_passed_over[c] = 0;
        end
      end

      // Writes taken and completed
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        wr_taken[c] = wr_req_valid[c] && wr_req_ready[c];
        if (wr_req_ready[c] && !wr_req_valid[c]) fail("write ready without valid");
        if (wr_taken[c]) begin
          wr_exp[c].push_back(wr_req[c]);
          wr_all.push_back(wr_req[c]);
          if (write_resp(wr_req[c].addr) != RESP_OKAY) begin
            bit [35:0] key;
            key = err_key(1'b1, 3'(c), wr_req[c].addr);
            err_pending[key] = err_pending.exists(key) ? err_pending[key] + 1 : 1;
          end
        end
        if (wr_done_valid[c]) begin
          if (wr_exp[c].size() == 0) begin
            fail($sformatf("write client %0d got an unexpected done", c));
          end else begin
            fst_wr_req_t req;
            req = wr_exp[c].pop_front();
            if (wr_done_err[c] != (write_resp(req.addr) != RESP_OKAY))
              fail($sformatf("write client %0d addr %h done error flag wrong", c, req.addr));
            writes_done++;
          end
        end
      end
      if (wr_beat) wr_beat_pulses++;

      if (32'(u_dut.u_wr.err_level) > err_queue_max) err_queue_max = 32'(u_dut.u_wr.err_level);

      // Error events
      if (bus_err_valid) begin
        bit [35:0] key;
        key = err_key(bus_err.write, bus_err.id, bus_err.addr);
        if (bus_err.write) wr_err_events++;
        else rd_err_events++;
        if (!err_pending.exists(key) || err_pending[key] == 0)
          fail($sformatf(
               "unexpected bus error write %0d ID %0d addr %h",
               bus_err.write,
               bus_err.id,
               bus_err.addr
               ));
        else err_pending[key]--;
      end
    end
  end

  // Test settings by name
  task automatic configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mixed";
    traffic_cycles = 30000;
    ar_ready_pct = 80;
    aw_ready_pct = 80;
    w_ready_pct = 80;
    r_valid_pct = 90;
    b_valid_pct = 80;
    priority_pct = 50;
    errors_on = 1;
    error_storm = 0;
    saturate = 0;
    check_starve = 1;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_rate[c] = 20;
    for (int c = 0; c < NUM_WR_CLIENTS; c++) wr_rate[c] = 10;
    case (test_name)
      "clean": begin
        errors_on = 0;
      end
      "mixed": ;
      "saturate": begin
        saturate = 1;
        ar_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        r_valid_pct = 100;
        b_valid_pct = 100;
        traffic_cycles = 60000;
        check_starve = 0;
      end
      "storm": begin
        error_storm  = 1;
        ar_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct  = 100;
        r_valid_pct  = 100;
        b_valid_pct  = 100;
        for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_rate[c] = 100;
        for (int c = 0; c < NUM_WR_CLIENTS; c++) wr_rate[c] = 100;
        check_starve = 0;
      end
      "stall": begin
        ar_ready_pct = 30;
        aw_ready_pct = 30;
        w_ready_pct  = 40;
        r_valid_pct  = 50;
        b_valid_pct  = 30;
      end
      "priority": begin
        priority_pct = 95;
        rd_rate[RD_TILE] = 100;
        check_starve = 0;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  task automatic final_checks();
    int total_reads;
    total_reads = 0;
    foreach (err_pending[key]) begin
      if (err_pending[key] != 0)
        fail($sformatf(
             "missing bus error event write %0d ID %0d addr %h", key[35], key[34:32], key[31:0]));
    end
    foreach (wr_all[i]) begin
      logic [31:0] addr;
      addr = wr_all[i].addr;
      if (!write_commits.exists(addr) || write_commits[addr] != 1)
        fail($sformatf("write to %h did not land exactly once", addr));
      else if (written[addr] != wr_all[i].data) fail($sformatf("write to %h has wrong data", addr));
    end
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      total_reads += reads_done[c];
      if (rd_beat_pulses[c] != 2 * reads_done[c]) fail("read beat count wrong");
      if (reads_done[c] == 0) fail($sformatf("client %0d got no reads", c));
      if (check_starve && max_wait[c] > STARVE_LIMIT)
        fail($sformatf("client %0d waited %0d cycles", c, max_wait[c]));
    end
    if (wr_beat_pulses != w_beats_seen || w_beats_seen != 2 * wr_all.size())
      fail("write beat count wrong");
    if (writes_done != wr_all.size()) fail("not every write completed");
    if (total_reads < 2000) fail("too few reads to mean anything");
    if (wr_all.size() < 200) fail("too few writes to mean anything");
    if (interleaves == 0) fail("read data never interleaved");
    if (errors_on && (rd_err_events < 10 || wr_err_events < 5)) fail("too few error events");
    if (!errors_on && (rd_err_events != 0 || wr_err_events != 0))
      fail("error events without errors");
    if (saturate) begin
      if (bus_total_max != MAX_READS) fail("total outstanding never reached MAX_READS");
      for (int id = 0; id < NUM_IDS; id++) begin
        if (bus_max[id] != id_cap(id)) fail($sformatf("ID %0d never reached its cap", id));
      end
    end
    if (test_name == "priority" && priority_wins < 100) fail("tile priority hardly exercised");

    $display("reads %0d, writes %0d, read errors %0d, write errors %0d", total_reads,
             wr_all.size(), rd_err_events, wr_err_events);
    for (int c = 0; c < NUM_RD_CLIENTS; c++)
      $display("read client %0d: %0d reads, longest wait %0d", c, reads_done[c], max_wait[c]);
    for (int id = 0; id < NUM_IDS; id++)
      $display("ID %0d: most outstanding %0d of %0d", id, bus_max[id], id_cap(id));
    $display("write error queue peak %0d", err_queue_max);
    $display("most outstanding in total %0d, interleaved beats %0d, priority wins %0d",
             bus_total_max, interleaves, priority_wins);
  endtask

  initial begin
    int drain;
    configure();
    fails = 0;
    cycle = 0;
    rst_n = 1'b0;
    generating = 1'b1;
    tile_priority = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    rd_req_valid = '0;
    wr_req_valid = '0;
    repeat (8) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    reset_release = cycle;
    repeat (traffic_cycles) @(posedge clk);
    generating = 1'b0;
    drain = 0;
    while (!(clients_idle() && memory_idle()) && drain < DRAIN_LIMIT) begin
      @(posedge clk);
      drain++;
    end
    repeat (20) @(posedge clk);
    if (drain >= DRAIN_LIMIT) fail("traffic did not drain");
    final_checks();
    if (fails == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED with %0d errors", test_name, fails);
    end
    $finish;
  end

endmodule
