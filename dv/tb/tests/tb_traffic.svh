// Random request stream

class tb_traffic;

  tb_env env;
  tb_rng rng;

  int sets[$];
  int tags[$];
  bit [15:0] hints[$];
  int id_count = 16;
  int write_percent = 35;
  int full_percent = 50;
  int slice_noise_percent = 5;
  int illegal_percent = 0;
  int lock_percent = 0;
  int gap_percent = 10;
  int queue_depth = 8;
  int random_hint_percent = 0;
  bit stop;
  longint issued;

  function new(tb_env env, tb_rng rng);
    this.env = env;
    this.rng = rng;
  endfunction

  function void make_illegal(tb_axi_txn txn);
    bit [2:0] bad_sizes[$] = '{3'd0, 3'd1, 3'd2, 3'd3, 3'd4, 3'd5, 3'd7};
    case (rng.range(
        0, 4
    ))
      0: txn.len = 8'(rng.range(1, 7));
      1: txn.size = bad_sizes[rng.range(0, bad_sizes.size()-1)];
      2: txn.addr[5:0] = 6'(rng.range(1, 63));
      3: begin
        txn.len = 8'(rng.range(1, 3));
        txn.addr[5:0] = 6'(rng.range(1, 63));
      end
      default: begin
        txn.len  = 8'(rng.range(1, 15));
        txn.size = 3'(rng.range(0, 5));
      end
    endcase
  endfunction

  virtual function tb_axi_txn make();
    tb_axi_txn txn;
    int line;
    txn = new();
    line = int'(rng.range(0, SB_LINES - 1));
    txn.addr =
        env.addr_of(tags[rng.range(0, tags.size()-1)], sets[rng.range(0, sets.size()-1)], line);
    if (rng.chance(slice_noise_percent)) txn.addr[6+LINE_W+:3] = 3'(rng.range(0, 7));
    txn.id = 8'(rng.range(0, id_count - 1));
    if (hints.size() == 0 || (random_hint_percent != 0 && rng.chance(random_hint_percent)))
      txn.user = 16'(rng.next32());
    else txn.user = hints[rng.range(0, hints.size()-1)];
    txn.write = rng.chance(write_percent);
    txn.lock  = rng.chance(lock_percent);
    txn.cache = 4'(rng.range(0, 15));
    txn.prot  = 3'(rng.range(0, 7));
    txn.burst = rng.chance(90) ? 2'd1 : 2'(rng.range(0, 2));
    if (rng.chance(illegal_percent)) make_illegal(txn);
    if (txn.write) begin
      for (int beat = 0; beat <= int'(txn.len); beat++) begin
        txn.data.push_back(rng.line());
        txn.strb.push_back(rng.chance(full_percent) ? '1 : rng.strobes());
      end
    end
    return txn;
  endfunction

  // Issue count requests, keeping the master queues short
  task run(int count);
    for (int i = 0; i < count && !stop; i++) begin
      while (env.master.read_queue.size() + env.master.write_queue.size() >= queue_depth && !stop)
      @(posedge env.slice_vif.clk);
      if (stop) break;
      env.push(make());
      issued++;
      if (rng.chance(gap_percent)) env.wait_cycles(int'(rng.range(1, 20)));
      if (i % 1000 == 999) $display("[%0d] traffic: %0d requests issued", env.cycle, i + 1);
    end
  endtask

endclass

// Random decision-affecting register writes
class tb_marker_stream;

  tb_env env;
  tb_rng rng;
  bit stop;
  int period = 300;

  function new(tb_env env, tb_rng rng);
    this.env = env;
    this.rng = rng;
  endfunction

  function bit [63:0] random_footprint();
    bit [63:0] mask;
    int lo;
    int hi;
    case (rng.range(
        0, 3
    ))
      0: begin
        lo   = int'(rng.range(0, SB_LINES - 1));
        hi   = int'(rng.range(lo, SB_LINES - 1));
        mask = '0;
        for (int j = lo; j <= hi; j++) mask[j] = 1'b1;
      end
      1: mask = rng.next64();
      2: mask = rng.next64() & rng.next64() & rng.next64();
      default: mask = 64'h1 << rng.range(0, SB_LINES - 1);
    endcase
    if (SB_LINES < 64) mask &= (64'h1 << SB_LINES) - 1;
    return mask;
  endfunction

  task run();
    while (!stop) begin
      env.wait_cycles(int'(rng.range(period / 2, period * 3 / 2)));
      if (stop || env.in_reset) break;
      case (rng.range(
          0, 3
      ))
        0: env.set_policy(int'(rng.range(0, 2)));
        1:
        env.set_thresh(rng.chance(20) ? 0 : int'(rng.range(1, SB_LINES)), rng.chance(20
                       ) ? 0 : int'(rng.range(1, SB_LINES)), rng.chance(20) ? 0 : int'(rng.range(
                       1, SB_LINES)));
        default: env.set_default_fp(random_footprint());
      endcase
    end
  endtask

endclass
