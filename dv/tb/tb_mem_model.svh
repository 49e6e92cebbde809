// DRAM model behind an AXI4 slave port

class tb_mem_read;

  bit [7:0] id;
  bit [47:0] addr;
  longint due;
  bit failed;
  longint issue_cycle;
  longint done_cycle = -1;

endclass

class tb_mem_write;

  bit [7:0] id;
  bit [47:0] addr;
  bit [511:0] data;
  bit [63:0] strb;
  longint due;
  bit completed;
  bit [1:0] resp;

endclass

// Armed SLVERR on one line, optionally only for a write carrying given data
class tb_mem_fault;

  bit read;
  longint line_addr;
  int count;
  bit match_data;
  bit [511:0] data;
  bit [63:0] strb;

endclass

// SLVERR given on a handshake
class tb_mem_error;

  bit read;
  bit [47:0] addr;
  longint cycle;
  tb_mem_write write;

endclass

class tb_mem_model;

  string name;
  virtual tb_axi_if vif;
  tb_rng rng;
  bit far_side;
  bit [2:0] slice_id;
  longint addr_limit;

  // Timing and backpressure
  int read_limit;
  int write_limit = 64;
  int read_latency;
  int read_jitter = 0;
  int write_latency;
  int write_jitter = 0;
  int ar_ready_percent = 100;
  int aw_ready_percent = 100;
  int w_ready_percent = 100;

  // Error injection, off unless a test arms it
  int read_error_percent = 0;
  int write_error_percent = 0;
  tb_mem_fault faults[$];
  tb_mem_error injected[$];

  // Lines whose read responses are held back until a test releases them
  bit held_lines[longint];

  // Hold every write response back while set
  bit hold_writes;

  // Latencies of the next reads of a line, one taken by each read, and the reads of those
  // lines kept with their issue and R cycles
  int planned_latency[longint][$];
  tb_mem_read planned_reads[longint][$];

  // Give an armed read fault only to the oldest outstanding read of its line, so that the
  // fault follows issue order when two reads of one line are outstanding
  bit fault_oldest_read;

  longint read_errors;
  longint write_errors;

  // Sparse contents by line address
  bit [511:0] mem[longint];
  int write_count[longint];
  int epoch;

  tb_mem_read reads[$];
  tb_mem_write writes[$];
  bit [7:0] aw_id_queue[$];
  bit [47:0] aw_addr_queue[$];
  bit [511:0] w_data_queue[$];
  bit [63:0] w_strb_queue[$];
  tb_mem_read r_current;
  tb_mem_write b_current;
  bit read_id_busy[int];
  bit write_id_busy[int];
  int line_reads[longint];
  int line_writes[longint];

  // Writes paired this cycle, collected by the scoreboard
  tb_mem_write issued[$];
  string errors[$];

  longint ar_count;
  longint r_count;
  longint aw_count;
  longint b_count;
  longint ar_busy_cycles;
  longint first_r_cycle;
  longint last_r_cycle;
  longint window_r_count;
  longint first_ar_cycle;
  int peak_reads;
  int peak_writes;

  function new(string name, virtual tb_axi_if vif, tb_rng rng, bit far_side, int read_limit,
               int latency);
    this.name = name;
    this.vif = vif;
    this.rng = rng;
    this.far_side = far_side;
    this.read_limit = read_limit;
    this.read_latency = latency;
    this.write_latency = latency;
    start_window();
  endfunction

  // Clear contents and traffic, as a reset of the memory does
  function void reset();
    mem.delete();
    write_count.delete();
    reads.delete();
    writes.delete();
    aw_id_queue.delete();
    aw_addr_queue.delete();
    w_data_queue.delete();
    w_strb_queue.delete();
    read_id_busy.delete();
    write_id_busy.delete();
    line_reads.delete();
    line_writes.delete();
    issued.delete();
    r_current = null;
    b_current = null;
    faults.delete();
    injected.delete();
    held_lines.delete();
    planned_latency.delete();
    planned_reads.delete();
    hold_writes  = 1'b0;
    read_errors  = 0;
    write_errors = 0;
    epoch++;
    drive_idle();
  endfunction

  // Arm SLVERR on the next count R beats or B responses of one line
  function void fail_read(bit [47:0] addr, int count = 1);
    tb_mem_fault fault;
    fault = new();
    fault.read = 1'b1;
    fault.line_addr = longint'(addr) >> 6;
    fault.count = count;
    faults.push_back(fault);
  endfunction

  function void fail_write(bit [47:0] addr, int count = 1);
    tb_mem_fault fault;
    fault = new();
    fault.line_addr = longint'(addr) >> 6;
    fault.count = count;
    faults.push_back(fault);
  endfunction

  // Arm SLVERR on the write of one line whose strobed bytes carry data
  function void fail_write_data(bit [47:0] addr, bit [511:0] data, bit [63:0] strb);
    tb_mem_fault fault;
    fault = new();
    fault.line_addr = longint'(addr) >> 6;
    fault.count = 1;
    fault.match_data = 1'b1;
    fault.data = data;
    fault.strb = strb;
    faults.push_back(fault);
  endfunction

  // Hold the R of every read of one line, issued or still to come, until it is released
  function void hold_read(bit [47:0] addr);
    held_lines[longint'(addr)>>6] = 1'b1;
  endfunction

  function void release_read(bit [47:0] addr);
    held_lines.delete(longint'(addr) >> 6);
  endfunction

  function void release_all();
    held_lines.delete();
  endfunction

  // Give the next reads of one line their own latencies, without jitter, and keep them
  function void plan_reads(bit [47:0] addr, int latencies[$]);
    longint line_addr;
    line_addr = longint'(addr) >> 6;
    if (!planned_reads.exists(line_addr)) begin
      planned_latency[line_addr] = '{};
      planned_reads[line_addr] = '{};
    end
    foreach (latencies[i]) planned_latency[line_addr].push_back(latencies[i]);
  endfunction

  // Reads of a planned line so far, in issue order
  function int planned_count(bit [47:0] addr);
    longint line_addr;
    line_addr = longint'(addr) >> 6;
    return planned_reads.exists(line_addr) ? planned_reads[line_addr].size() : 0;
  endfunction

  function tb_mem_read planned_read(bit [47:0] addr, int index);
    longint line_addr;
    line_addr = longint'(addr) >> 6;
    if (!planned_reads.exists(line_addr) || index >= planned_reads[line_addr].size()) return null;
    return planned_reads[line_addr][index];
  endfunction

  // Reads issued and waiting on a hold
  function int held_reads();
    int count;
    count = 0;
    foreach (reads[i]) if (held_lines.exists(longint'(reads[i].addr) >> 6)) count++;
    return count;
  endfunction

  // True when a read of the same line was issued before this one and is still outstanding
  function bit older_read(tb_mem_read read);
    foreach (reads[i]) begin
      if (reads[i] == read) return 1'b0;
      if (reads[i].addr[47:6] == read.addr[47:6]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit read_held(bit [47:0] addr);
    longint line_addr;
    line_addr = longint'(addr) >> 6;
    if (!held_lines.exists(line_addr)) return 1'b0;
    foreach (reads[i]) if (longint'(reads[i].addr) >> 6 == line_addr) return 1'b1;
    return 1'b0;
  endfunction

  function int armed_faults();
    return faults.size();
  endfunction

  function bit strobed_equal(bit [511:0] a, bit [511:0] b, bit [63:0] strb);
    for (int i = 0; i < 64; i++) if (strb[i] && a[8*i+:8] != b[8*i+:8]) return 1'b0;
    return 1'b1;
  endfunction

  // Decide whether a response fails, consuming an armed fault first
  function bit pick_error(bit read, bit [47:0] addr, tb_mem_write write, bit skip_faults = 1'b0);
    longint line_addr;
    line_addr = longint'(addr) >> 6;
    foreach (faults[i]) begin
      if (skip_faults || faults[i].read != read || faults[i].line_addr != line_addr) continue;
      if (faults[i].match_data && (write.strb != faults[i].strb || !strobed_equal(
              write.data, faults[i].data, write.strb
          )))
        continue;
      faults[i].count--;
      if (faults[i].count <= 0) faults.delete(i);
      return 1'b1;
    end
    if (read && read_error_percent != 0) return rng.chance(read_error_percent);
    if (!read && write_error_percent != 0) return rng.chance(write_error_percent);
    return 1'b0;
  endfunction

  // Fill a failed beat with a pattern that no correct read returns
  function bit [511:0] poison(longint line_addr);
    bit [511:0] value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = 32'hBAD0_0000 ^ 32'(line_addr[15:0]) ^ (i << 16);
    return value;
  endfunction

  function void log_error(bit read, bit [47:0] addr, longint cycle, tb_mem_write write);
    tb_mem_error record;
    record = new();
    record.read = read;
    record.addr = addr;
    record.cycle = cycle;
    record.write = write;
    injected.push_back(record);
    if (read) read_errors++;
    else write_errors++;
  endfunction

  function void start_window();
    first_r_cycle = -1;
    last_r_cycle = -1;
    window_r_count = 0;
    first_ar_cycle = -1;
    ar_busy_cycles = 0;
    peak_reads = 0;
    peak_writes = 0;
  endfunction

  function int outstanding();
    return reads.size() + writes.size() + aw_id_queue.size() + w_data_queue.size();
  endfunction

  function int writes_to(longint line_addr);
    return write_count.exists(line_addr) ? write_count[line_addr] : 0;
  endfunction

  function bit [511:0] line_data(longint line_addr);
    bit [511:0] value;
    if (mem.exists(line_addr)) return mem[line_addr];
    if (far_side) begin
      plc_ref_far_pattern(line_addr, value);
      return value;
    end

    // Give never-written near slots a pattern that no correct read returns
    for (int i = 0; i < 16; i++)
    value[32*i+:32] = 32'hDEAD_0000 ^ (32'(line_addr[23:0]) << 4) ^ i ^ (epoch << 28);
    return value;
  endfunction

  function void drive_idle();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.rvalid = 1'b0;
    vif.bvalid = 1'b0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.rlast = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  function void error(string text);
    errors.push_back($sformatf("%s port: %s", name, text));
  endfunction

  function void drive(bit in_reset, longint cycle);
    int ready[$];

    if (in_reset) begin
      drive_idle();
      return;
    end

    // Accept requests within the outstanding limits
    vif.arready = reads.size() < read_limit && rng.chance(ar_ready_percent);
    vif.awready = aw_id_queue.size() + writes.size() < write_limit && rng.chance(aw_ready_percent);
    vif.wready  = w_data_queue.size() < write_limit && rng.chance(w_ready_percent);

    // Return a due read, any ID first
    if (r_current == null) begin
      foreach (reads[i])
      if (reads[i].due <= cycle && !held_lines.exists(longint'(reads[i].addr) >> 6))
        ready.push_back(i);
      if (ready.size() != 0) begin
        r_current = reads[ready[rng.range(0, ready.size()-1)]];
        r_current.failed =
            pick_error(1'b1, r_current.addr, null, fault_oldest_read && older_read(r_current));
        vif.rdata = r_current.failed ? poison(longint'(r_current.addr) >> 6) :
            line_data(longint'(r_current.addr) >> 6);
      end
    end
    vif.rvalid = r_current != null;
    vif.rid = r_current != null ? r_current.id : '0;
    vif.rresp = r_current != null && r_current.failed ? 2'b10 : 2'b00;
    vif.rlast = r_current != null;

    // Complete a due write, whose data lands in memory when B is presented
    if (b_current == null && !hold_writes) begin
      ready.delete();
      foreach (writes[i]) if (writes[i].due <= cycle) ready.push_back(i);
      if (ready.size() != 0) begin
        b_current = writes[ready[rng.range(0, ready.size()-1)]];

        // Leave memory unchanged under a failed write
        b_current.resp = pick_error(1'b0, b_current.addr, b_current) ? 2'b10 : 2'b00;
        if (b_current.resp == 2'b00) apply(b_current);
      end
    end
    vif.bvalid = b_current != null;
    vif.bid = b_current != null ? b_current.id : '0;
    vif.bresp = b_current != null ? b_current.resp : 2'b00;
  endfunction

  function void apply(tb_mem_write write);
    longint line_addr;
    bit [511:0] value;
    line_addr = longint'(write.addr) >> 6;
    value = line_data(line_addr);
    for (int i = 0; i < 64; i++) if (write.strb[i]) value[8*i+:8] = write.data[8*i+:8];
    mem[line_addr] = value;
    if (write_count.exists(line_addr)) write_count[line_addr]++;
    else write_count[line_addr] = 1;
  endfunction

  // Track transfers in flight per line
  function void count_line(ref int counts[longint], input longint line_addr, input int delta);
    if (counts.exists(line_addr)) counts[line_addr] += delta;
    else counts[line_addr] = delta;
    if (counts[line_addr] == 0) counts.delete(line_addr);
  endfunction

  function void check_address(string channel, bit [47:0] addr, bit [7:0] len, bit [2:0] size,
                              bit [1:0] burst);
    if (len != 0 || size != 3'd6 || burst != 2'd1)
      error($sformatf(
            "%s burst len %0d size %0d burst %0d is not a single 64-byte INCR beat",
            channel,
            len,
            size,
            burst
            ));
    if (addr[5:0] != 0) error($sformatf("%s address %h is not line aligned", channel, addr));
    if (far_side && addr[6+plc_pkg::LINE_W+:3] != slice_id)
      error($sformatf("%s address %h does not carry slice %0d", channel, addr, slice_id));
    if (!far_side && longint'(addr) >= addr_limit)
      error($sformatf("%s address %h is past the near array", channel, addr));
  endfunction

  function void sample (longint cycle);
    tb_mem_read  read;
    tb_mem_write write;
    longint line_addr;

    // Read address
    if (vif.arvalid) ar_busy_cycles++;
    if (vif.arvalid && vif.arready) begin
      check_address("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      if (read_id_busy.exists(int'(vif.arid)))
        error($sformatf("AR ID %0d reused while outstanding", vif.arid));
      read_id_busy[int'(vif.arid)] = 1'b1;
      count_line(line_reads, (longint'(vif.araddr) >> 6), 1);
      if (far_side && line_writes.exists((longint'(vif.araddr) >> 6)))
        error($sformatf("read of %h while a write of that line is outstanding", vif.araddr));
      read = new();
      read.id = vif.arid;
      read.addr = vif.araddr;
      read.due = cycle + longint'(read_latency) + longint'(rng.range(0, read_jitter));
      read.issue_cycle = cycle;
      line_addr = longint'(read.addr) >> 6;
      if (planned_reads.exists(line_addr)) begin
        if (planned_latency[line_addr].size() != 0)
          read.due = cycle + longint'(planned_latency[line_addr].pop_front());
        planned_reads[line_addr].push_back(read);
      end
      reads.push_back(read);
      ar_count++;
      if (first_ar_cycle < 0) first_ar_cycle = cycle;
    end

    // Read data
    if (vif.rvalid && !vif.rready) error("R not ready");
    if (vif.rvalid && vif.rready) begin
      foreach (reads[i])
      if (reads[i] == r_current) begin
        reads.delete(i);
        break;
      end
      read_id_busy.delete(int'(r_current.id));
      count_line(line_reads, (longint'(r_current.addr) >> 6), -1);
      if (r_current.failed) log_error(1'b1, r_current.addr, cycle, null);
      r_current.done_cycle = cycle;
      r_current = null;
      r_count++;
      window_r_count++;
      if (first_r_cycle < 0) first_r_cycle = cycle;
      last_r_cycle = cycle;
    end

    // Write address and data, paired in order
    if (vif.awvalid && vif.awready) begin
      check_address("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      if (write_id_busy.exists(int'(vif.awid)))
        error($sformatf("AW ID %0d reused while outstanding", vif.awid));
      write_id_busy[int'(vif.awid)] = 1'b1;
      if (far_side && (line_reads.exists(
              (longint'(vif.awaddr) >> 6)
          ) || line_writes.exists(
              (longint'(vif.awaddr) >> 6)
          )))
        error($sformatf("write of %h while a read or write of that line is outstanding", vif.awaddr
              ));
      count_line(line_writes, (longint'(vif.awaddr) >> 6), 1);
      aw_id_queue.push_back(vif.awid);
      aw_addr_queue.push_back(vif.awaddr);
    end
    if (vif.wvalid && vif.wready) begin
      if (!vif.wlast) error("W beat without WLAST");
      w_data_queue.push_back(vif.wdata);
      w_strb_queue.push_back(vif.wstrb);
    end
    while (aw_id_queue.size() != 0 && w_data_queue.size() != 0) begin
      write = new();
      write.id = aw_id_queue.pop_front();
      write.addr = aw_addr_queue.pop_front();
      write.data = w_data_queue.pop_front();
      write.strb = w_strb_queue.pop_front();
      write.due = cycle + longint'(write_latency) + longint'(rng.range(0, write_jitter));
      writes.push_back(write);
      issued.push_back(write);
      aw_count++;
    end

    // Highest number of transfers waiting for R or B
    if (reads.size() > peak_reads) peak_reads = reads.size();
    if (writes.size() + aw_id_queue.size() > peak_writes)
      peak_writes = writes.size() + aw_id_queue.size();

    // Write response
    if (vif.bvalid && !vif.bready) error("B not ready");
    if (vif.bvalid && vif.bready) begin
      foreach (writes[i])
      if (writes[i] == b_current) begin
        writes.delete(i);
        break;
      end
      write_id_busy.delete(int'(b_current.id));
      count_line(line_writes, (longint'(b_current.addr) >> 6), -1);
      if (b_current.resp != 2'b00) log_error(1'b0, b_current.addr, cycle, b_current);
      b_current.completed = 1'b1;
      b_current = null;
      b_count++;
    end
  endfunction

endclass
