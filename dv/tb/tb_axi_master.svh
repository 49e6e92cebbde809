// Upstream AXI4 master

class tb_axi_txn;

  bit write;
  bit [7:0] id;
  bit [47:0] addr;
  bit [7:0] len;
  bit [2:0] size = 3'd6;
  bit [1:0] burst = 2'd1;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [15:0] user;
  bit [511:0] data[$];
  bit [63:0] strb[$];

endclass

class tb_axi_master;

  virtual tb_axi_if vif;
  tb_rng rng;

  tb_axi_txn read_queue[$];
  tb_axi_txn write_queue[$];
  tb_axi_txn ar_txn;
  tb_axi_txn aw_txn;
  bit aw_sent;
  int w_sent;
  int aw_delay;
  int w_delay;

  // Traffic shaping in percent
  int rready_percent = 100;
  int bready_percent = 100;
  int gap_percent = 0;
  int skew_percent = 0;

  longint reads_sent;
  longint writes_sent;

  function new(virtual tb_axi_if vif, tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void reset();
    read_queue.delete();
    write_queue.delete();
    ar_txn = null;
    aw_txn = null;
    drive_idle();
  endfunction

  function bit busy();
    return read_queue.size() != 0 || write_queue.size() != 0 || ar_txn != null || aw_txn != null;
  endfunction

  function void drive_idle();
    vif.arvalid = 1'b0;
    vif.awvalid = 1'b0;
    vif.wvalid = 1'b0;
    vif.rready = 1'b0;
    vif.bready = 1'b0;
    vif.arid = '0;
    vif.araddr = '0;
    vif.arlen = '0;
    vif.arsize = '0;
    vif.arburst = '0;
    vif.arlock = 1'b0;
    vif.arcache = '0;
    vif.arprot = '0;
    vif.aruser = '0;
    vif.awid = '0;
    vif.awaddr = '0;
    vif.awlen = '0;
    vif.awsize = '0;
    vif.awburst = '0;
    vif.awlock = 1'b0;
    vif.awcache = '0;
    vif.awprot = '0;
    vif.awuser = '0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.wlast = 1'b0;
  endfunction

  function void drive(bit in_reset);
    if (in_reset) begin
      drive_idle();
      return;
    end

    // Pick the next read
    if (ar_txn == null && read_queue.size() != 0 && !rng.chance(gap_percent))
      ar_txn = read_queue.pop_front();
    vif.arvalid = ar_txn != null;
    if (ar_txn != null) begin
      vif.arid = ar_txn.id;
      vif.araddr = ar_txn.addr;
      vif.arlen = ar_txn.len;
      vif.arsize = ar_txn.size;
      vif.arburst = ar_txn.burst;
      vif.arlock = ar_txn.lock;
      vif.arcache = ar_txn.cache;
      vif.arprot = ar_txn.prot;
      vif.aruser = ar_txn.user;
    end

    // Pick the next write, with AW and W optionally skewed
    if (aw_txn == null && write_queue.size() != 0 && !rng.chance(gap_percent)) begin
      aw_txn   = write_queue.pop_front();
      aw_sent  = 1'b0;
      w_sent   = 0;
      aw_delay = rng.chance(skew_percent) ? rng.range(0, 3) : 0;
      w_delay  = rng.chance(skew_percent) ? rng.range(0, 3) : 0;
    end
    vif.awvalid = aw_txn != null && !aw_sent && aw_delay == 0;
    vif.wvalid = aw_txn != null && w_delay == 0 && w_sent <= int'(aw_txn.len) &&
        (w_sent == 0 || aw_sent);
    if (aw_txn != null) begin
      vif.awid = aw_txn.id;
      vif.awaddr = aw_txn.addr;
      vif.awlen = aw_txn.len;
      vif.awsize = aw_txn.size;
      vif.awburst = aw_txn.burst;
      vif.awlock = aw_txn.lock;
      vif.awcache = aw_txn.cache;
      vif.awprot = aw_txn.prot;
      vif.awuser = aw_txn.user;
      if (w_sent <= int'(aw_txn.len)) begin
        vif.wdata = aw_txn.data[w_sent];
        vif.wstrb = aw_txn.strb[w_sent];
        vif.wlast = w_sent == int'(aw_txn.len);
      end
    end

    // Draw response backpressure
    vif.rready = rng.chance(rready_percent);
    vif.bready = rng.chance(bready_percent);
  endfunction

  function void sample ();
    if (vif.arvalid && vif.arready) begin
      ar_txn = null;
      reads_sent++;
    end
    if (aw_txn != null) begin
      if (vif.awvalid && vif.awready) aw_sent = 1'b1;
      if (vif.wvalid && vif.wready) w_sent++;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (aw_sent && w_sent > int'(aw_txn.len)) begin
        aw_txn = null;
        writes_sent++;
      end
    end
  endfunction

endclass
