// Netlist reset X check

`timescale 1ns / 1ps

module tb_xcheck;

  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 200;
  localparam int OUTPUTS = 25;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Control outputs under check
  logic         s_axi_awready;
  logic         s_axi_wready;
  logic [  1:0] s_axi_bresp;
  logic         s_axi_bvalid;
  logic         s_axi_arready;
  logic [  1:0] s_axi_rresp;
  logic         s_axi_rlast;
  logic         s_axi_rvalid;
  logic         m_near_awvalid;
  logic         m_near_wlast;
  logic         m_near_wvalid;
  logic         m_near_bready;
  logic         m_near_arvalid;
  logic         m_near_rready;
  logic         m_far_awvalid;
  logic         m_far_wlast;
  logic         m_far_wvalid;
  logic         m_far_bready;
  logic         m_far_arvalid;
  logic         m_far_rready;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;
  logic         irq;
  logic         trace_valid;

  // Payload outputs, not checked
  logic [  7:0] s_axi_bid;
  logic [  7:0] s_axi_rid;
  logic [511:0] s_axi_rdata;
  logic [  6:0] m_near_awid;
  logic [ 31:0] m_near_awaddr;
  logic [  7:0] m_near_awlen;
  logic [  2:0] m_near_awsize;
  logic [  1:0] m_near_awburst;
  logic [511:0] m_near_wdata;
  logic [ 63:0] m_near_wstrb;
  logic [  6:0] m_near_arid;
  logic [ 31:0] m_near_araddr;
  logic [  7:0] m_near_arlen;
  logic [  2:0] m_near_arsize;
  logic [  1:0] m_near_arburst;
  logic [  7:0] m_far_awid;
  logic [ 47:0] m_far_awaddr;
  logic [  7:0] m_far_awlen;
  logic [  2:0] m_far_awsize;
  logic [  1:0] m_far_awburst;
  logic [511:0] m_far_wdata;
  logic [ 63:0] m_far_wstrb;
  logic [  7:0] m_far_arid;
  logic [ 47:0] m_far_araddr;
  logic [  7:0] m_far_arlen;
  logic [  2:0] m_far_arsize;
  logic [  1:0] m_far_arburst;

  // Idle ports: no requests, memories ready, no responses
  plc_slice dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .slice_id_i(3'd1),

      .s_axi_awid_i   (8'd0),
      .s_axi_awaddr_i (48'd0),
      .s_axi_awlen_i  (8'd0),
      .s_axi_awsize_i (3'd6),
      .s_axi_awburst_i(2'd1),
      .s_axi_awlock_i (1'b0),
      .s_axi_awcache_i(4'd0),
      .s_axi_awprot_i (3'd0),
      .s_axi_awuser_i (16'd0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(s_axi_awready),
      .s_axi_wdata_i  (512'd0),
      .s_axi_wstrb_i  (64'd0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (s_axi_wready),
      .s_axi_bid_o    (s_axi_bid),
      .s_axi_bresp_o  (s_axi_bresp),
      .s_axi_bvalid_o (s_axi_bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_arid_i   (8'd0),
      .s_axi_araddr_i (48'd0),
      .s_axi_arlen_i  (8'd0),
      .s_axi_arsize_i (3'd6),
      .s_axi_arburst_i(2'd1),
      .s_axi_arlock_i (1'b0),
      .s_axi_arcache_i(4'd0),
      .s_axi_arprot_i (3'd0),
      .s_axi_aruser_i (16'd0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(s_axi_arready),
      .s_axi_rid_o    (s_axi_rid),
      .s_axi_rdata_o  (s_axi_rdata),
      .s_axi_rresp_o  (s_axi_rresp),
      .s_axi_rlast_o  (s_axi_rlast),
      .s_axi_rvalid_o (s_axi_rvalid),
      .s_axi_rready_i (1'b1),

      .m_near_awid_o   (m_near_awid),
      .m_near_awaddr_o (m_near_awaddr),
      .m_near_awlen_o  (m_near_awlen),
      .m_near_awsize_o (m_near_awsize),
      .m_near_awburst_o(m_near_awburst),
      .m_near_awvalid_o(m_near_awvalid),
      .m_near_awready_i(1'b1),
      .m_near_wdata_o  (m_near_wdata),
      .m_near_wstrb_o  (m_near_wstrb),
      .m_near_wlast_o  (m_near_wlast),
      .m_near_wvalid_o (m_near_wvalid),
      .m_near_wready_i (1'b1),
      .m_near_bid_i    (7'd0),
      .m_near_bresp_i  (2'd0),
      .m_near_bvalid_i (1'b0),
      .m_near_bready_o (m_near_bready),
      .m_near_arid_o   (m_near_arid),
      .m_near_araddr_o (m_near_araddr),
      .m_near_arlen_o  (m_near_arlen),
      .m_near_arsize_o (m_near_arsize),
      .m_near_arburst_o(m_near_arburst),
      .m_near_arvalid_o(m_near_arvalid),
      .m_near_arready_i(1'b1),
      .m_near_rid_i    (7'd0),
      .m_near_rdata_i  (512'd0),
      .m_near_rresp_i  (2'd0),
      .m_near_rlast_i  (1'b0),
      .m_near_rvalid_i (1'b0),
      .m_near_rready_o (m_near_rready),

      .m_far_awid_o   (m_far_awid),
      .m_far_awaddr_o (m_far_awaddr),
      .m_far_awlen_o  (m_far_awlen),
      .m_far_awsize_o (m_far_awsize),
      .m_far_awburst_o(m_far_awburst),
      .m_far_awvalid_o(m_far_awvalid),
      .m_far_awready_i(1'b1),
      .m_far_wdata_o  (m_far_wdata),
      .m_far_wstrb_o  (m_far_wstrb),
      .m_far_wlast_o  (m_far_wlast),
      .m_far_wvalid_o (m_far_wvalid),
      .m_far_wready_i (1'b1),
      .m_far_bid_i    (8'd0),
      .m_far_bresp_i  (2'd0),
      .m_far_bvalid_i (1'b0),
      .m_far_bready_o (m_far_bready),
      .m_far_arid_o   (m_far_arid),
      .m_far_araddr_o (m_far_araddr),
      .m_far_arlen_o  (m_far_arlen),
      .m_far_arsize_o (m_far_arsize),
      .m_far_arburst_o(m_far_arburst),
      .m_far_arvalid_o(m_far_arvalid),
      .m_far_arready_i(1'b1),
      .m_far_rid_i    (8'd0),
      .m_far_rdata_i  (512'd0),
      .m_far_rresp_i  (2'd0),
      .m_far_rlast_i  (1'b0),
      .m_far_rvalid_i (1'b0),
      .m_far_rready_o (m_far_rready),

      .apb_psel_i   (1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i (1'b0),
      .apb_paddr_i  (12'd0),
      .apb_pwdata_i (32'd0),
      .apb_pstrb_i  (4'd0),
      .apb_pprot_i  (3'd0),
      .apb_prdata_o (apb_prdata),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr),

      .irq_o(irq),

      .trace_valid_o(trace_valid),
      .trace_o      ()
  );

  // Output table
  string names[OUTPUTS];
  logic [31:0] values[OUTPUTS];
  int unknown_cycles[OUTPUTS];
  int first_unknown[OUTPUTS];

  initial begin
    names[0]  = "s_axi_awready_o";
    names[1]  = "s_axi_wready_o";
    names[2]  = "s_axi_bresp_o";
    names[3]  = "s_axi_bvalid_o";
    names[4]  = "s_axi_arready_o";
    names[5]  = "s_axi_rresp_o";
    names[6]  = "s_axi_rlast_o";
    names[7]  = "s_axi_rvalid_o";
    names[8]  = "m_near_awvalid_o";
    names[9]  = "m_near_wlast_o";
    names[10] = "m_near_wvalid_o";
    names[11] = "m_near_bready_o";
    names[12] = "m_near_arvalid_o";
    names[13] = "m_near_rready_o";
    names[14] = "m_far_awvalid_o";
    names[15] = "m_far_wlast_o";
    names[16] = "m_far_wvalid_o";
    names[17] = "m_far_bready_o";
    names[18] = "m_far_arvalid_o";
    names[19] = "m_far_rready_o";
    names[20] = "apb_prdata_o";
    names[21] = "apb_pready_o";
    names[22] = "apb_pslverr_o";
    names[23] = "irq_o";
    names[24] = "trace_valid_o";
  end

  always_comb begin
    values[0]  = {31'd0, s_axi_awready};
    values[1]  = {31'd0, s_axi_wready};
    values[2]  = {30'd0, s_axi_bresp};
    values[3]  = {31'd0, s_axi_bvalid};
    values[4]  = {31'd0, s_axi_arready};
    values[5]  = {30'd0, s_axi_rresp};
    values[6]  = {31'd0, s_axi_rlast};
    values[7]  = {31'd0, s_axi_rvalid};
    values[8]  = {31'd0, m_near_awvalid};
    values[9]  = {31'd0, m_near_wlast};
    values[10] = {31'd0, m_near_wvalid};
    values[11] = {31'd0, m_near_bready};
    values[12] = {31'd0, m_near_arvalid};
    values[13] = {31'd0, m_near_rready};
    values[14] = {31'd0, m_far_awvalid};
    values[15] = {31'd0, m_far_wlast};
    values[16] = {31'd0, m_far_wvalid};
    values[17] = {31'd0, m_far_bready};
    values[18] = {31'd0, m_far_arvalid};
    values[19] = {31'd0, m_far_rready};
    values[20] = apb_prdata;
    values[21] = {31'd0, apb_pready};
    values[22] = {31'd0, apb_pslverr};
    values[23] = {31'd0, irq};
    values[24] = {31'd0, trace_valid};
  end

  // Sample every output in the middle of each cycle after release
  task automatic sample(input int cycle);
    for (int i = 0; i < OUTPUTS; i++) begin
      if ($isunknown(values[i])) begin
        if (unknown_cycles[i] == 0) begin
          first_unknown[i] = cycle;
          if (i == 2 || i == 5) $display("xcheck: cycle %0d: %s = %b", cycle, names[i], values[i][1:0]);
          else if (i == 20) $display("xcheck: cycle %0d: %s = %h", cycle, names[i], values[i]);
          else $display("xcheck: cycle %0d: %s = %b", cycle, names[i], values[i][0]);
        end
        unknown_cycles[i]++;
      end
    end
  endtask

  initial begin
    int failed;
    for (int i = 0; i < OUTPUTS; i++) unknown_cycles[i] = 0;

    // Hold reset from time zero
    $display("xcheck: reset low for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    $display("xcheck: reset released, %0d idle cycles", IDLE_CYCLES);

    for (int cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      sample(cycle);
      if (cycle % 50 == 0) $display("xcheck: %0d cycles after release", cycle);
    end

    // Report each output that was ever unknown
    failed = 0;
    for (int i = 0; i < OUTPUTS; i++) begin
      if (unknown_cycles[i] != 0) begin
        failed++;
        $display("xcheck: %s unknown in %0d of %0d cycles, first at cycle %0d", names[i],
                 unknown_cycles[i], IDLE_CYCLES, first_unknown[i]);
      end
    end
    $display("%0d passed, %0d failed", OUTPUTS - failed, failed);
    if (failed != 0) $fatal(1, "xcheck: %0d outputs unknown after reset", failed);
    $finish;
  end

endmodule
