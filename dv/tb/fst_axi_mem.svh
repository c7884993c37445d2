// Hooks for whoever watches the memory traffic
virtual class fst_mem_observer;
  pure virtual function void on_write(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16],
                                      logic [1:0] resp);
  pure virtual function void on_read_error(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr,
                                           bit persistent);
  pure virtual function void on_preload(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16]);
endclass

// AXI4 memory slave: sparse 32-byte beats, fixed read latency, stalls and error injection
class fst_axi_mem;
  typedef struct {
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
    logic [1:0] resp;
    bit one_time;
    bit on_read;
    bit on_write;
    int id;
    int unsigned hits;
  } region_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] base;
    int unsigned stride;
    int unsigned width;
    int unsigned height;
  } buffer_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    longint unsigned due;
    logic [1:0] resp;
    bit persistent;
    int unsigned beat;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } bresp_t;

  virtual fst_axi_if vif;
  fst_mem_observer observer;
  logic [AXI_DATA_W-1:0] mem[int unsigned];

  // Knobs
  int unsigned latency = 160;
  int unsigned write_latency = 24;
  int unsigned ar_stall_pct = 0;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned r_gap_pct = 0;
  bit interleave = 1'b1;

  // Error injection
  region_t regions[$];
  bit decerr_outside = 1'b0;
  buffer_t buffers[$];
  logic [AXI_ADDR_W-1:0] ws_lo;
  logic [AXI_ADDR_W-1:0] ws_hi;

  // State
  read_t reads[1<<AXI_ID_W][$];
  int current_id = -1;
  logic [AXI_ADDR_W-1:0] aw_queue[$];
  logic [AXI_ID_W-1:0] awid_queue[$];
  logic [AXI_DATA_W-1:0] w_queue[$];
  bresp_t b_queue[$];
  int unsigned reads_out;
  int unsigned writes_out;
  longint unsigned cycle;

  // Statistics
  longint unsigned reads_accepted[1<<AXI_ID_W];
  longint unsigned writes_accepted;
  longint unsigned read_errors;
  longint unsigned write_errors;
  longint unsigned outside_reads;
  int unsigned max_reads_out;
  logic [AXI_ADDR_W-1:0] field_reads[$];
  longint unsigned first_read_cycle[1<<AXI_ID_W];
  longint unsigned last_read_cycle[1<<AXI_ID_W];

  // First injected error, as the block should capture it
  bit error_seen;
  logic [AXI_ADDR_W-1:0] error_addr;
  int error_id;
  bit error_write;

  function new(virtual fst_axi_if vif);
    this.vif = vif;
  endfunction

  function void clear_state();
    foreach (reads[i]) reads[i].delete();
    current_id = -1;
    aw_queue.delete();
    awid_queue.delete();
    w_queue.delete();
    b_queue.delete();
    reads_out  = 0;
    writes_out = 0;
  endfunction

  function void clear_stats();
    foreach (reads_accepted[i]) reads_accepted[i] = 0;
    writes_accepted = 0;
    read_errors = 0;
    write_errors = 0;
    outside_reads = 0;
    max_reads_out = 0;
    foreach (first_read_cycle[i]) first_read_cycle[i] = 0;
    foreach (last_read_cycle[i]) last_read_cycle[i] = 0;
    error_seen = 1'b0;
  endfunction

  function void note_error(logic [AXI_ADDR_W-1:0] addr, int id, bit write);
    if (error_seen) return;
    error_seen  = 1'b1;
    error_addr  = addr;
    error_id    = write ? 0 : id;
    error_write = write;
  endfunction

  function void idle();
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
  endfunction

  // Backdoor access
  function void write_word(logic [AXI_ADDR_W-1:0] addr, logic [31:0] value);
    int unsigned key = addr >> 5;
    logic [AXI_DATA_W-1:0] beat = mem.exists(key) ? mem[key] : '0;
    beat[addr[4:2]*32+:32] = value;
    mem[key] = beat;
  endfunction

  function logic [7:0] read_byte(logic [AXI_ADDR_W-1:0] addr);
    int unsigned key = addr >> 5;
    if (!mem.exists(key)) return 8'h00;
    return mem[key][addr[4:0]*8+:8];
  endfunction

  function logic [31:0] read_word(logic [AXI_ADDR_W-1:0] addr);
    int unsigned key = addr >> 5;
    if (!mem.exists(key)) return '0;
    return mem[key][addr[4:2]*32+:32];
  endfunction

  function void read_bytes(logic [AXI_ADDR_W-1:0] addr, int unsigned count,
                           ref byte unsigned data[]);
    data = new[count];
    foreach (data[i]) data[i] = read_byte(addr + i);
  endfunction

  // Pixels are R << 20 | G << 10 | B, row-major
  function void preload_frame(logic [AXI_ADDR_W-1:0] base, int unsigned stride, int unsigned width,
                              int unsigned height, ref int unsigned pixels[]);
    for (int unsigned y = 0; y < height; y++) begin
      for (int unsigned x = 0; x < width; x += 8) begin
        logic [AXI_DATA_W-1:0] beat;
        for (int unsigned k = 0; k < 8; k++) begin
          // Top two bits carry junk that the block must ignore
          beat[k*32+:32] = {2'($urandom), pixels[y*width+x+k][29:0]};
        end
        mem[(base+y*stride+x*4)>>5] = beat;
      end
    end
    if (observer != null) begin
      for (int unsigned y = 0; y < height; y++) begin
        for (int unsigned x = 0; x < width; x += 16) begin
          int unsigned line16[16];
          logic [AXI_ADDR_W-1:0] addr = base + y * stride + x * 4;
          for (int k = 0; k < 16; k++) line16[k] = read_word(addr + 4 * k);
          observer.on_preload(addr, line16);
        end
      end
    end
  endfunction

  // Frame rows written on the C side, copied from the model's memory image
  function void preload_from_model(logic [AXI_ADDR_W-1:0] base, int unsigned stride,
                                   int unsigned width, int unsigned height);
    for (int unsigned y = 0; y < height; y++)
    for (int unsigned x = 0; x < width; x++)
    write_word(base + y * stride + x * 4, fst_model_mem_read_word(base + y * stride + x * 4));
  endfunction

  // Error regions and registered buffers
  // A region with id -1 fails reads of every ID, otherwise reads of that ID only
  function void add_error(logic [AXI_ADDR_W-1:0] lo, logic [AXI_ADDR_W-1:0] hi, logic [1:0] resp,
                          bit one_time, bit on_read = 1, bit on_write = 0, int id = -1);
    region_t r;
    r.lo = lo;
    r.hi = hi;
    r.resp = resp;
    r.one_time = one_time;
    r.on_read = on_read;
    r.on_write = on_write;
    r.id = id;
    r.hits = 0;
    regions.push_back(r);
  endfunction

  function void register_buffer(logic [AXI_ADDR_W-1:0] base, int unsigned stride,
                                int unsigned width, int unsigned height);
    buffer_t b;
    b.base   = base;
    b.stride = stride;
    b.width  = width;
    b.height = height;
    buffers.push_back(b);
  endfunction

  function void set_workspace(logic [AXI_ADDR_W-1:0] base);
    ws_lo = base;
    ws_hi = base + NUM_SLOTS * WS_SLOT_SIZE;
  endfunction

  // With a frame size set, only the workspace areas that a frame of that size fills are inside
  int unsigned ws_frame_width  = 0;
  int unsigned ws_frame_height = 0;

  function bit inside_workspace(logic [AXI_ADDR_W-1:0] addr);
    int unsigned offset = (addr - ws_lo) % WS_SLOT_SIZE;
    int unsigned rows = (ws_frame_height + 15) / 16;
    int unsigned luma_pitch = (ws_frame_width / 2 + 63) / 64 * 64;
    int unsigned stat_pitch = (2 * (ws_frame_width / 16) + 63) / 64 * 64;
    int unsigned field_pitch = (4 * (ws_frame_width / 16) + 63) / 64 * 64;
    if (ws_frame_width == 0) return 1'b1;
    if (offset < WS_LUMA_OFS + luma_pitch * (ws_frame_height / 2)) return 1'b1;
    if (offset >= WS_BSTAT_OFS && offset < WS_BSTAT_OFS + stat_pitch * rows) return 1'b1;
    if (offset >= WS_SMAP_OFS && offset < WS_SMAP_OFS + 64 * rows) return 1'b1;
    if (offset >= WS_FREC_OFS && offset < WS_FREC_OFS + 128) return 1'b1;
    if (offset >= WS_FWD_OFS && offset < WS_FWD_OFS + field_pitch * rows) return 1'b1;
    if (offset >= WS_BWD_OFS && offset < WS_BWD_OFS + field_pitch * rows) return 1'b1;
    return offset >= WS_PREC_OFS && offset < WS_PREC_OFS + 64;
  endfunction

  function bit inside_buffers(logic [AXI_ADDR_W-1:0] addr);
    if (addr >= ws_lo && addr + LINE_BYTES <= ws_hi) return inside_workspace(addr);
    foreach (buffers[i]) begin
      longint offset = longint'(addr) - longint'(buffers[i].base);
      if (offset >= 0) begin
        longint row = offset / buffers[i].stride;
        longint column = offset % buffers[i].stride;
        if (row < buffers[i].height && column + LINE_BYTES <= buffers[i].width * 4) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function logic [1:0] lookup_error(logic [AXI_ADDR_W-1:0] addr, bit write, output bit persistent,
                                    input int id = -1);
    persistent = 1'b1;
    foreach (regions[i]) begin
      if (!write && regions[i].id >= 0 && regions[i].id != id) continue;
      if (addr >= regions[i].lo && addr < regions[i].hi && (write ? regions[i].on_write : regions[i].on_read)) begin
        if (regions[i].one_time && regions[i].hits != 0) continue;
        regions[i].hits++;
        persistent = !regions[i].one_time;
        note_error(addr, id, write);
        return regions[i].resp;
      end
    end
    if (!write && decerr_outside && !inside_buffers(addr)) begin
      outside_reads++;
      tb_info($sformatf("mem: read %08h outside every buffer, DECERR", addr));
      return RESP_DECERR;
    end
    return RESP_OKAY;
  endfunction

  function bit stall(int unsigned pct);
    return pct != 0 && $urandom_range(99) < pct;
  endfunction

  // Clocked behaviour
  task run();
    idle();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        clear_state();
        idle();
        continue;
      end
      cycle++;
      sample ();
      retire_writes();
      drive();
    end
  endtask

  function void sample ();
    if (vif.arvalid && vif.arready) begin
      read_t r;
      r.addr = vif.araddr;
      r.due  = cycle + latency - 1;
      r.resp = lookup_error(vif.araddr, 1'b0, r.persistent, int'(vif.arid));
      r.beat = 0;
      if (r.resp != RESP_OKAY) read_errors++;
      if (vif.arid == 7 && field_reads.size() < 100000) field_reads.push_back(vif.araddr);
      if (first_read_cycle[vif.arid] == 0) first_read_cycle[vif.arid] = cycle;
      last_read_cycle[vif.arid] = cycle;
      reads[vif.arid].push_back(r);
      reads_accepted[vif.arid]++;
      reads_out++;
    end
    if (vif.rvalid && vif.rready) begin
      if (vif.rresp != RESP_OKAY && observer != null)
        observer.on_read_error(vif.rid, reads[vif.rid][0].addr + 32 * reads[vif.rid][0].beat,
                               reads[vif.rid][0].persistent);
      reads[vif.rid][0].beat++;
      if (vif.rlast) begin
        void'(reads[vif.rid].pop_front());
        reads_out--;
        current_id = -1;
      end else begin
        current_id = vif.rid;
      end
    end
    if (reads_out > MAX_READS) tb_error($sformatf("mem: %0d reads outstanding", reads_out));
    if (reads_out > max_reads_out) max_reads_out = reads_out;

    if (vif.awvalid && vif.awready) begin
      aw_queue.push_back(vif.awaddr);
      awid_queue.push_back(vif.awid);
      writes_out++;
      writes_accepted++;
    end
    if (vif.wvalid && vif.wready) begin
      logic [AXI_DATA_W-1:0] data = vif.wdata;
      // Strobes are checked by the interface, so only full beats are stored
      w_queue.push_back(data);
    end
    if (vif.bvalid && vif.bready) begin
      void'(b_queue.pop_front());
      writes_out--;
    end
    if (writes_out > MAX_WRITES) tb_error($sformatf("mem: %0d writes outstanding", writes_out));
  endfunction

  function void retire_writes();
    while (aw_queue.size() != 0 && w_queue.size() >= 2) begin
      logic [AXI_ADDR_W-1:0] addr = aw_queue.pop_front();
      logic [AXI_DATA_W-1:0] low = w_queue.pop_front();
      logic [AXI_DATA_W-1:0] high = w_queue.pop_front();
      bit persistent;
      bresp_t b;
      b.id   = awid_queue.pop_front();
      b.resp = lookup_error(addr, 1'b1, persistent);
      b.due  = cycle + write_latency;
      if (b.resp == RESP_OKAY) begin
        mem[addr>>5] = low;
        mem[(addr>>5)+1] = high;
      end else begin
        write_errors++;
      end
      if (observer != null) begin
        int unsigned line16[16];
        for (int k = 0; k < 8; k++) begin
          line16[k]   = low[k*32+:32];
          line16[k+8] = high[k*32+:32];
        end
        observer.on_write(addr, line16, b.resp);
      end
      b_queue.push_back(b);
    end
  endfunction

  function void drive();
    int candidates[$];
    int id;

    vif.arready <= !stall(ar_stall_pct);
    vif.awready <= !stall(aw_stall_pct);
    vif.wready  <= !stall(w_stall_pct);

    // Read data: hold an unaccepted beat, else pick a due ID
    if (!(vif.rvalid && !vif.rready)) begin
      if (!interleave && current_id >= 0) begin
        candidates.push_back(current_id);
      end else begin
        for (int i = 0; i < (1 << AXI_ID_W); i++)
        if (reads[i].size() != 0 && reads[i][0].due <= cycle) candidates.push_back(i);
      end
      if (candidates.size() != 0 && !stall(r_gap_pct)) begin
        read_t r;
        logic [AXI_DATA_W-1:0] data;
        id = candidates[$urandom_range(candidates.size()-1)];
        r  = reads[id][0];
        if (r.resp == RESP_OKAY) begin
          int unsigned key = (r.addr >> 5) + r.beat;
          data = mem.exists(key) ? mem[key] : '0;
        end else begin
          for (int k = 0; k < AXI_DATA_W / 32; k++) data[k*32+:32] = $urandom;
        end
        vif.rvalid <= 1'b1;
        vif.rid    <= AXI_ID_W'(id);
        vif.rdata  <= data;
        vif.rresp  <= r.resp;
        vif.rlast  <= r.beat == 1;
      end else begin
        vif.rvalid <= 1'b0;
      end
    end

    // Write responses in completion order
    if (!(vif.bvalid && !vif.bready)) begin
      if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        vif.bvalid <= 1'b1;
        vif.bid    <= b_queue[0].id;
        vif.bresp  <= b_queue[0].resp;
      end else begin
        vif.bvalid <= 1'b0;
      end
    end
  endfunction
endclass
