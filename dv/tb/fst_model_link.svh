// Memory traffic handed to the reference model
class fst_model_link extends fst_mem_observer;
  bit enabled = 1'b1;
  int unsigned writes_checked;
  int unsigned writes_unknown;
  int unsigned write_mismatches;

  function void on_write(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16], logic [1:0] resp);
    int unsigned expect16[16];
    int result;
    if (!enabled) return;
    result = fst_model_check_write(addr, line16, expect16);
    case (result)
      FST_OK: writes_checked++;
      FST_UNKNOWN: writes_unknown++;
      default: begin
        write_mismatches++;
        tb_error($sformatf(
                 "workspace write %08h differs from the model: %s", addr, fst_model_last_error()));
        for (int k = 0; k < 16; k++)
        if (line16[k] != expect16[k])
          tb_info($sformatf("  word %0d: %08h, expected %08h", k, line16[k], expect16[k]));
      end
    endcase
    if (resp != RESP_OKAY) fst_model_write_error(addr);
  endfunction

  function void on_read_error(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, bit persistent);
    if (enabled) fst_model_read_error(int'(id), addr, int'(persistent), -1);
  endfunction

  function void on_preload(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16]);
    fst_model_mem_write_line(addr, line16);
  endfunction
endclass
