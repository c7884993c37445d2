// Tile cache tags and way state of one side.
// Tags live in a RAM read one stage ahead of the compare. A committed lookup updates the tags
// and way state one cycle later from registers, so the compare merges that pending update,
// and a tag word written after the read is kept aside while the compare holds. Valid, ready,
// bad, pin and pending-read state sit in flops because lookups, releases and fills update
// them in the same cycle. A failed tile no longer matches, so later lookups fetch it again.
module fst_tcache_tags
  import fst_pkg::*;
  import fst_plan_pkg::*;
#(
    parameter int unsigned SETS = 64,
    parameter int unsigned PIN_W = 9,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TSLOT_W = SET_W + WAY_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag read for the op entering the compare stage
    input logic             i_read,
    input logic [SET_W-1:0] i_read_set,

    // Compare stage
    input  logic             i_look_valid,
    input  logic [SET_W-1:0] i_look_set,
    input  logic [TAG_W-1:0] i_look_tag,
    output logic             o_hit,
    output logic [WAY_W-1:0] o_hit_way,
    output logic             o_free,
    output logic [WAY_W-1:0] o_victim,
    input  logic             i_commit,
    input  logic [      2:0] i_commit_reads,

    // Pin release
    input logic               i_release,
    input logic [TSLOT_W-1:0] i_release_slot,

    // Completed reads
    input  logic               i_done,
    input  logic [TSLOT_W-1:0] i_done_slot,
    input  logic               i_done_err,
    output logic               o_filled,

    // Ready query of the data stage
    input  logic [NUM_POS-1:0][TSLOT_W-1:0] i_query_slot,
    output logic [NUM_POS-1:0]              o_query_ready,

    input logic i_invalidate
);

  localparam int unsigned SLOTS = SETS * WAYS;

  logic [WAYS-1:0][TAG_W-1:0] tag_rdata;
  logic [WAYS-1:0][TAG_W-1:0] tag_word;
  logic [WAYS-1:0][TAG_W-1:0] tag_wdata;
  logic forward_r;
  logic [WAYS-1:0][TAG_W-1:0] forward_word_r;

  logic [SLOTS-1:0] valid_r;
  logic [SLOTS-1:0] ready_r;
  logic [SLOTS-1:0] bad_r;
  logic [SLOTS-1:0][PIN_W-1:0] pin_r;
  logic [SLOTS-1:0] pinned_r;
  logic [SLOTS-1:0][2:0] pending_r;
  logic [WAY_W-1:0] rotate_r;

  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_match;
  logic [WAYS-1:0] way_unpinned;
  logic alloc;
  logic [WAY_W-1:0] way_sel;

  // Committed lookup, applied in the next cycle
  logic update_r;
  logic update_alloc_r;
  logic [SET_W-1:0] update_set_r;
  logic [WAY_W-1:0] update_way_r;
  logic [TSLOT_W-1:0] update_slot;
  logic [WAYS-1:0][TAG_W-1:0] update_word_r;
  logic [2:0] update_reads_r;
  logic update_same_set;
  logic tag_write;

  assign update_slot = {update_set_r, update_way_r};
  assign tag_write = update_r && update_alloc_r;
  assign update_same_set = update_r && update_set_r == i_look_set;

  // Tag RAM
  fst_ram_1r1w #(
      .WIDTH(WAYS * TAG_W),
      .DEPTH(SETS)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_we   (tag_write),
      .i_waddr(update_set_r),
      .i_wdata(update_word_r),
      .i_re   (i_read),
      .i_raddr(i_read_set),
      .o_rdata(tag_rdata)
  );

  // A word written in the cycle of the read, or while the compare holds, is kept aside
  logic forward_take;

  assign forward_take = tag_write && update_set_r == (i_read ? i_read_set : i_look_set);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_r <= 1'b0;
    end else if (i_read || forward_take) begin
      forward_r <= forward_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (forward_take) begin
      forward_word_r <= update_word_r;
    end
  end

  always_comb begin
    if (tag_write && update_same_set) begin
      tag_word = update_word_r;
    end else if (forward_r) begin
      tag_word = forward_word_r;
    end else begin
      tag_word = tag_rdata;
    end
  end

  // Compare, with the pending update merged
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      logic pending_way;
      logic way_bad;
      pending_way = update_same_set && update_way_r == WAY_W'(w);
      way_valid[w] = valid_r[{i_look_set, WAY_W'(w)}] || (pending_way && update_alloc_r);
      way_bad = bad_r[{i_look_set, WAY_W'(w)}] && !(pending_way && update_alloc_r);
      way_match[w] = way_valid[w] && !way_bad && (tag_word[w] == i_look_tag);
      way_unpinned[w] = !pinned_r[{i_look_set, WAY_W'(w)}] && !pending_way;
    end
  end

  always_comb begin
    o_hit_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (way_match[w]) begin
        o_hit_way = WAY_W'(w);
      end
    end
  end

  // Victim: an invalid way first, otherwise an unpinned way from a rotating start
  always_comb begin
    logic [WAY_W-1:0] way;
    logic found_invalid;
    logic found_unpinned;
    logic [WAY_W-1:0] unpinned_way;
    found_invalid = 1'b0;
    found_unpinned = 1'b0;
    o_victim = '0;
    unpinned_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!way_valid[w]) begin
        found_invalid = 1'b1;
        o_victim = WAY_W'(w);
      end
    end
    for (int k = WAYS - 1; k >= 0; k--) begin
      way = rotate_r + WAY_W'(k);
      if (way_unpinned[way]) begin
        found_unpinned = 1'b1;
        unpinned_way   = way;
      end
    end
    if (!found_invalid) begin
      o_victim = unpinned_way;
    end
    o_free = found_invalid || found_unpinned;
  end

  assign o_hit   = |way_match;
  assign alloc   = i_commit && !o_hit;
  assign way_sel = o_hit ? o_hit_way : o_victim;

  always_comb begin
    tag_wdata = tag_word;
    tag_wdata[o_victim] = i_look_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r <= 1'b0;
      rotate_r <= '0;
    end else begin
      update_r <= i_commit;
      if (alloc) begin
        rotate_r <= rotate_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      update_alloc_r <= alloc;
      update_set_r   <= i_look_set;
      update_way_r   <= way_sel;
      update_word_r  <= tag_wdata;
      update_reads_r <= i_commit_reads;
    end
  end

  // Way state. A pinned flag per slot is kept beside the count, so the compare selects one
  // bit per way instead of a whole count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      ready_r <= '0;
      bad_r <= '0;
      pin_r <= '0;
      pinned_r <= '0;
      pending_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        logic inc;
        logic dec;
        logic done;
        logic [PIN_W-1:0] pin_nxt;
        inc = update_r && (update_slot == TSLOT_W'(s));
        dec = i_release && (i_release_slot == TSLOT_W'(s));
        done = i_done && (i_done_slot == TSLOT_W'(s));
        pin_nxt = pin_r[s] + PIN_W'(inc) - PIN_W'(dec);
        pin_r[s] <= pin_nxt;
        pinned_r[s] <= pin_nxt != '0;
        if (inc && update_alloc_r) begin
          valid_r[s] <= 1'b1;
          ready_r[s] <= 1'b0;
          bad_r[s] <= 1'b0;
          pending_r[s] <= update_reads_r;
        end else begin
          if (done) begin
            pending_r[s] <= pending_r[s] - 1'b1;
            if (pending_r[s] == 3'd1) begin
              ready_r[s] <= 1'b1;
            end
            if (i_done_err) begin
              bad_r[s] <= 1'b1;
            end
          end
          // A failed tile is dropped once its last use has gone, so a later use reads it again.
          if (i_invalidate || (dec && pin_nxt == '0 && bad_r[s])) begin
            valid_r[s] <= 1'b0;
          end
        end
      end
    end
  end

  assign o_filled = i_done && (pending_r[i_done_slot] == 3'd1);

  always_comb begin
    for (int p = 0; p < NUM_POS; p++) begin
      o_query_ready[p] = ready_r[i_query_slot[p]];
    end
  end

`ifndef SYNTHESIS
  // Reference copy of the tags, to check the merged word seen by the compare
  logic [WAYS-1:0][TAG_W-1:0] shadow_r[SETS];
  logic [WAYS-1:0][TAG_W-1:0] shadow_word;
  logic view_ok;

  always_ff @(posedge i_clk) begin
    if (tag_write) begin
      shadow_r[update_set_r] <= update_word_r;
    end
  end

  always_comb begin
    shadow_word = (tag_write && update_same_set) ? update_word_r : shadow_r[i_look_set];
    view_ok = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (valid_r[{i_look_set, WAY_W'(w)}] && tag_word[w] != shadow_word[w]) begin
        view_ok = 1'b0;
      end
    end
  end

  a_tag_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look_valid |-> view_ok);

  logic [SLOTS-1:0] pinned;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pinned[s] = pin_r[s] != '0;
    end
  end

  a_pinned_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pinned_r == pinned);
  a_commit_possible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |-> i_look_valid && (o_hit || o_free));
  a_alloc_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> i_commit_reads != '0 && 32'(i_commit_reads) <= TILE_READS);
  a_victim_unpinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update_r && update_alloc_r |-> !pinned[update_slot]);
  a_hit_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update_r && !update_alloc_r |-> valid_r[update_slot]);
  a_release_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> pinned[i_release_slot] && valid_r[i_release_slot] && ready_r[i_release_slot]);
  a_pin_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update_r && !i_release |-> pin_r[update_slot] != '1);
  a_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done |-> pending_r[i_done_slot] != '0 && !ready_r[i_done_slot] && pinned[i_done_slot]);
  a_invalidate_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_invalidate |-> pinned == '0 && !i_commit && !update_r);
  a_single_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look_valid |-> $onehot0(way_match));
`endif

endmodule
