`include "nhn_assert.svh"

module nhn_io_port
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_io_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   init_done_i,
    // AXI4 subordinate
    input  logic                   s_axi_awvalid_i,
    output logic                   s_axi_awready_o,
    input  logic       [IoIdW-1:0] s_axi_awid_i,
    input  addr_t                  s_axi_awaddr_i,
    input  logic       [      7:0] s_axi_awlen_i,
    input  logic       [      2:0] s_axi_awsize_i,
    input  logic       [      1:0] s_axi_awburst_i,
    input  logic       [      3:0] s_axi_awqos_i,
    input  logic                   s_axi_wvalid_i,
    output logic                   s_axi_wready_o,
    input  io_data_t               s_axi_wdata_i,
    input  io_strb_t               s_axi_wstrb_i,
    input  logic                   s_axi_wlast_i,
    output logic                   s_axi_bvalid_o,
    input  logic                   s_axi_bready_i,
    output logic       [IoIdW-1:0] s_axi_bid_o,
    output logic       [      1:0] s_axi_bresp_o,
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    input  logic       [IoIdW-1:0] s_axi_arid_i,
    input  addr_t                  s_axi_araddr_i,
    input  logic       [      7:0] s_axi_arlen_i,
    input  logic       [      2:0] s_axi_arsize_i,
    input  logic       [      1:0] s_axi_arburst_i,
    input  logic       [      3:0] s_axi_arqos_i,
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,
    output logic       [IoIdW-1:0] s_axi_rid_o,
    output io_data_t               s_axi_rdata_o,
    output logic       [      1:0] s_axi_rresp_o,
    output logic                   s_axi_rlast_o,
    // line operations into the ingress
    output logic                   io_req_valid_o,
    output req_t                   io_req_o,
    input  logic                   io_req_credit_i,
    // home side
    input  logic                   io_wd_rd_i,
    input  slot_t                  io_wd_slot_i,
    input  logic                   io_wd_beat_i,
    output beat_t                  io_wd_data_o,
    output beat_strb_t             io_wd_strb_o,
    input  logic                   io_rdata_valid_i,
    input  io_rdata_t              io_rdata_i,
    input  logic                   io_wdone_valid_i,
    input  io_wdone_t              io_wdone_i
);

  logic                       accept_en_q;

  // read lines
  logic                       run_valid;
  io_run_t                    run;
  logic                       rd_burst_done;

  // write lines
  logic                       wr_alloc;
  logic                       wr_demand;
  io_wbeat_t                  wbeat;
  logic                       wline_valid;
  io_wline_t                  wline;

  // slots
  logic                       rd_alloc_ok;
  slot_t                      rd_slot;
  logic                       wr_alloc_ok;
  slot_t                      wr_slot;
  logic                       rd_hold;
  logic                       wr_hold;
  logic                       wr_full;
  slot_mask_t                 r_cand;
  slot_mask_t                 r_older        [NumIoSlots];
  io_rinfo_t                  r_info         [NumIoSlots];
  slot_mask_t                 r_err;
  io_data_t                   r_data         [NumIoSlots] [IoQuarters];
  logic                       r_free;
  slot_t                      r_free_slot;

  // issue
  logic       [IoCreditW-1:0] credit_q;
  logic                       rd_ready;
  logic                       wr_ready;
  logic                       rd_go;
  logic                       wr_go;
  logic                       req_go;
  slot_t                      issue_slot;
  logic                       prefer_write_q;
  logic                       req_valid_q;
  req_t                       req_q;

  // AXI transfers start the cycle after the SF walk ends, with the agents' first credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= init_done_i;
    end
  end

  nhn_io_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_en_i    (accept_en_q),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arqos_i  (s_axi_arqos_i),
      .run_valid_o    (run_valid),
      .run_o          (run),
      .run_take_i     (rd_go),
      .burst_done_i   (rd_burst_done)
  );

  nhn_io_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_en_i    (accept_en_q),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awqos_i  (s_axi_awqos_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .slot_demand_o  (wr_demand),
      .alloc_ok_i     (wr_alloc_ok),
      .alloc_slot_i   (wr_slot),
      .alloc_o        (wr_alloc),
      .wbeat_o        (wbeat),
      .wline_valid_o  (wline_valid),
      .wline_o        (wline),
      .wline_pop_i    (wr_go),
      .wdone_valid_i  (io_wdone_valid_i),
      .wdone_i        (io_wdone_i)
  );

  nhn_io_slots u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_demand_i     (run_valid),
      .wr_demand_i     (wr_demand),
      .rd_alloc_ok_o   (rd_alloc_ok),
      .rd_slot_o       (rd_slot),
      .wr_alloc_ok_o   (wr_alloc_ok),
      .wr_slot_o       (wr_slot),
      .rd_issue_i      (rd_go),
      .rd_run_i        (run),
      .wr_issue_i      (wr_go),
      .wr_line_i       (wline),
      .rd_hold_o       (rd_hold),
      .wr_hold_o       (wr_hold),
      .wr_full_o       (wr_full),
      .wr_alloc_i      (wr_alloc),
      .wbeat_i         (wbeat),
      .io_wd_rd_i      (io_wd_rd_i),
      .io_wd_slot_i    (io_wd_slot_i),
      .io_wd_beat_i    (io_wd_beat_i),
      .io_wd_data_o    (io_wd_data_o),
      .io_wd_strb_o    (io_wd_strb_o),
      .io_rdata_valid_i(io_rdata_valid_i),
      .io_rdata_i      (io_rdata_i),
      .io_wdone_valid_i(io_wdone_valid_i),
      .io_wdone_i      (io_wdone_i),
      .r_cand_o        (r_cand),
      .r_older_o       (r_older),
      .r_info_o        (r_info),
      .r_err_o         (r_err),
      .r_data_o        (r_data),
      .r_free_i        (r_free),
      .r_free_slot_i   (r_free_slot)
  );

  nhn_io_r u_r (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_i        (r_cand),
      .older_i       (r_older),
      .info_i        (r_info),
      .err_i         (r_err),
      .data_i        (r_data),
      .free_o        (r_free),
      .free_slot_o   (r_free_slot),
      .burst_done_o  (rd_burst_done),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i),
      .s_axi_rid_o   (s_axi_rid_o),
      .s_axi_rdata_o (s_axi_rdata_o),
      .s_axi_rresp_o (s_axi_rresp_o),
      .s_axi_rlast_o (s_axi_rlast_o)
  );

  // one line operation per cycle; a read burst not served takes a slot but no credit
  assign rd_ready = run_valid && rd_alloc_ok && (run.bad || ((credit_q != '0) && !rd_hold));
  assign wr_ready = wline_valid && (credit_q != '0) && !wr_hold;
  assign wr_go = wr_ready && (!rd_ready || prefer_write_q);
  assign rd_go = rd_ready && !wr_go;
  assign req_go = wr_go || (rd_go && !run.bad);
  assign issue_slot = wr_go ? wline.slot : rd_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q       <= '0;
      prefer_write_q <= 1'b0;
      req_valid_q    <= 1'b0;
      req_q          <= '0;
    end else begin
      credit_q    <= credit_q + IoCreditW'(io_req_credit_i) - IoCreditW'(req_go);
      req_valid_q <= req_go;
      if (rd_ready && wr_ready) begin
        prefer_write_q <= !wr_go;
      end
      if (req_go) begin
        req_q.opcode  <= wr_go ? (wr_full ? REQ_IO_WRITE_FULL : REQ_IO_WRITE_PARTIAL) : REQ_IO_READ;
        req_q.addr    <= {wr_go ? wline.line : run.line, LineOffW'(0)};
        req_q.src     <= src_t'(IoSrc);
        req_q.txn_id  <= txn_t'(issue_slot);
        req_q.qos     <= wr_go ? wline.qos : run.qos;
        req_q.granted <= 1'b0;
      end
    end
  end

  assign io_req_valid_o = req_valid_q;
  assign io_req_o = req_q;

  // WLAST is implied by AWLEN
  logic unused_wlast;
  assign unused_wlast = s_axi_wlast_i;

  `NHN_ASSERT_NEVER(a_io_credit_over, credit_q > IoCreditW'(IoReqCredits))
  `NHN_ASSERT_NEVER(a_io_req_without_credit, req_go && (credit_q == '0))
  `NHN_ASSERT_NEVER(a_io_accept_before_init,
                    (s_axi_arready_o || s_axi_awready_o || s_axi_wready_o) && !accept_en_q)
  `NHN_ASSERT_NEVER(a_io_one_issue, rd_go && wr_go)
  `NHN_ASSERT_KNOWN(a_io_req_valid_known, io_req_valid_o)
  `NHN_ASSERT_KNOWN(a_io_axi_valid_known, {s_axi_rvalid_o, s_axi_bvalid_o, s_axi_arready_o,
                                           s_axi_awready_o, s_axi_wready_o})

endmodule
