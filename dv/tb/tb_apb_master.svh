// APB4 master

class tb_apb_op;

  bit write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [31:0] rdata;
  bit slverr;
  bit done;
  bit aborted;
  longint start_cycle;
  longint end_cycle;

endclass

class tb_apb_master;

  virtual tb_apb_if vif;
  tb_apb_op queue[$];
  tb_apb_op current;
  bit access;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
  endfunction

  // Abort every pending transfer so that waiting tests resume
  function void reset();
    if (current != null) queue.push_front(current);
    foreach (queue[i]) begin
      queue[i].aborted = 1'b1;
      queue[i].done = 1'b1;
    end
    queue.delete();
    current = null;
    access  = 1'b0;
  endfunction

  function bit busy();
    return queue.size() != 0 || current != null;
  endfunction

  function void drive(bit in_reset, longint cycle);
    if (!in_reset && current == null && queue.size() != 0) begin
      current = queue.pop_front();
      current.start_cycle = cycle;
      access = 1'b0;
    end
    vif.psel = !in_reset && current != null;
    vif.penable = !in_reset && current != null && access;
    vif.pprot = '0;
    vif.pstrb = 4'hF;
    if (current != null) begin
      vif.pwrite = current.write;
      vif.paddr  = current.addr;
      vif.pwdata = current.write ? current.wdata : '0;
    end else begin
      vif.pwrite = 1'b0;
      vif.paddr  = '0;
      vif.pwdata = '0;
    end
  endfunction

  function void sample (longint cycle);
    if (current == null || !vif.psel) return;
    if (!access) begin
      access = 1'b1;
    end else if (vif.pready) begin
      current.rdata = vif.prdata;
      current.slverr = vif.pslverr;
      current.end_cycle = cycle;
      current.done = 1'b1;
      current = null;
      access = 1'b0;
    end
  endfunction

endclass
