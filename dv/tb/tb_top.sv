// Slice testbench top

module tb_top;

  import plc_pkg::*;
  import tb_pkg::*;
  import tb_test_pkg::*;

  logic clk;

  tb_axi_if up_if (.clk(clk));
  tb_axi_if near_if (.clk(clk));
  tb_axi_if far_if (.clk(clk));
  tb_apb_if apb_if (.clk(clk));
  tb_slice_if slice_if (.clk(clk));

  // Near port IDs and addresses are narrower than the bundle
  logic [NEAR_ID_W-1:0] near_awid;
  logic [NEAR_ID_W-1:0] near_arid;
  logic [31:0] near_awaddr;
  logic [31:0] near_araddr;

  assign near_if.awid   = 8'(near_awid);
  assign near_if.arid   = 8'(near_arid);
  assign near_if.awaddr = 48'(near_awaddr);
  assign near_if.araddr = 48'(near_araddr);

  plc_slice dut (
      .clk_i     (clk),
      .rst_ni    (slice_if.rst_n),
      .slice_id_i(slice_if.slice_id),

      .s_axi_awid_i   (up_if.awid),
      .s_axi_awaddr_i (up_if.awaddr),
      .s_axi_awlen_i  (up_if.awlen),
      .s_axi_awsize_i (up_if.awsize),
      .s_axi_awburst_i(up_if.awburst),
      .s_axi_awlock_i (up_if.awlock),
      .s_axi_awcache_i(up_if.awcache),
      .s_axi_awprot_i (up_if.awprot),
      .s_axi_awuser_i (up_if.awuser),
      .s_axi_awvalid_i(up_if.awvalid),
      .s_axi_awready_o(up_if.awready),
      .s_axi_wdata_i  (up_if.wdata),
      .s_axi_wstrb_i  (up_if.wstrb),
      .s_axi_wlast_i  (up_if.wlast),
      .s_axi_wvalid_i (up_if.wvalid),
      .s_axi_wready_o (up_if.wready),
      .s_axi_bid_o    (up_if.bid),
      .s_axi_bresp_o  (up_if.bresp),
      .s_axi_bvalid_o (up_if.bvalid),
      .s_axi_bready_i (up_if.bready),
      .s_axi_arid_i   (up_if.arid),
      .s_axi_araddr_i (up_if.araddr),
      .s_axi_arlen_i  (up_if.arlen),
      .s_axi_arsize_i (up_if.arsize),
      .s_axi_arburst_i(up_if.arburst),
      .s_axi_arlock_i (up_if.arlock),
      .s_axi_arcache_i(up_if.arcache),
      .s_axi_arprot_i (up_if.arprot),
      .s_axi_aruser_i (up_if.aruser),
      .s_axi_arvalid_i(up_if.arvalid),
      .s_axi_arready_o(up_if.arready),
      .s_axi_rid_o    (up_if.rid),
      .s_axi_rdata_o  (up_if.rdata),
      .s_axi_rresp_o  (up_if.rresp),
      .s_axi_rlast_o  (up_if.rlast),
      .s_axi_rvalid_o (up_if.rvalid),
      .s_axi_rready_i (up_if.rready),

      .m_near_awid_o   (near_awid),
      .m_near_awaddr_o (near_awaddr),
      .m_near_awlen_o  (near_if.awlen),
      .m_near_awsize_o (near_if.awsize),
      .m_near_awburst_o(near_if.awburst),
      .m_near_awvalid_o(near_if.awvalid),
      .m_near_awready_i(near_if.awready),
      .m_near_wdata_o  (near_if.wdata),
      .m_near_wstrb_o  (near_if.wstrb),
      .m_near_wlast_o  (near_if.wlast),
      .m_near_wvalid_o (near_if.wvalid),
      .m_near_wready_i (near_if.wready),
      .m_near_bid_i    (near_if.bid[NEAR_ID_W-1:0]),
      .m_near_bresp_i  (near_if.bresp),
      .m_near_bvalid_i (near_if.bvalid),
      .m_near_bready_o (near_if.bready),
      .m_near_arid_o   (near_arid),
      .m_near_araddr_o (near_araddr),
      .m_near_arlen_o  (near_if.arlen),
      .m_near_arsize_o (near_if.arsize),
      .m_near_arburst_o(near_if.arburst),
      .m_near_arvalid_o(near_if.arvalid),
      .m_near_arready_i(near_if.arready),
      .m_near_rid_i    (near_if.rid[NEAR_ID_W-1:0]),
      .m_near_rdata_i  (near_if.rdata),
      .m_near_rresp_i  (near_if.rresp),
      .m_near_rlast_i  (near_if.rlast),
      .m_near_rvalid_i (near_if.rvalid),
      .m_near_rready_o (near_if.rready),

      .m_far_awid_o   (far_if.awid),
      .m_far_awaddr_o (far_if.awaddr),
      .m_far_awlen_o  (far_if.awlen),
      .m_far_awsize_o (far_if.awsize),
      .m_far_awburst_o(far_if.awburst),
      .m_far_awvalid_o(far_if.awvalid),
      .m_far_awready_i(far_if.awready),
      .m_far_wdata_o  (far_if.wdata),
      .m_far_wstrb_o  (far_if.wstrb),
      .m_far_wlast_o  (far_if.wlast),
      .m_far_wvalid_o (far_if.wvalid),
      .m_far_wready_i (far_if.wready),
      .m_far_bid_i    (far_if.bid),
      .m_far_bresp_i  (far_if.bresp),
      .m_far_bvalid_i (far_if.bvalid),
      .m_far_bready_o (far_if.bready),
      .m_far_arid_o   (far_if.arid),
      .m_far_araddr_o (far_if.araddr),
      .m_far_arlen_o  (far_if.arlen),
      .m_far_arsize_o (far_if.arsize),
      .m_far_arburst_o(far_if.arburst),
      .m_far_arvalid_o(far_if.arvalid),
      .m_far_arready_i(far_if.arready),
      .m_far_rid_i    (far_if.rid),
      .m_far_rdata_i  (far_if.rdata),
      .m_far_rresp_i  (far_if.rresp),
      .m_far_rlast_i  (far_if.rlast),
      .m_far_rvalid_i (far_if.rvalid),
      .m_far_rready_o (far_if.rready),

      .apb_psel_i   (apb_if.psel),
      .apb_penable_i(apb_if.penable),
      .apb_pwrite_i (apb_if.pwrite),
      .apb_paddr_i  (apb_if.paddr),
      .apb_pwdata_i (apb_if.pwdata),
      .apb_pstrb_i  (apb_if.pstrb),
      .apb_pprot_i  (apb_if.pprot),
      .apb_prdata_o (apb_if.prdata),
      .apb_pready_o (apb_if.pready),
      .apb_pslverr_o(apb_if.pslverr),

      .irq_o(slice_if.irq),

      .trace_valid_o(slice_if.trace_valid),
      .trace_o      (slice_if.trace)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Select and run the test
  initial begin
    tb_env env;
    tb_test test;
    string name;
    int seed;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env  = new(name, seed, up_if, near_if, far_if, apb_if, slice_if);
    test = create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    fork
      env.run();
    join_none
    test.run();
  end

endmodule
