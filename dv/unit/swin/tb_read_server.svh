// Sparse byte memory and a memory client's read server for the estimation unit testbenches
`ifndef TB_READ_SERVER_SVH
`define TB_READ_SERVER_SVH

class tb_mem;
  logic [7:0] bytes[int unsigned];

  function void write_byte(int unsigned addr, logic [7:0] data);
    bytes[addr] = data;
  endfunction

  function logic [7:0] read_byte(int unsigned addr);
    if (bytes.exists(addr)) return bytes[addr];
    return 8'($urandom());
  endfunction

  function logic [31:0] read_word(int unsigned addr);
    logic [31:0] word;
    for (int k = 0; k < 4; k++) word[8*k+:8] = read_byte(addr + k);
    return word;
  endfunction

  function void clear();
    bytes.delete();
  endfunction
endclass

// One ID of the AXI master as a client sees it: a capped request port and two 32-byte
// beats per read after a fixed latency, in order. Lines in err_line answer SLVERR on the
// beats set in their mask.
class tb_read_server;
  typedef struct {
    logic [31:0] addr;
    longint unsigned due;
  } read_t;

  string name;
  tb_mem mem;
  logic [2:0] id;
  int unsigned latency = 160;
  int unsigned cap = 8;
  int unsigned stall_pct = 0;
  int unsigned gap_pct = 0;
  logic [1:0] err_line[logic [31:0]];

  // Legal address ranges, [lo, hi)
  logic [31:0] legal_lo[$];
  logic [31:0] legal_hi[$];

  read_t pend[$];
  int unsigned beat;
  int unsigned outstanding;
  int unsigned max_outstanding;
  longint unsigned accepted;
  longint unsigned returned;
  longint unsigned err_beats;
  int unsigned read_count[logic [31:0]];
  int errors;

  function new(string name, tb_mem mem, logic [2:0] id, int unsigned cap);
    this.name = name;
    this.mem = mem;
    this.id = id;
    this.cap = cap;
  endfunction

  function void note(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %s: %s", name, msg);
  endfunction

  // Reads in flight are dropped at reset, like the interconnect
  function void reset();
    pend.delete();
    beat = 0;
    outstanding = 0;
  endfunction

  function void clear_counts();
    read_count.delete();
    accepted = 0;
    returned = 0;
    err_beats = 0;
    max_outstanding = 0;
  endfunction

  function void add_legal(logic [31:0] lo, logic [31:0] hi);
    legal_lo.push_back(lo);
    legal_hi.push_back(hi);
  endfunction

  // Ready for the next cycle, once this cycle's request has been counted
  function bit next_ready();
    return outstanding < cap && $urandom_range(99) >= stall_pct;
  endfunction

  function void accept(fst_pkg::fst_rd_req_t req, longint unsigned now);
    read_t rd;
    bit legal = 1'b0;
    if (req.id != id) note($sformatf("read %h with ID %0d", req.addr, req.id));
    if (req.addr[5:0] != 0) note($sformatf("unaligned read %h", req.addr));
    foreach (legal_lo[k]) if (req.addr >= legal_lo[k] && req.addr < legal_hi[k]) legal = 1'b1;
    if (!legal) note($sformatf("read %h outside the buffers", req.addr));
    rd.addr = req.addr;
    rd.due = now + latency;
    pend.push_back(rd);
    outstanding++;
    accepted++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (outstanding > cap) note($sformatf("%0d reads outstanding", outstanding));
    if (read_count.exists(req.addr)) read_count[req.addr]++;
    else read_count[req.addr] = 1;
  endfunction

  // Next response beat, if one is due and not held back
  function bit respond(longint unsigned now, output fst_pkg::fst_rd_resp_t resp);
    logic [31:0] base;
    resp = '0;
    if (pend.size() == 0 || pend[0].due > now) return 1'b0;
    if ($urandom_range(99) < gap_pct) return 1'b0;
    base = pend[0].addr + 32'(32 * beat);
    resp.id = id;
    resp.last = beat == 1;
    resp.err = err_line.exists(pend[0].addr) && err_line[pend[0].addr][beat];
    for (int k = 0; k < 32; k++) resp.data[8*k+:8] = mem.read_byte(base + 32'(k));
    if (resp.err) begin
      resp.data = {8{32'hdead_beef}};
      err_beats++;
    end
    if (beat == 1) begin
      void'(pend.pop_front());
      outstanding--;
      returned++;
      beat = 0;
    end else begin
      beat = 1;
    end
    return 1'b1;
  endfunction

  function bit idle();
    return pend.size() == 0;
  endfunction
endclass

`endif
