// Memory traffic handed to the reference model
class fst_model_link extends fst_mem_observer;
  bit enabled = 1'b1;
  int unsigned writes_checked;
  int unsigned writes_unknown;
  int unsigned write_mismatches;

  // Field and pair-record writes are an error unless the model checks them. Turning this off
  // (+FIELD_UNKNOWN_OK) still mirrors the written fields, so output frames plan from them.
  bit field_strict = 1'b1;
  int unsigned field_writes_checked;
  int unsigned field_writes_unknown;
  int unsigned pair_records;
  int unsigned pair_records_bad;
  int unsigned open_writes;
  int unsigned pending_unknown[int unsigned];
  logic [AXI_ADDR_W-1:0] ws_base;

  function new();
    if ($test$plusargs("FIELD_UNKNOWN_OK")) field_strict = 1'b0;
  endfunction

  function bit is_field_write(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] offset;
    if (addr < ws_base || addr >= ws_base + NUM_SLOTS * WS_SLOT_SIZE) return 1'b0;
    offset = (addr - ws_base) % WS_SLOT_SIZE;
    return offset >= WS_FWD_OFS;
  endfunction

  function void on_write(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16], logic [1:0] resp);
    int unsigned expect16[16];
    int result;
    bit field;
    if (!enabled) return;
    field  = is_field_write(addr);
    result = fst_model_check_write(addr, line16, expect16);
    case (result)
      FST_OK: begin
        writes_checked++;
        if (field) field_writes_checked++;
      end
      FST_UNKNOWN: begin
        writes_unknown++;
        // A bad pair's records are open, so the verdict waits for its pair record
        if (field) begin
          field_writes_unknown++;
          if (field_strict && (addr - ws_base) % WS_SLOT_SIZE == WS_PREC_OFS)
            tb_error($sformatf(
                     "pair record %08h not checked by the model: %s", addr, fst_model_last_error()
                     ));
          else if (field_strict) pending_unknown[index_slot(addr)]++;
        end
      end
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
    if (field) field_written(addr, line16, resp, result, expect16);
  endfunction

  // The memory keeps what was written, so the model's image does too
  function void field_written(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16],
                              logic [1:0] resp, int result, int unsigned expect16[16]);
    logic [AXI_ADDR_W-1:0] slot_base = addr - (addr - ws_base) % WS_SLOT_SIZE;
    int unsigned flags;
    int index;
    if (resp == RESP_OKAY) fst_model_mem_write_line(addr, line16);
    if (addr - slot_base != WS_PREC_OFS) return;

    // Pair record: the pair that ends with the newest frame in this slot
    index = -1;
    for (int i = fst_model_frame_count() - 1; i >= 0; i--)
    if (fst_model_frame_slot(i) == int'(index_slot(slot_base))) begin
      index = i;
      break;
    end
    if (index < 0) begin
      tb_error($sformatf("pair record at %08h in a slot that holds no frame", addr));
      return;
    end
    // Flags from the model where it checks the record, else as written
    flags = (result == FST_UNKNOWN) ? line16[0] : expect16[0];
    flags &= 32'h3;
    if (resp != RESP_OKAY) flags |= 32'h3;
    pair_records++;
    if (flags[0]) pair_records_bad++;
    if (pending_unknown.exists(index_slot(slot_base))) begin
      if (flags[0]) open_writes += pending_unknown[index_slot(slot_base)];
      else
        tb_error($sformatf(
                 "%0d field writes of the good pair ending with frame %0d not checked by the model",
                 pending_unknown[index_slot(
                     slot_base
                 )],
                 index
                 ));
      pending_unknown.delete(index_slot(slot_base));
    end
    tb_debug($sformatf("pair record of frame %0d at %08h, flags %0d", index, addr, flags));
    fst_model_pair_field(index, slot_base, flags);
  endfunction

  function int unsigned index_slot(logic [AXI_ADDR_W-1:0] addr);
    return (addr - ws_base) / WS_SLOT_SIZE;
  endfunction

  // Field writes still waiting for their pair record at the end of a stream
  function int unsigned unresolved();
    int unsigned count = 0;
    foreach (pending_unknown[slot]) count += pending_unknown[slot];
    return count;
  endfunction

  function void on_read_error(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, bit persistent);
    if (enabled) fst_model_read_error(int'(id), addr, int'(persistent), -1);
  endfunction

  function void on_preload(logic [AXI_ADDR_W-1:0] addr, int unsigned line16[16]);
    fst_model_mem_write_line(addr, line16);
  endfunction
endclass
