module nhn_gls_x_tb;

  import nhn_cfg_pkg::*;

  localparam int unsigned ResetCycles = 10;
  localparam int unsigned RunCycles = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic checking = 1'b0;
  int unsigned errors = 0;

  // control outputs
  logic [NumAgents-1:0] req_credit;
  logic [NumAgents-1:0] snp_valid;
  logic [NumAgents-1:0] rspi_credit;
  logic [NumAgents-1:0] rspo_valid;
  logic [NumAgents-1:0] dati_credit;
  logic [NumAgents-1:0] dato_valid;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic s_arready;
  logic s_rvalid;
  logic apb_pready;
  logic irq;

  always #5 clk = ~clk;

  // inputs idle and known, with the memory side always ready
  nhn_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    ('0),
      .req_flit_i     ('0),
      .req_credit_o   (req_credit),
      .snp_valid_o    (snp_valid),
      .snp_flit_o     (),
      .snp_credit_i   ('0),
      .rspi_valid_i   ('0),
      .rspi_flit_i    ('0),
      .rspi_credit_o  (rspi_credit),
      .rspo_valid_o   (rspo_valid),
      .rspo_flit_o    (),
      .rspo_credit_i  ('0),
      .dati_valid_i   ('0),
      .dati_flit_i    ('0),
      .dati_credit_o  (dati_credit),
      .dato_valid_o   (dato_valid),
      .dato_flit_o    (),
      .dato_credit_i  ('0),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_awid_o   (),
      .m_axi_awaddr_o (),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_wvalid_o (m_wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_bready),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_arid_o   (),
      .m_axi_araddr_o (),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_rready),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(s_awready),
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awqos_i  ('0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (s_wready),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_bvalid_o (s_bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_bid_o    (),
      .s_axi_bresp_o  (),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(s_arready),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i('0),
      .s_axi_arqos_i  ('0),
      .s_axi_rvalid_o (s_rvalid),
      .s_axi_rready_i (1'b1),
      .s_axi_rid_o    (),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .s_axi_rlast_o  (),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_pstrb_i    ('0),
      .apb_pready_o   (apb_pready),
      .apb_prdata_o   (),
      .apb_pslverr_o  (),
      .irq_o          (irq)
  );

  task automatic check(input string name, input logic [NumAgents-1:0] value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("%0t: %s is %b", $time, name, value);
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      check("req_credit_o", req_credit);
      check("snp_valid_o", snp_valid);
      check("rspi_credit_o", rspi_credit);
      check("rspo_valid_o", rspo_valid);
      check("dati_credit_o", dati_credit);
      check("dato_valid_o", dato_valid);
      check("m_axi_awvalid_o", m_awvalid);
      check("m_axi_wvalid_o", m_wvalid);
      check("m_axi_bready_o", m_bready);
      check("m_axi_arvalid_o", m_arvalid);
      check("m_axi_rready_o", m_rready);
      check("s_axi_awready_o", s_awready);
      check("s_axi_wready_o", s_wready);
      check("s_axi_bvalid_o", s_bvalid);
      check("s_axi_arready_o", s_arready);
      check("s_axi_rvalid_o", s_rvalid);
      check("apb_pready_o", apb_pready);
      check("irq_o", irq);
    end
  end

  // every flop starts at X, and the outputs are checked from the second cycle of reset on
  initial begin
    repeat (2) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    if (errors == 0) begin
      $display("TEST gls_x PASSED");
    end else begin
      $display("TEST gls_x FAILED: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
