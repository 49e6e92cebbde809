// Acceptance-order scoreboard

typedef enum {
  ENTRY_READ,
  ENTRY_WRITE,
  ENTRY_BAD_READ,
  ENTRY_BAD_WRITE,
  ENTRY_MARKER,
  ENTRY_DEBUG
} tb_entry_kind_e;

class tb_entry;

  tb_entry_kind_e kind;
  int order;
  bit [7:0] id;
  bit [47:0] addr;
  bit [15:0] hint;
  bit [7:0] len;
  bit [511:0] wdata;
  bit [63:0] strb;
  int offset;
  bit [31:0] value;
  bit [511:0] expected_data;
  int expected_resp;
  int beats;
  bit done;
  longint accept_cycle;
  longint done_cycle;
  bit [1:0] resp;
  bit [511:0] rdata;

endclass

class tb_expected_writeback;

  longint line_addr;
  bit [511:0] data;
  int sequence_number;
  int order;
  tb_mem_write write;

endclass

class tb_scoreboard;

  virtual tb_axi_if up;
  virtual tb_apb_if apb;
  virtual tb_slice_if slice;
  tb_mem_model near_mem;
  tb_mem_model far_mem;

  // Acceptance order
  tb_entry entries[$];
  int fed;
  int read_ids[256][$];
  int write_ids[256][$];
  int open_requests;
  int open_reads;
  int peak_open_reads;
  int w_beats_owed;
  int bad_write_owner;
  bit touched_sets[int];

  // Decision events and write-backs
  bit [TRACE_W-1:0] dut_traces[$];
  bit [EVENT_W-1:0] model_events[$];
  int model_event_orders[$];
  tb_expected_writeback expected_by_line[longint][$];
  tb_expected_writeback writebacks[$];
  tb_mem_write unmatched_writes[$];
  int writeback_count;
  longint trace_count;
  bit [TRACE_W-1:0] trace_log[$];
  bit keep_traces;

  // Maintenance walk as seen at the ports
  bit [47:0] maint_lo;
  bit [47:0] maint_hi;
  bit walk_active;
  bit walk_flush;
  bit [47:0] walk_lo;
  bit [47:0] walk_hi;
  int walk_next_set;
  bit walk_last_seen;
  int walk_end_writebacks;

  // Results
  longint passed;
  longint failed;
  int messages;
  longint cycle;
  longint r_count;
  longint b_count;
  longint progress_cycle;
  longint slice_progress_cycle;

  function new(virtual tb_axi_if up, virtual tb_apb_if apb, virtual tb_slice_if slice,
               tb_mem_model near_mem, tb_mem_model far_mem);
    this.up = up;
    this.apb = apb;
    this.slice = slice;
    this.near_mem = near_mem;
    this.far_mem = far_mem;
  endfunction

  function void check(bit condition, string text);
    if (condition) begin
      passed++;
      return;
    end
    failed++;
    messages++;
    if (messages <= 60) $display("[%0d] FAIL %s", cycle, text);
    else if (messages == 61) $display("[%0d] further failures are counted only", cycle);
  endfunction

  function void fail(string text);
    check(1'b0, text);
  endfunction

  // Forget everything in flight, as the slice does at reset
  virtual function void reset();
    entries.delete();
    fed = 0;
    foreach (read_ids[i]) read_ids[i].delete();
    foreach (write_ids[i]) write_ids[i].delete();
    open_requests = 0;
    open_reads = 0;
    peak_open_reads = 0;
    w_beats_owed = 0;
    dut_traces.delete();
    model_events.delete();
    model_event_orders.delete();
    expected_by_line.delete();
    writebacks.delete();
    unmatched_writes.delete();
    writeback_count = 0;
    maint_lo = '0;
    maint_hi = '0;
    walk_active = 1'b0;
    walk_last_seen = 1'b0;
    plc_ref_reset();
  endfunction

  // Address fields
  function int set_of(bit [47:0] addr);
    return int'(longint'(addr) >> (9 + LINE_W)) & (SETS - 1);
  endfunction

  function int line_of(bit [47:0] addr);
    return int'(longint'(addr) >> 6) & (SB_LINES - 1);
  endfunction

  function string trace_text(bit [TRACE_W-1:0] bits);
    trace_t t;
    string  text;
    t = trace_t'(bits);
    text = $sformatf(
        "order %0d kind %0d set %0d tag %h start %0d evict %b",
        t.order,
        t.kind,
        t.set,
        t.tag,
        t.start,
        t.evict_mask
    );
    for (int i = 0; i < TAGS; i++)
    if (t.evict_mask[i]) text = {text, $sformatf(" [%h@%0d]", t.evict_tag[i], t.evict_start[i])};
    return {text, $sformatf(" reloc %0d", t.reloc_start)};
  endfunction

  // Feeding the reference model
  function void collect(int order);
    bit [EVENT_W-1:0] event_bits;
    longint line_addr;
    bit [511:0] data;
    tb_expected_writeback record;

    while (plc_ref_event_pop(
        event_bits
    ) != 0) begin
      model_events.push_back(event_bits);
      model_event_orders.push_back(order);
    end
    while (plc_ref_writeback_pop(
        line_addr, data
    ) != 0) begin
      record = new();
      record.line_addr = line_addr;
      record.data = data;
      record.sequence_number = writeback_count++;
      record.order = order;
      writebacks.push_back(record);
      expected_by_line[line_addr].push_back(record);
    end
    match_writes();
    compare_traces();
  endfunction

  virtual function void feed_entry(tb_entry entry);
    case (entry.kind)
      ENTRY_READ:
      entry.expected_resp =
          plc_ref_read(longint'(entry.addr), int'(entry.hint), entry.expected_data);
      ENTRY_WRITE:
      entry.expected_resp =
          plc_ref_write(longint'(entry.addr), int'(entry.hint), entry.wdata, entry.strb);
      ENTRY_MARKER: plc_ref_marker(entry.offset, int'(entry.value));
      default: ;
    endcase
    collect(entry.order);
  endfunction

  function void feed_to(int order);
    while (fed <= order && fed < entries.size()) begin
      feed_entry(entries[fed]);
      fed++;
    end
  endfunction

  function void feed_all();
    feed_to(entries.size() - 1);
  endfunction

  // Trace against model events
  function void compare_traces();
    bit [TRACE_W-1:0] dut;
    bit [EVENT_W-1:0] expected;
    int expected_order;
    trace_t t;

    while (dut_traces.size() != 0 && model_events.size() != 0) begin
      dut = dut_traces.pop_front();
      expected = model_events.pop_front();
      expected_order = model_event_orders.pop_front();
      t = trace_t'(dut);
      check(dut[EVENT_W-1:0] == expected && int'(t.order) == expected_order, $sformatf(
            "trace mismatch\n    slice %s\n    model %s",
            trace_text(
                dut
            ),
            trace_text(
                {32'(expected_order), expected}
            )
            ));
    end
  endfunction

  virtual function void on_trace(bit [TRACE_W-1:0] bits);
    trace_t t;
    t = trace_t'(bits);
    trace_count++;
    dut_traces.push_back(bits);
    if (keep_traces) trace_log.push_back(bits);
    if (t.kind == TRACE_MAINT) begin
      if (int'(t.order) < fed) begin
        fail($sformatf(
             "maintenance step with order %0d traced after entry %0d was answered", t.order, fed - 1
             ));
      end else if (int'(t.order) > entries.size()) begin
        fail(
            $sformatf(
            "maintenance step with order %0d ahead of %0d accepted entries", t.order, entries.size()
            ));
      end else begin
        feed_to(int'(t.order) - 1);
      end
      if (!walk_active) begin
        fail($sformatf("maintenance step for set %0d without a command", t.set));
      end else begin
        check(int'(t.set) == walk_next_set, $sformatf(
              "maintenance step for set %0d, expected set %0d", t.set, walk_next_set));
        walk_next_set = int'(t.set) + 1;
        plc_ref_maint(int'(t.set), int'(walk_flush), longint'(walk_lo), longint'(walk_hi));
        collect(int'(t.order));
        if (int'(t.set) == SETS - 1) begin
          walk_last_seen = 1'b1;
          walk_end_writebacks = writeback_count;
        end
      end
    end else if (int'(t.order) >= entries.size()) begin
      fail($sformatf("trace for entry %0d before it was accepted", t.order));
    end else begin
      feed_to(int'(t.order));
    end
    compare_traces();
  endfunction

  // Far writes against expected write-backs
  virtual function bit match_one(tb_mem_write write);
    longint line_addr;
    line_addr = (longint'(write.addr) >> 6);
    if (!expected_by_line.exists(line_addr)) return 1'b0;
    foreach (expected_by_line[line_addr][i]) begin
      if (expected_by_line[line_addr][i].data == write.data) begin
        expected_by_line[line_addr][i].write = write;
        expected_by_line[line_addr].delete(i);
        if (expected_by_line[line_addr].size() == 0) expected_by_line.delete(line_addr);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void match_writes();
    tb_mem_write rest[$];
    foreach (unmatched_writes[i])
    if (!match_one(unmatched_writes[i])) rest.push_back(unmatched_writes[i]);
    unmatched_writes = rest;
  endfunction

  function void on_far_write(tb_mem_write write);
    check(write.strb == '1, $sformatf(
          "far write to %h with partial strobes %h", write.addr, write.strb));
    if (!match_one(write)) unmatched_writes.push_back(write);
  endfunction

  // Upstream acceptance
  function tb_entry new_entry(tb_entry_kind_e kind);
    tb_entry entry;
    entry = new();
    entry.kind = kind;
    entry.order = entries.size();
    entry.accept_cycle = cycle;
    entries.push_back(entry);
    return entry;
  endfunction

  function void accept_read();
    tb_entry entry;
    bit legal;
    legal = up.arlen == 0 && up.arsize == 3'd6 && up.araddr[5:0] == 0;
    entry = new_entry(legal ? ENTRY_READ : ENTRY_BAD_READ);
    entry.id = up.arid;
    entry.addr = up.araddr;
    entry.hint = up.aruser;
    entry.len = up.arlen;
    read_ids[entry.id].push_back(entry.order);
    open_requests++;
    open_reads++;
    if (open_reads > peak_open_reads) peak_open_reads = open_reads;
    if (legal) touched_sets[set_of(entry.addr)] = 1'b1;
  endfunction

  function void accept_write(bit w_handshake);
    tb_entry entry;
    bit legal;
    legal = up.awlen == 0 && up.awsize == 3'd6 && up.awaddr[5:0] == 0;
    check(w_handshake && w_beats_owed == 0, $sformatf(
          "AW handshake (ID %0d) without the first W beat of that write", up.awid));
    entry = new_entry(legal ? ENTRY_WRITE : ENTRY_BAD_WRITE);
    entry.id = up.awid;
    entry.addr = up.awaddr;
    entry.hint = up.awuser;
    entry.len = up.awlen;
    entry.wdata = up.wdata;
    entry.strb = up.wstrb;
    entry.beats = 1;
    write_ids[entry.id].push_back(entry.order);
    open_requests++;
    if (legal) touched_sets[set_of(entry.addr)] = 1'b1;
    if (!legal && up.awlen != 0) begin
      w_beats_owed = int'(up.awlen);
      bad_write_owner = entry.order;
    end
  endfunction

  function void accept_w_beat();
    if (w_beats_owed == 0) begin
      fail("W beat accepted without a write address");
      return;
    end
    entries[bad_write_owner].beats++;
    w_beats_owed--;
  endfunction

  // Upstream responses
  virtual function void check_read(tb_entry entry, int id);
    check(up.rdata == entry.expected_data, $sformatf(
          "read %0d (ID %0d, %h) data\n    got      %h\n    expected %h",
          entry.order,
          id,
          entry.addr,
          up.rdata,
          entry.expected_data
          ));
    check(up.rresp == 2'(entry.expected_resp) && up.rlast, $sformatf(
          "read %0d (ID %0d, %h) RRESP %0d RLAST %0d, expected %0d and 1",
          entry.order,
          id,
          entry.addr,
          up.rresp,
          up.rlast,
          entry.expected_resp
          ));
  endfunction

  virtual function void check_write(tb_entry entry, int id);
    check(up.bresp == 2'(entry.expected_resp), $sformatf(
          "write %0d (ID %0d, %h) BRESP %0d, expected %0d",
          entry.order,
          id,
          entry.addr,
          up.bresp,
          entry.expected_resp
          ));
  endfunction

  // Far memory must hold the latest write-back of a line unless an error left it undefined
  virtual function bit far_line_defined(longint line_addr);
    return 1'b1;
  endfunction

  function void on_r();
    tb_entry entry;
    int id;
    id = int'(up.rid);
    r_count++;
    if (read_ids[id].size() == 0) begin
      fail($sformatf("R with ID %0d and no read outstanding", id));
      return;
    end
    entry = entries[read_ids[id][0]];
    if (entry.kind == ENTRY_READ) begin
      feed_to(entry.order);
      check_read(entry, id);
      entry.beats = 1;
    end else begin
      entry.beats++;
      check(
          up.rresp == RESP_SLVERR && up.rdata == '0 &&
                up.rlast == (entry.beats == int'(entry.len) + 1),
          $sformatf(
          "illegal read %0d (ID %0d, %h len %0d) beat %0d: RRESP %0d RLAST %0d data %s",
          entry.order,
          id,
          entry.addr,
          entry.len,
          entry.beats,
          up.rresp,
          up.rlast,
          up.rdata == '0 ? "zero" : "nonzero"
          ));
    end
    if (entry.kind == ENTRY_READ || entry.beats == int'(entry.len) + 1 || up.rlast) begin
      entry.resp = up.rresp;
      entry.rdata = up.rdata;
      entry.done = 1'b1;
      entry.done_cycle = cycle;
      void'(read_ids[id].pop_front());
      open_requests--;
      open_reads--;
    end
  endfunction

  function void on_b();
    tb_entry entry;
    int id;
    id = int'(up.bid);
    b_count++;
    if (write_ids[id].size() == 0) begin
      fail($sformatf("B with ID %0d and no write outstanding", id));
      return;
    end
    entry = entries[write_ids[id][0]];
    if (entry.kind == ENTRY_WRITE) begin
      feed_to(entry.order);
      check_write(entry, id);
    end else begin
      check(up.bresp == RESP_SLVERR && entry.beats == int'(entry.len) + 1, $sformatf(
            "illegal write %0d (ID %0d, %h len %0d) BRESP %0d after %0d beats",
            entry.order,
            id,
            entry.addr,
            entry.len,
            up.bresp,
            entry.beats
            ));
    end
    entry.resp = up.bresp;
    entry.done = 1'b1;
    entry.done_cycle = cycle;
    void'(write_ids[id].pop_front());
    open_requests--;
  endfunction

  // APB markers, maintenance range and busy
  function bit is_marker(bit [11:0] addr);
    return addr == 12'h008 || addr == 12'h00C || addr == 12'h010 || addr == 12'h014 ||
        addr == 12'h060;
  endfunction

  function void walk_finished(string how);
    bit complete;
    complete = 1'b1;
    if (!walk_last_seen) begin
      fail($sformatf(
           "%s before the walk reached set %0d (next step %0d)", how, SETS - 1, walk_next_set));
    end else begin
      for (int i = 0; i < walk_end_writebacks; i++) begin
        if (writebacks[i].write == null || !writebacks[i].write.completed) begin
          fail($sformatf(
               "%s while write-back of line %h (decided before the last step) has no far B",
               how,
               writebacks[i].line_addr << 6
               ));
          complete = 1'b0;
          break;
        end
      end
      if (complete) passed++;
    end
    walk_active = 1'b0;
  endfunction

  function void on_apb(bit write, bit [11:0] addr, bit [31:0] wdata, bit [31:0] rdata, bit slverr,
                       output bit entered);
    tb_entry entry;
    entered = 1'b0;
    if (write && !slverr && is_marker(addr)) begin
      entry = new_entry(addr == 12'h060 ? ENTRY_DEBUG : ENTRY_MARKER);
      entry.offset = int'(addr);
      entry.value = wdata;
      entered = 1'b1;
    end
    if (write && !slverr) begin
      case (addr)
        12'h020: maint_lo[31:0] = wdata;
        12'h024: maint_lo[47:32] = wdata[15:0];
        12'h028: maint_hi[31:0] = wdata;
        12'h02C: maint_hi[47:32] = wdata[15:0];
        default: ;
      endcase
    end
    if (write && addr == 12'h030) begin
      if (walk_active && !walk_last_seen) check(slverr, "MAINT_CMD accepted while busy");
      if (wdata[1:0] == 2'b00 || wdata[1:0] == 2'b11)
        check(slverr, $sformatf("MAINT_CMD %0d accepted", wdata[1:0]));
      if (!slverr) begin
        if (walk_active) walk_finished("MAINT_CMD accepted");
        walk_active = 1'b1;
        walk_flush = wdata[0];
        walk_lo = maint_lo;
        walk_hi = maint_hi;
        walk_next_set = 0;
        walk_last_seen = 1'b0;
      end
    end
    if (!write && addr == 12'h034 && !slverr) begin
      if (rdata[0] == 1'b0 && walk_active) walk_finished("busy cleared");
      if (rdata[0] == 1'b1) check(walk_active, "MAINT_STATUS busy without a command");
    end
  endfunction

  // Sample every port after the drive phase
  function void sample (longint now);
    bit ar_hs;
    bit aw_hs;
    bit w_hs;
    bit apb_done;
    bit apb_entry;
    int entering;
    tb_mem_write write;

    cycle = now;

    // Check idle ports during reset
    if (!slice.rst_n) begin
      check(
          !up.arready && !up.awready && !up.wready && !up.rvalid && !up.bvalid &&
                !near_mem.vif.arvalid && !near_mem.vif.awvalid && !near_mem.vif.wvalid && !far_mem.vif.arvalid &&
                !far_mem.vif.awvalid && !far_mem.vif.wvalid && !slice.trace_valid &&
                !near_mem.vif.rready && !near_mem.vif.bready && !far_mem.vif.rready &&
                !far_mem.vif.bready,
          "port active during reset");
      return;
    end

    // Memory-side errors
    while (near_mem.errors.size() != 0) fail(near_mem.errors.pop_front());
    while (far_mem.errors.size() != 0) fail(far_mem.errors.pop_front());

    // Decisions
    if (slice.trace_valid) begin
      on_trace(slice.trace);
      progress_cycle = now;
      slice_progress_cycle = now;
    end

    // Acceptance order
    ar_hs = up.arvalid && up.arready;
    aw_hs = up.awvalid && up.awready;
    w_hs = up.wvalid && up.wready;
    apb_done = apb.psel && apb.penable && apb.pready;
    entering = 0;
    if (ar_hs) begin
      accept_read();
      entering++;
    end
    if (aw_hs) begin
      accept_write(w_hs);
      entering++;
    end else if (w_hs) begin
      accept_w_beat();
    end
    if (apb_done) begin
      on_apb(apb.pwrite, apb.paddr, apb.pwdata, apb.prdata, apb.pslverr, apb_entry);
      if (apb_entry) entering++;
    end
    if (entering > 1) fail($sformatf("%0d entries accepted in one cycle", entering));

    // Responses
    if (up.rvalid && up.rready) on_r();
    if (up.bvalid && up.bready) on_b();

    // Far writes
    while (far_mem.issued.size() != 0) on_far_write(far_mem.issued.pop_front());

    if (apb_done) progress_cycle = now;
    if (ar_hs || aw_hs || w_hs || (up.rvalid && up.rready) ||
        (up.bvalid && up.bready) || (near_mem.vif.rvalid && near_mem.vif.rready) ||
        (near_mem.vif.bvalid && near_mem.vif.bready) || (far_mem.vif.rvalid && far_mem.vif.rready) ||
        (far_mem.vif.bvalid && far_mem.vif.bready) || (near_mem.vif.arvalid && near_mem.vif.arready) ||
        (far_mem.vif.arvalid && far_mem.vif.arready) || (near_mem.vif.wvalid && near_mem.vif.wready) ||
        (far_mem.vif.wvalid && far_mem.vif.wready)) begin
      progress_cycle = now;
      slice_progress_cycle = now;
    end
  endfunction

  // Final comparison after drain
  function void final_checks();
    feed_all();
    check(dut_traces.size() == 0, $sformatf(
          "%0d slice traces without a model event", dut_traces.size()));
    foreach (dut_traces[i])
    if (i < 4) $display("    extra slice trace %s", trace_text(dut_traces[i]));
    check(model_events.size() == 0, $sformatf(
          "%0d model events never traced by the slice", model_events.size()));
    foreach (model_events[i])
    if (i < 4)
      $display("    missing trace %s", trace_text({32'(model_event_orders[i]), model_events[i]}));
    check(open_requests == 0, $sformatf("%0d requests without a response", open_requests));

    // Every far write expected, every expected write-back done once
    check(unmatched_writes.size() == 0, $sformatf(
          "%0d far writes not expected by the model", unmatched_writes.size()));
    foreach (unmatched_writes[i])
    if (i < 4) $display("    unexpected far write to %h", unmatched_writes[i].addr);
    begin
      int missing;
      bit [511:0] last_data[longint];
      missing = 0;
      foreach (writebacks[i]) begin
        if (writebacks[i].write == null) begin
          if (missing < 4)
            $display("    write-back of %h never reached far memory", writebacks[i].line_addr << 6);
          missing++;
        end
        last_data[writebacks[i].line_addr] = writebacks[i].data;
      end
      check(missing == 0, $sformatf("%0d expected write-backs missing", missing));
      foreach (last_data[line_addr])
      if (far_line_defined(line_addr))
        check(far_mem.mem.exists(line_addr) && far_mem.mem[line_addr] == last_data[line_addr],
              $sformatf("far memory at %h does not hold the latest write-back", line_addr << 6));
    end
  endfunction

endclass
