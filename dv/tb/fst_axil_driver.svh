// AXI4-Lite master with independent AW and W timing
class fst_axil_driver;
  virtual fst_axil_if vif;
  int unsigned max_delay = 3;
  int unsigned ready_stall_pct = 25;
  int unsigned timeout = 2000;
  // Set around a reset so that no stale thread drives the port
  bit blocked = 1'b0;
  semaphore write_lock;
  semaphore read_lock;

  function new(virtual fst_axil_if vif);
    this.vif   = vif;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endfunction

  function bit ready_now();
    return $urandom_range(99) >= ready_stall_pct;
  endfunction

  // Returns 0 when the handshake timed out or a reset cut it short
  task automatic present_aw(logic [CSR_ADDR_W-1:0] addr, output bit ok);
    int unsigned wait_cycles = 0;
    repeat ($urandom_range(max_delay)) @(posedge vif.clk);
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.awprot  <= 3'($urandom);
    ok = 1'b1;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n || ++wait_cycles > timeout) begin
        ok = 1'b0;
        break;
      end
    end while (!vif.awready);
    vif.awvalid <= 1'b0;
  endtask

  task automatic present_w(logic [31:0] data, logic [3:0] strb, output bit ok);
    int unsigned wait_cycles = 0;
    repeat ($urandom_range(max_delay)) @(posedge vif.clk);
    vif.wvalid <= 1'b1;
    vif.wdata  <= data;
    vif.wstrb  <= strb;
    ok = 1'b1;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n || ++wait_cycles > timeout) begin
        ok = 1'b0;
        break;
      end
    end while (!vif.wready);
    vif.wvalid <= 1'b0;
  endtask

  task automatic write(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    bit aw_ok, w_ok;
    int unsigned wait_cycles = 0;
    resp = 2'bxx;
    if (blocked) return;
    write_lock.get();
    if (blocked) begin
      write_lock.put();
      return;
    end
    fork
      present_aw(addr, aw_ok);
      present_w(data, strb, w_ok);
    join
    resp = 2'bxx;
    if (aw_ok && w_ok) begin
      forever begin
        vif.bready <= ready_now();
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.bvalid && vif.bready) begin
          resp = vif.bresp;
          break;
        end
        if (++wait_cycles > timeout) break;
      end
      vif.bready <= 1'b0;
    end
    if ($isunknown(resp) && vif.rst_n) tb_error($sformatf("axil write %03h: no response", addr));
    tb_debug($sformatf("axil write %03h = %08h resp %0d", addr, data, resp));
    write_lock.put();
  endtask

  task automatic read(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int unsigned wait_cycles = 0;
    bit ok = 1'b1;
    data = 'x;
    resp = 2'bxx;
    if (blocked) return;
    read_lock.get();
    if (blocked) begin
      read_lock.put();
      return;
    end
    repeat ($urandom_range(max_delay)) @(posedge vif.clk);
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'($urandom);
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n || ++wait_cycles > timeout) begin
        ok = 1'b0;
        break;
      end
    end while (!vif.arready);
    vif.arvalid <= 1'b0;
    data = 'x;
    resp = 2'bxx;
    wait_cycles = 0;
    if (ok) begin
      forever begin
        vif.rready <= ready_now();
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
        if (++wait_cycles > timeout) break;
      end
      vif.rready <= 1'b0;
    end
    if ($isunknown(resp) && vif.rst_n) tb_error($sformatf("axil read %03h: no response", addr));
    tb_debug($sformatf("axil read  %03h = %08h resp %0d", addr, data, resp));
    read_lock.put();
  endtask

  // Checking wrappers
  task automatic write_expect(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data,
                              logic [1:0] exp_resp = RESP_OKAY, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    write(addr, data, resp, strb);
    if (resp !== exp_resp)
      tb_error($sformatf(
               "axil write %03h = %08h: resp %0d, expected %0d", addr, data, resp, exp_resp));
  endtask

  task automatic read_expect(logic [CSR_ADDR_W-1:0] addr, logic [31:0] exp_data,
                             logic [31:0] mask = '1, logic [1:0] exp_resp = RESP_OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    if (resp !== exp_resp)
      tb_error($sformatf("axil read %03h: resp %0d, expected %0d", addr, resp, exp_resp));
    else if ((data & mask) !== (exp_data & mask))
      tb_error($sformatf(
               "axil read %03h: %08h, expected %08h (mask %08h)", addr, data, exp_data, mask));
  endtask

  task automatic read_value(logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== RESP_OKAY) tb_error($sformatf("axil read %03h: resp %0d", addr, resp));
  endtask
endclass
