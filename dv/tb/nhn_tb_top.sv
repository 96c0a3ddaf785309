module nhn_tb_top;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;
  import nhn_tb_test_pkg::*;
  import nhn_tb_dma_pkg::*;
  import nhn_tb_io_test_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  nhn_tb_ctrl_if ctrl ();
  nhn_tb_apb_if apb_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always #5 clk = ~clk;
  assign ctrl.clk = clk;
  assign rst_n = ctrl.rst_n;

  // agent channels
  agent_mask_t                 req_valid;
  req_flit_t   [NumAgents-1:0] req_flit;
  agent_mask_t                 req_credit;
  agent_mask_t                 snp_valid;
  snp_flit_t   [NumAgents-1:0] snp_flit;
  agent_mask_t                 snp_credit;
  agent_mask_t                 rspi_valid;
  rspi_flit_t  [NumAgents-1:0] rspi_flit;
  agent_mask_t                 rspi_credit;
  agent_mask_t                 rspo_valid;
  rspo_flit_t  [NumAgents-1:0] rspo_flit;
  agent_mask_t                 rspo_credit;
  agent_mask_t                 dati_valid;
  dati_flit_t  [NumAgents-1:0] dati_flit;
  agent_mask_t                 dati_credit;
  agent_mask_t                 dato_valid;
  dato_flit_t  [NumAgents-1:0] dato_flit;
  agent_mask_t                 dato_credit;

  // memory port
  logic                        awvalid;
  logic                        awready;
  logic        [   AxiIdW-1:0] awid;
  addr_t                       awaddr;
  logic        [          7:0] awlen;
  logic        [          2:0] awsize;
  logic        [          1:0] awburst;
  logic                        wvalid;
  logic                        wready;
  logic        [ AxiDataW-1:0] wdata;
  logic        [ AxiStrbW-1:0] wstrb;
  logic                        wlast;
  logic                        bvalid;
  logic                        bready;
  logic        [   AxiIdW-1:0] bid;
  logic        [          1:0] bresp;
  logic                        arvalid;
  logic                        arready;
  logic        [   AxiIdW-1:0] arid;
  addr_t                       araddr;
  logic        [          7:0] arlen;
  logic        [          2:0] arsize;
  logic        [          1:0] arburst;
  logic                        rvalid;
  logic                        rready;
  logic        [   AxiIdW-1:0] rid;
  logic        [ AxiDataW-1:0] rdata;
  logic        [          1:0] rresp;
  logic                        rlast;

  // I/O port and registers, idle
  logic                        io_awready;
  logic                        io_wready;
  logic                        io_bvalid;
  logic        [    IoIdW-1:0] io_bid;
  logic        [          1:0] io_bresp;
  logic                        io_arready;
  logic                        io_rvalid;
  logic        [    IoIdW-1:0] io_rid;
  logic        [  IoDataW-1:0] io_rdata;
  logic        [          1:0] io_rresp;
  logic                        io_rlast;
  logic                        apb_pready;
  logic        [ ApbDataW-1:0] apb_prdata;
  logic                        apb_pslverr;
  logic                        irq;
  logic                        io_noise;

  // DMA master
  logic                        io_awvalid;
  logic        [    IoIdW-1:0] io_awid;
  addr_t                       io_awaddr;
  logic        [          7:0] io_awlen;
  logic        [          2:0] io_awsize;
  logic        [          1:0] io_awburst;
  logic        [          3:0] io_awqos;
  logic                        io_wvalid;
  logic        [  IoDataW-1:0] io_wdata;
  logic        [  IoStrbW-1:0] io_wstrb;
  logic                        io_wlast;
  logic                        io_bready;
  logic                        io_arvalid;
  logic        [    IoIdW-1:0] io_arid;
  addr_t                       io_araddr;
  logic        [          7:0] io_arlen;
  logic        [          2:0] io_arsize;
  logic        [          1:0] io_arburst;
  logic        [          3:0] io_arqos;
  logic                        io_rready;

  // flits an agent sends on purpose without a credit
  agent_mask_t                 req_forced;
  agent_mask_t                 rspi_forced;
  agent_mask_t                 dati_forced;

  assign io_noise = reset_noise && !rst_n;
  assign apb_bus.pready = apb_pready;
  assign apb_bus.prdata = apb_prdata;
  assign apb_bus.pslverr = apb_pslverr;
  assign apb_bus.irq = irq;

  nhn_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_flit_i     (req_flit),
      .req_credit_o   (req_credit),
      .snp_valid_o    (snp_valid),
      .snp_flit_o     (snp_flit),
      .snp_credit_i   (snp_credit),
      .rspi_valid_i   (rspi_valid),
      .rspi_flit_i    (rspi_flit),
      .rspi_credit_o  (rspi_credit),
      .rspo_valid_o   (rspo_valid),
      .rspo_flit_o    (rspo_flit),
      .rspo_credit_i  (rspo_credit),
      .dati_valid_i   (dati_valid),
      .dati_flit_i    (dati_flit),
      .dati_credit_o  (dati_credit),
      .dato_valid_o   (dato_valid),
      .dato_flit_o    (dato_flit),
      .dato_credit_i  (dato_credit),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .s_axi_awvalid_i(io_awvalid || io_noise),
      .s_axi_awready_o(io_awready),
      .s_axi_awid_i   (io_awid),
      .s_axi_awaddr_i (io_awaddr),
      .s_axi_awlen_i  (io_awlen),
      .s_axi_awsize_i (io_awsize),
      .s_axi_awburst_i(io_awburst),
      .s_axi_awqos_i  (io_awqos),
      .s_axi_wvalid_i (io_wvalid || io_noise),
      .s_axi_wready_o (io_wready),
      .s_axi_wdata_i  (io_wdata),
      .s_axi_wstrb_i  (io_wstrb),
      .s_axi_wlast_i  (io_wlast),
      .s_axi_bvalid_o (io_bvalid),
      .s_axi_bready_i (io_bready),
      .s_axi_bid_o    (io_bid),
      .s_axi_bresp_o  (io_bresp),
      .s_axi_arvalid_i(io_arvalid || io_noise),
      .s_axi_arready_o(io_arready),
      .s_axi_arid_i   (io_arid),
      .s_axi_araddr_i (io_araddr),
      .s_axi_arlen_i  (io_arlen),
      .s_axi_arsize_i (io_arsize),
      .s_axi_arburst_i(io_arburst),
      .s_axi_arqos_i  (io_arqos),
      .s_axi_rvalid_o (io_rvalid),
      .s_axi_rready_i (io_rready),
      .s_axi_rid_o    (io_rid),
      .s_axi_rdata_o  (io_rdata),
      .s_axi_rresp_o  (io_rresp),
      .s_axi_rlast_o  (io_rlast),
      .apb_psel_i     (apb_bus.psel),
      .apb_penable_i  (apb_bus.penable),
      .apb_pwrite_i   (apb_bus.pwrite),
      .apb_paddr_i    (apb_bus.paddr),
      .apb_pwdata_i   (apb_bus.pwdata),
      .apb_pstrb_i    (apb_bus.pstrb),
      .apb_pready_o   (apb_pready),
      .apb_prdata_o   (apb_prdata),
      .apb_pslverr_o  (apb_pslverr),
      .irq_o          (irq)
  );

  nhn_tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast)
  );

  // white-box views inside the home
  int unsigned                 peek_trk_free;
  int unsigned                 peek_trk_evict;
  int unsigned                 peek_pass;
  logic                        peek_evict_done;
  logic                        peek_evict_bounce;
  src_t                        peek_evict_src;
  logic        [          5:0] peek_err_valid;
  err_t        [          5:0] peek_err;

