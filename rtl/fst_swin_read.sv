// Search-window read pipeline: one 8-line by 10-byte read per cycle, every pixel clamped.
// The request is turned into bank addresses and registered, then every bank of the plane is
// read once at the two 16-byte words that hold the clamped run, and last each output byte is
// picked from its line's bank by the low five bits of its clamped column.
module fst_swin_read
  import fst_pkg::*;
  import fst_me_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    localparam int unsigned NUM_BANKS = 8,
    localparam int unsigned LINES_PER_BANK = WIN_LINES / NUM_BANKS,
    localparam int unsigned WORD_W = 128,
    localparam int unsigned LINE_MAX = (MAX_WIDTH / 2 + LINE_BYTES - 1) / LINE_BYTES * LINE_BYTES,
    localparam int unsigned PAIRS_PER_LINE = LINE_MAX / 32,
    localparam int unsigned RAM_DEPTH = LINES_PER_BANK * PAIRS_PER_LINE,
    localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_data_clk,

    // Plane size, held for the pair
    input logic [SIZE_W-1:0] i_width2,
    input logic [SIZE_W-1:0] i_height2,

    // Reads
    input  logic           i_rd_valid,
    input  fst_swin_req_t  i_rd_req,
    output logic           o_rd_valid,
    output fst_swin_data_t o_rd_data,

    // Bank reads, an even and an odd word address per bank
    output logic [1:0]                                     o_ram_re,
    output logic [1:0][NUM_BANKS-1:0][1:0][RAM_ADDR_W-1:0] o_ram_addr,
    input  logic [1:0][NUM_BANKS-1:0][1:0][    WORD_W-1:0] i_ram_rdata,

    output logic o_active
);

  localparam int unsigned WORD_IDX_W = $clog2(2 * PAIRS_PER_LINE);
  localparam int unsigned HALF_W = $clog2(PAIRS_PER_LINE);
  localparam int unsigned EVEN = 0;
  localparam int unsigned ODD = 1;

  if (SWIN_RD_LAT != 3) begin : g_latency_check
    $error("fst_swin_read: the pipeline has three stages");
  end

  typedef logic signed [COORD_W:0] pos_t;

  function automatic logic [SIZE_W-1:0] clamp_pos(input pos_t pos, input logic [SIZE_W-1:0] size);
    if (pos < 0) begin
      return '0;
    end else if (pos >= $signed({2'b00, size})) begin
      return size - 1'b1;
    end else begin
      return SIZE_W'(pos);
    end
  endfunction

  function automatic logic [RAM_ADDR_W-1:0] slot_base(input logic [2:0] slot);
    return RAM_ADDR_W'(slot) * RAM_ADDR_W'(PAIRS_PER_LINE);
  endfunction

  // Valid pipeline
  logic [SWIN_RD_LAT:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SWIN_RD_LAT-1:1], i_rd_valid};
    end
  end

  assign o_rd_valid = valid_r[SWIN_RD_LAT];
  assign o_active   = i_rd_valid || (|valid_r[SWIN_RD_LAT-1:1]);

  // Clamped run and word pair of the incoming request
  pos_t x_pos;
  pos_t y_pos;
  logic [5:0] run_ring;
  logic [SIZE_W-1:0] x_first;
  logic [WORD_IDX_W-1:0] word;
  logic [HALF_W-1:0] odd_half;
  logic [HALF_W-1:0] even_half;

  assign x_pos = pos_t'(i_rd_req.x);
  assign y_pos = pos_t'(i_rd_req.y);
  assign x_first = clamp_pos(x_pos, i_width2);
  assign word = WORD_IDX_W'(x_first >> 4);
  assign odd_half = HALF_W'(word >> 1);

  // The run past the last word of a full-length line needs nothing from the next word, so
  // the even read stays on the last one instead of leaving the line.
  assign even_half = (word[0] && (odd_half != HALF_W'(PAIRS_PER_LINE - 1)))
      ? odd_half + 1'b1 : odd_half;

  // Runs wholly above or below the plane repeat one edge line, so the run start is first
  // limited to -7 .. height2 - 1 to put that line in its own bank. Only its ring position
  // is kept.
  always_comb begin
    if (y_pos < -pos_t'(BLK - 1)) begin
      run_ring = 6'(-pos_t'(BLK - 1));
    end else if (y_pos >= $signed({2'b00, i_height2})) begin
      run_ring = 6'(i_height2 - 1'b1);
    end else begin
      run_ring = 6'(y_pos);
    end
  end

  // Request register
  // Every bank address is registered next to its own RAM, so the read stage sees no fanout
  // and only the requested plane's copies toggle.
  logic [1:0] ram_re_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_re_r <= '0;
    end else begin
      ram_re_r[PLANE_A] <= i_rd_valid && (i_rd_req.plane == PLANE_A);
      ram_re_r[PLANE_B] <= i_rd_valid && (i_rd_req.plane == PLANE_B);
    end
  end

  assign o_ram_re = ram_re_r;

  for (genvar p = 0; p < 2; p++) begin : g_plane_addr
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_addr
      logic [2:0] slot;

      // Bank b holds the run line with residue b
      assign slot = run_ring[5:3] + 3'((b < int'(run_ring[2:0])) ? 1 : 0);

      always_ff @(posedge i_data_clk) begin
        if (i_rd_valid && (i_rd_req.plane == fst_plane_e'(p))) begin
          o_ram_addr[p][b][EVEN] <= slot_base(slot) + RAM_ADDR_W'(even_half);
          o_ram_addr[p][b][ODD]  <= slot_base(slot) + RAM_ADDR_W'(odd_half);
        end
      end
    end
  end

  // Byte and bank selects, carried alongside the bank read
  logic [REGION-1:0][4:0] byte_sel_r;
  logic [BLK-1:0][2:0] line_bank_r;
  fst_plane_e plane_r;
  logic [REGION-1:0][4:0] byte_sel_s2_r;
  logic [BLK-1:0][2:0] line_bank_s2_r;
  fst_plane_e plane_s2_r;

  always_ff @(posedge i_data_clk) begin
    plane_r <= i_rd_req.plane;
    for (int i = 0; i < REGION; i++) begin
      byte_sel_r[i] <= 5'(clamp_pos(x_pos + pos_t'(i), i_width2));
    end
    for (int j = 0; j < BLK; j++) begin
      line_bank_r[j] <= 3'(clamp_pos(y_pos + pos_t'(j), i_height2));
    end
    plane_s2_r <= plane_r;
    byte_sel_s2_r <= byte_sel_r;
    line_bank_s2_r <= line_bank_r;
  end

  // Byte select per bank, then bank select per line
  logic [NUM_BANKS-1:0][REGION-1:0][LUMA_W-1:0] bank_bytes;
  fst_swin_data_t data_r;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_bytes
    logic [2*WORD_W-1:0] pair;

    assign pair = {i_ram_rdata[plane_s2_r][b][ODD], i_ram_rdata[plane_s2_r][b][EVEN]};

    for (genvar i = 0; i < REGION; i++) begin : g_byte
      assign bank_bytes[b][i] = pair[LUMA_W*byte_sel_s2_r[i]+:LUMA_W];
    end
  end

  always_ff @(posedge i_data_clk) begin
    for (int j = 0; j < BLK; j++) begin
      data_r[j] <= bank_bytes[line_bank_s2_r[j]];
    end
  end

  assign o_rd_data = data_r;

`ifndef SYNTHESIS
  a_result_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> ##SWIN_RD_LAT o_rd_valid);
  a_result_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> $past(
      i_rd_valid, SWIN_RD_LAT
  ));
  a_even_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> 32'(even_half) < PAIRS_PER_LINE && 32'(odd_half) < PAIRS_PER_LINE);
`endif

endmodule