`ifdef NHN_GATE_LEVEL
  // A netlist keeps none of these names, so the gate-level build reads them as idle.
  // Its error reports are then seen only through the register unit and irq_o.
  assign peek_trk_free = NumTrackers;
  assign peek_trk_evict = 0;
  assign peek_pass = 0;
  assign peek_evict_done = 1'b0;
  assign peek_evict_bounce = 1'b0;
  assign peek_evict_src = '0;
  assign peek_err_valid = '0;
  assign peek_err = '0;
`else
  assign peek_trk_free = int'(u_dut.trk_free_count);
  assign peek_trk_evict = int'(u_dut.trk_evict_count);
  assign peek_pass = int'(u_dut.pipe_pass);
  assign peek_evict_done = u_dut.evict_done;
  assign peek_evict_bounce = u_dut.evict_bounce;
  assign peek_evict_src = u_dut.evict_done_src;
  assign peek_err_valid = {
    u_dut.mem_err_valid,
    u_dut.data_err_valid,
    u_dut.rsp_in_err_valid,
    u_dut.snp_err_valid,
    u_dut.trk_err_valid,
    u_dut.ingress_err_valid
  };
  assign peek_err = {
    u_dut.mem_err, u_dut.data_err, u_dut.rsp_in_err, u_dut.snp_err, u_dut.trk_err, u_dut.ingress_err
  };
`endif

  // free trackers peeked inside the home, as for the occupancy figures
  nhn_tb_retry_monitor u_retry_monitor (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cycle_i     (cycle),
      .req_valid_i (req_valid),
      .req_flit_i  (req_flit),
      .rspo_valid_i(rspo_valid),
      .rspo_flit_i (rspo_flit),
      .rspi_valid_i(rspi_valid),
      .rspi_flit_i (rspi_flit),
      .dato_valid_i(dato_valid),
      .dato_flit_i (dato_flit),
      .dati_valid_i(dati_valid),
      .dati_flit_i (dati_flit),
      .mem_ar_i    (arvalid && arready),
      .mem_arid_i  (arid),
      .io_ar_i     (io_arvalid && io_arready),
      .io_arid_i   (io_arid),
      .io_araddr_i (io_araddr),
      .io_arlen_i  (io_arlen),
      .io_arsize_i (io_arsize),
      .io_arqos_i  (io_arqos),
      .io_rlast_i  (io_rvalid && io_rready && io_rlast),
      .io_rid_i    (io_rid),
      .io_aw_i     (io_awvalid && io_awready),
      .io_awid_i   (io_awid),
      .io_awaddr_i (io_awaddr),
      .io_awlen_i  (io_awlen),
      .io_awsize_i (io_awsize),
      .io_awqos_i  (io_awqos),
      .io_b_i      (io_bvalid && io_bready),
      .io_bid_i    (io_bid),
      .reserve_write_i(apb_bus.psel && apb_bus.penable && apb_pready && apb_bus.pwrite &&
                       !apb_pslverr && apb_bus.paddr == nhn_tb_apb_pkg::RegClassReserve),
      .write_data_i(apb_bus.pwdata),
      .write_strobe_i(apb_bus.pstrb),
      .aging_write_i(apb_bus.psel && apb_bus.penable && apb_pready && apb_bus.pwrite &&
                     !apb_pslverr && apb_bus.paddr == nhn_tb_apb_pkg::RegAgingThreshold),
      .trk_free_i  (peek_trk_free)
  );

  // error reports are peeked inside the home, because the register unit is not built yet
  // occupancy sampled white-box from the top's internal counts
  always @(posedge clk) begin
    if (rst_n) begin
      stat_trk_busy_sum += longint'(NumTrackers) - longint'(peek_trk_free);
      stat_trk_evict_sum += longint'(peek_trk_evict);
      stat_pass_sum += longint'(peek_pass);
      if (peek_evict_done && peek_evict_bounce && (peek_evict_src < src_t'(NumAgents)))
        stat_evict_bounce[peek_evict_src]++;
    end
  end

  nhn_tb_err_monitor u_err_monitor (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .valid_i (peek_err_valid),
      .report_i(peek_err)
  );

  nhn_tb_env env;
  nhn_tb_io_tests tests;
  // home-side credit view of every channel
  int home_snp_credits[NumAgents];
  int home_rspo_credits[NumAgents];
  int home_dato_credits[NumAgents];
  int agent_req_credits[NumAgents];
  int agent_rspi_credits[NumAgents];
  int agent_dati_credits[NumAgents];

  // cycle step of the agent models
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (env != null) env.reset();
      foreach (home_snp_credits[a]) begin
        home_snp_credits[a]   = 0;
        home_rspo_credits[a]  = 0;
        home_dato_credits[a]  = 0;
        agent_req_credits[a]  = 0;
        agent_rspi_credits[a] = 0;
        agent_dati_credits[a] = 0;
      end
      req_valid <= '0;
      req_flit <= '0;
      rspi_valid <= '0;
      rspi_flit <= '0;
      dati_valid <= '0;
      dati_flit <= '0;
      req_forced <= '0;
      rspi_forced <= '0;
      dati_forced <= '0;
      snp_credit <= '0;
      rspo_credit <= '0;
      dato_credit <= '0;
      if (reset_noise) begin
        req_valid   <= '1;
        rspi_valid  <= '1;
        dati_valid  <= '1;
        snp_credit  <= '1;
        rspo_credit <= '1;
        dato_credit <= '1;
        for (int a = 0; a < NumAgents; a++) begin
          req_flit[a]  <= noise_req();
          rspi_flit[a] <= noise_rspi();
          dati_flit[a] <= noise_dati();
        end
      end
    end else if (env != null) begin
      now = cycle;
      for (int a = 0; a < NumAgents; a++) begin
        if (env.agents[a].disconnected) clear_credit_view(a);
        credit_view(a);
        env.agents[a].step(req_credit[a], snp_valid[a], snp_flit[a], rspi_credit[a], rspo_valid[a],
                           rspo_flit[a], dati_credit[a], dato_valid[a], dato_flit[a]);
        req_valid[a] <= env.agents[a].req_valid;
        req_flit[a] <= env.agents[a].req_flit;
        rspi_valid[a] <= env.agents[a].rspi_valid;
        rspi_flit[a] <= env.agents[a].rspi_flit;
        dati_valid[a] <= env.agents[a].dati_valid;
        dati_flit[a] <= env.agents[a].dati_flit;
        req_forced[a] <= env.agents[a].req_forced;
        rspi_forced[a] <= env.agents[a].rspi_forced;
        dati_forced[a] <= env.agents[a].dati_forced;
        snp_credit[a] <= env.agents[a].snp_credit;
        rspo_credit[a] <= env.agents[a].rspo_credit;
        dato_credit[a] <= env.agents[a].dato_credit;
      end
      if (tests != null) tests.traffic();
      env.check_touched();
      if (cycle % 64 == 0) env.check_all();
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // cycle step of the DMA master
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (io_master != null) io_master.reset();
      io_awvalid <= 1'b0;
      io_awid <= '0;
      io_awaddr <= '0;
      io_awlen <= '0;
      io_awsize <= '0;
      io_awburst <= '0;
      io_awqos <= '0;
      io_wvalid <= 1'b0;
      io_wdata <= '0;
      io_wstrb <= '0;
      io_wlast <= 1'b0;
      io_bready <= 1'b0;
      io_arvalid <= 1'b0;
      io_arid <= '0;
      io_araddr <= '0;
      io_arlen <= '0;
      io_arsize <= '0;
      io_arburst <= '0;
      io_arqos <= '0;
      io_rready <= 1'b0;
    end else if (io_master != null) begin
      now = cycle;
      io_master.step(io_awready, io_wready, io_bvalid, io_bid, io_bresp, io_arready, io_rvalid,
                     io_rid, io_rdata, io_rresp, io_rlast);
      io_awvalid <= io_master.awvalid;
      io_awid <= io_master.awid;
      io_awaddr <= io_master.awaddr;
      io_awlen <= io_master.awlen;
      io_awsize <= io_master.awsize;
      io_awburst <= io_master.awburst;
      io_awqos <= io_master.awqos;
      io_wvalid <= io_master.wvalid;
      io_wdata <= io_master.wdata;
      io_wstrb <= io_master.wstrb;
      io_wlast <= io_master.wlast;
      io_bready <= io_master.bready;
      io_arvalid <= io_master.arvalid;
      io_arid <= io_master.arid;
      io_araddr <= io_master.araddr;
      io_arlen <= io_master.arlen;
      io_arsize <= io_master.arsize;
      io_arburst <= io_master.arburst;
      io_arqos <= io_master.arqos;
      io_rready <= io_master.rready;
    end
  end

  // handshake rules at the I/O port
  property p_io_stable_r;
    @(posedge clk) disable iff (!rst_n) io_rvalid && !io_rready |=> io_rvalid && $stable(
        {io_rid, io_rdata, io_rresp, io_rlast}
    );
  endproperty
  property p_io_stable_b;
    @(posedge clk) disable iff (!rst_n) io_bvalid && !io_bready |=> io_bvalid && $stable(
        {io_bid, io_bresp}
    );
  endproperty
  property p_io_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {io_awready, io_wready, io_arready, io_bvalid, io_rvalid}
    ) && !(io_rvalid && $isunknown(
        {io_rid, io_rresp, io_rlast}
    )) && !(io_bvalid && $isunknown(
        {io_bid, io_bresp}
    ));
  endproperty

  a_io_stable_r :
  assert property (p_io_stable_r)
  else fail("I/O R changed while stalled");
  a_io_stable_b :
  assert property (p_io_stable_b)
  else fail("I/O B changed while stalled");
  a_io_known :
  assert property (p_io_known)
  else fail("unknown valid, ready or response at the I/O port");

  // well-formed flits, so that one taken in reset would draw a response
  function automatic req_flit_t noise_req();
    req_flit_t flit = '0;
    flit.opcode = ($urandom % 2) ? REQ_READ_SHARED : REQ_MAKE_INVALID;
    flit.addr = {line_t'({$urandom, $urandom}), LineOffW'(0)};
    flit.txn_id = txn_t'($urandom);
    flit.qos = class_t'($urandom);
    return flit;
  endfunction

  function automatic rspi_flit_t noise_rspi();
    rspi_flit_t flit = '0;
    flit.opcode = ($urandom % 2) ? RSPI_SNP_RESP : RSPI_COMP_ACK;
    flit.trk = trk_t'($urandom);
    flit.kept = CS_I;
    return flit;
  endfunction

  function automatic dati_flit_t noise_dati();
    dati_flit_t flit = '0;
    flit.opcode = ($urandom % 2) ? DATI_COPY_BACK : DATI_FWD_DATA;
    flit.trk = trk_t'($urandom);
    flit.fwd_agent = agent_t'($urandom);
    flit.fwd_txn_id = txn_t'($urandom);
    flit.grant = CS_S;
    flit.beat = 1'($urandom);
    flit.last = flit.beat;
    flit.data = {BeatW / 32{$urandom}};
    return flit;
  endfunction

  // stalls at the memory port
  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && !arready) stall("AR");
      if (awvalid && !awready) stall("AW");
      if (wvalid && !wready) stall("W");
      if (rvalid && !rready) stall("R");
      if (bvalid && !bready) stall("B");
    end
  end

  function automatic void clear_credit_view(int a);
    home_snp_credits[a]   = 0;
    home_rspo_credits[a]  = 0;
    home_dato_credits[a]  = 0;
    agent_req_credits[a]  = 0;
    agent_rspi_credits[a] = 0;
    agent_dati_credits[a] = 0;
  endfunction

  // credits given minus flits sent, per channel, never negative
  function automatic void credit_view(int a);
    home_snp_credits[a] += int'(snp_credit[a]) - int'(snp_valid[a]);
    home_rspo_credits[a] += int'(rspo_credit[a]) - int'(rspo_valid[a]);
    home_dato_credits[a] += int'(dato_credit[a]) - int'(dato_valid[a]);
    agent_req_credits[a] += int'(req_credit[a]) - int'(req_valid[a]) + int'(req_forced[a]);
    agent_rspi_credits[a] += int'(rspi_credit[a]) - int'(rspi_valid[a]) + int'(rspi_forced[a]);
    agent_dati_credits[a] += int'(dati_credit[a]) - int'(dati_valid[a]) + int'(dati_forced[a]);
    if (home_snp_credits[a] < 0 || home_rspo_credits[a] < 0 || home_dato_credits[a] < 0) begin
      fail($sformatf("home sent to agent %0d without credit", a));
    end
    if (agent_req_credits[a] < 0 || agent_rspi_credits[a] < 0 || agent_dati_credits[a] < 0) begin
      fail($sformatf("agent %0d sent without credit", a));
    end
  endfunction

  // nothing moves while the home is in reset
  bit ready_in_reset = 1'b0;
  always @(posedge clk) begin
    if (rst_n) ready_in_reset = 1'b0;
    if (!rst_n) begin
      if (req_credit != '0 || rspi_credit != '0 || dati_credit != '0)
        fail("credit returned during reset");
      if (snp_valid != '0 || rspo_valid != '0 || dato_valid != '0) fail("flit sent during reset");
      if (arvalid || awvalid || wvalid || bready && bvalid) fail("memory port active during reset");
      if (io_awready || io_wready || io_arready || io_bvalid || io_rvalid)
        fail("I/O port active during reset");
      if (reset_strict && (rready || bready) && !ready_in_reset) begin
        ready_in_reset = 1'b1;
        fail($sformatf("memory port ready high during reset (RREADY %0d BREADY %0d)", rready, bready
             ));
      end
    end
  end

  // handshake rules at the memory port
  property p_stable_ar;
    @(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
        araddr
    ) && $stable(
        arid
    );
  endproperty
  property p_stable_aw;
    @(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        awaddr
    ) && $stable(
        awid
    );
  endproperty
  property p_stable_w;
    @(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        wdata
    ) && $stable(
        wlast
    );
  endproperty
  property p_stable_r;
    @(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
        rdata
    ) && $stable(
        rid
    );
  endproperty
  property p_stable_b;
    @(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
        bid
    );
  endproperty
  property p_known_valids;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {
          arvalid,
          awvalid,
          wvalid,
          bready,
          rready,
          req_credit,
          snp_valid,
          rspi_credit,
          rspo_valid,
          dati_credit,
          dato_valid
        }
    );
  endproperty

  a_stable_ar :
  assert property (p_stable_ar)
  else fail("AR changed while stalled");
  a_stable_aw :
  assert property (p_stable_aw)
  else fail("AW changed while stalled");
  a_stable_w :
  assert property (p_stable_w)
  else fail("W changed while stalled");
  a_stable_r :
  assert property (p_stable_r)
  else fail("memory model R changed while stalled");
  a_stable_b :
  assert property (p_stable_b)
  else fail("memory model B changed while stalled");
  a_known_valids :
  assert property (p_known_valids)
  else fail("unknown valid or credit at a port");

  // test sequencing and the watchdog
  initial begin
    string name;
    int unsigned seed;
    int unsigned limit;
    // a falling edge at time 1 applies the asynchronous reset before the first clock edge
    ctrl.rst_n = 1'b1;
    #1 ctrl.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    verbose = $test$plusargs("VERBOSE");
    nhn_tb_apb_pkg::apb_vif = apb_bus;
    nhn_tb_apb_pkg::apb_idle();
    void'($urandom(seed));
    env   = new();
    io_master = new(env.model);
    tests = new(ctrl, env, name);
    limit = tests.cycle_limit();
    fork
      begin
        repeat (limit) @(posedge clk);
        fail($sformatf("watchdog: test still running after %0d cycles", limit));
        tests.finish_report();
      end
    join_none
    tests.execute();
  end

endmodule
