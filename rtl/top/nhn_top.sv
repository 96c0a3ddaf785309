`include "nhn_assert.svh"

module nhn_top
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_ctrl_pkg::*;
  import nhn_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // caching agents: REQ
    input  agent_mask_t                 req_valid_i,
    input  req_flit_t   [NumAgents-1:0] req_flit_i,
    output agent_mask_t                 req_credit_o,
    // caching agents: SNP
    output agent_mask_t                 snp_valid_o,
    output snp_flit_t   [NumAgents-1:0] snp_flit_o,
    input  agent_mask_t                 snp_credit_i,
    // caching agents: RSP_IN
    input  agent_mask_t                 rspi_valid_i,
    input  rspi_flit_t  [NumAgents-1:0] rspi_flit_i,
    output agent_mask_t                 rspi_credit_o,
    // caching agents: RSP_OUT
    output agent_mask_t                 rspo_valid_o,
    output rspo_flit_t  [NumAgents-1:0] rspo_flit_o,
    input  agent_mask_t                 rspo_credit_i,
    // caching agents: DAT_IN
    input  agent_mask_t                 dati_valid_i,
    input  dati_flit_t  [NumAgents-1:0] dati_flit_i,
    output agent_mask_t                 dati_credit_o,
    // caching agents: DAT_OUT
    output agent_mask_t                 dato_valid_o,
    output dato_flit_t  [NumAgents-1:0] dato_flit_o,
    input  agent_mask_t                 dato_credit_i,

    // AXI4 manager to memory
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic  [  AxiIdW-1:0] m_axi_awid_o,
    output addr_t                m_axi_awaddr_o,
    output logic  [         7:0] m_axi_awlen_o,
    output logic  [         2:0] m_axi_awsize_o,
    output logic  [         1:0] m_axi_awburst_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    output logic  [AxiDataW-1:0] m_axi_wdata_o,
    output logic  [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    input  logic  [  AxiIdW-1:0] m_axi_bid_i,
    input  logic  [         1:0] m_axi_bresp_i,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    output logic  [  AxiIdW-1:0] m_axi_arid_o,
    output addr_t                m_axi_araddr_o,
    output logic  [         7:0] m_axi_arlen_o,
    output logic  [         2:0] m_axi_arsize_o,
    output logic  [         1:0] m_axi_arburst_o,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,
    input  logic  [  AxiIdW-1:0] m_axi_rid_i,
    input  logic  [AxiDataW-1:0] m_axi_rdata_i,
    input  logic  [         1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,

    // AXI4 I/O-coherent subordinate
    input  logic                s_axi_awvalid_i,
    output logic                s_axi_awready_o,
    input  logic  [  IoIdW-1:0] s_axi_awid_i,
    input  addr_t               s_axi_awaddr_i,
    input  logic  [        7:0] s_axi_awlen_i,
    input  logic  [        2:0] s_axi_awsize_i,
    input  logic  [        1:0] s_axi_awburst_i,
    input  logic  [        3:0] s_axi_awqos_i,
    input  logic                s_axi_wvalid_i,
    output logic                s_axi_wready_o,
    input  logic  [IoDataW-1:0] s_axi_wdata_i,
    input  logic  [IoStrbW-1:0] s_axi_wstrb_i,
    input  logic                s_axi_wlast_i,
    output logic                s_axi_bvalid_o,
    input  logic                s_axi_bready_i,
    output logic  [  IoIdW-1:0] s_axi_bid_o,
    output logic  [        1:0] s_axi_bresp_o,
    input  logic                s_axi_arvalid_i,
    output logic                s_axi_arready_o,
    input  logic  [  IoIdW-1:0] s_axi_arid_i,
    input  addr_t               s_axi_araddr_i,
    input  logic  [        7:0] s_axi_arlen_i,
    input  logic  [        2:0] s_axi_arsize_i,
    input  logic  [        1:0] s_axi_arburst_i,
    input  logic  [        3:0] s_axi_arqos_i,
    output logic                s_axi_rvalid_o,
    input  logic                s_axi_rready_i,
    output logic  [  IoIdW-1:0] s_axi_rid_o,
    output logic  [IoDataW-1:0] s_axi_rdata_o,
    output logic  [        1:0] s_axi_rresp_o,
    output logic                s_axi_rlast_o,

    // APB registers
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    output logic                  apb_pready_o,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,
    output logic                  irq_o
);

  // configuration checks
  `NHN_STATIC_ASSERT(g_reserve_check, EvictReserve + NumClasses * ClassReserveDefault < NumTrackers,
                     "eviction reserve plus class reservations must be below the tracker count")
  `NHN_STATIC_ASSERT(g_arid_check, NumTrackers <= (1 << AxiIdW), "the tracker index must fit ARID")
  `NHN_STATIC_ASSERT(g_awid_check, NumWriteTrack <= (1 << AxiIdW),
                     "the write-tracking index must fit AWID")
  `NHN_STATIC_ASSERT(g_rows_check, SfRows <= 2048, "a bank row must fit one SF macro")

  // control
  agent_mask_t                           port_connected;
  agent_mask_t                           req_open;
  agent_mask_t                           snoop_connected;
  agent_mask_t                           ingress_busy;
  agent_mask_t                           rsp_out_busy;
  logic        [ NumClasses-1:0][TrkW:0] class_reserve;
  logic        [ NumClasses-1:0][   7:0] aging_threshold;
  logic                                  walk_valid;
  set_t                                  walk_set;
  agent_mask_t                           walk_remove;
  agent_mask_t                           walk_absent;
  logic                                  walk_ready;
  src_t        [NumTrackers-1:0]         trk_src;

  // ingress to pipeline
  logic                                  new_valid;
  req_t                                  new_req;
  logic        [   ReqSlotW-1:0]         new_slot;
  logic                                  new_needs_trk;
  logic                                  retry_rsp_valid;
  rspo_req_t                             retry_rsp;
  agent_mask_t                           retry_rsp_room;
  agent_mask_t                           retry_sent;
  class_t      [  NumAgents-1:0]         retry_sent_class;
  logic                                  grant_rsp_valid;
  rspo_req_t                             grant_rsp;
  agent_mask_t                           grant_rsp_room;
  logic                                  new_ready;
  logic        [    SfBanks-1:0]         sf_bank_busy;
  logic                                  evict_done;
  src_t                                  evict_done_src;
  logic        [   ReqSlotW-1:0]         evict_done_slot;
  logic                                  evict_bounce;
  logic                                  evict_comp_valid;
  rspo_req_t                             evict_comp;
  agent_mask_t                           evict_comp_sent;
  logic                                  refuse;
  src_t                                  refuse_src;
  addr_t                                 refuse_addr;

  // tracker view and events
  logic                                  init_done;
  trk_mask_t                             trk_busy;
  trk_mask_t                             trk_entry_busy;
  trk_mask_t                             trk_evict;
  line_t       [NumTrackers-1:0]         trk_line;
  trk_mask_t                             trk_way_valid;
  way_t        [NumTrackers-1:0]         trk_way;
  trk_mask_t                             trk_has_succ;
  trk_mask_t                             trk_free;
  trk_mask_t                             trk_open;
  trk_mask_t                             trk_ack_wait;
  agent_mask_t                           ack_held;
  trk_route_t  [NumTrackers-1:0]         trk_route;
  logic        [         TrkW:0]         trk_free_count;
  logic        [ NumClasses-1:0][TrkW:0] trk_class_count;
  logic        [         TrkW:0]         trk_evict_count;
  logic        [         TrkW:0]         trk_drain_count;
  logic                                  trk_late_take;

  logic                                  reent_valid;
  trk_t                                  reent_trk;
  pipe_kind_e                            reent_kind;
  req_t                                  reent_req;
  logic                                  reent_ready;
  logic                                  alloc_valid;
  trk_t                                  alloc_trk;
  req_t                                  alloc_req;
  logic                                  act_valid;
  pipe_act_t                             act;
  logic                                  pipe_pass;

  // memory reads and writes
  logic                                  p3_ar_valid;
  trk_t                                  p3_ar_trk;
  line_t                                 p3_ar_line;
  logic                                  p4_ar_valid;
  trk_t                                  p4_ar_trk;
  logic                                  trk_ar_valid;
  trk_t                                  trk_ar_trk;
  logic                                  trk_ar_ready;
  logic                                  wr_valid;
  wr_req_t                               wr_req;
  logic                                  wr_ready;
  logic                                  wbuf_rd;
  dbuf_t                                 wbuf_rd_idx;
  logic                                  wbuf_rd_beat;
  beat_t                                 wbuf_rd_data;
  logic                                  wbuf_release;
  dbuf_t                                 wbuf_release_idx;
  logic        [          WtW:0]         wt_count;

  // snoops
  logic                                  p4_snp_valid;
  snp_req_t                              p4_snp;
  logic                                  trk_snp_valid;
  snp_req_t                              trk_snp;
  logic                                  trk_snp_ready;
  trk_mask_t                             snp_done;
  trk_mask_t                             snp_unissued;
  snp_sum_t    [NumTrackers-1:0]         snp_sum;
  agent_mask_t                           snp_owed;
  logic        [   RspLanes-1:0]         snp_rsp_valid;
  logic        [   RspLanes-1:0]         ack_valid;
  rsp_lane_t   [   RspLanes-1:0]         rsp_lane;

  // responses
  logic                                  trk_rsp_valid;
  rspo_req_t                             trk_rsp;
  logic                                  trk_rsp_ready;

  // data
  trk_mask_t                             dat_done;
  trk_mask_t                             dat_write;
  trk_mask_t                             rd_done;
  trk_mask_t                             rd_err;
  logic                                  dbuf_avail;
  dbuf_t                                 dbuf_next;
  logic                                  p4_dbuf_alloc;
  logic                                  trk_dbuf_req;
  logic                                  trk_dbuf_gnt;
  dbuf_t                                 trk_dbuf_idx;
  logic                                  trk_dbuf_release;
  dbuf_t                                 trk_dbuf_release_idx;
  logic        [        DbufW:0]         dbuf_count;
  trk_mask_t                             opd_done;

  // atomics
  logic                                  alu_valid;
  alu_req_t                              alu_req;
  logic                                  alu_ready;
  trk_mask_t                             alu_done;
  logic                                  cdata_valid;
  cdata_req_t                            cdata_req;
  logic                                  cdata_ready;

  // home side of the I/O line operations
  logic                                  io_wd_rd;
  slot_t                                 io_wd_slot;
  logic                                  io_wd_beat;
  beat_t                                 io_wd_data;
  beat_strb_t                            io_wd_strb;
  logic                                  io_rdata_valid;
  io_rdata_t                             io_rdata;
  logic                                  io_wdone_valid;
  io_wdone_t                             io_wdone;
  logic                                  trk_wdone_valid;
  io_wdone_t                             trk_wdone;
  logic                                  trk_wdone_ready;

  // errors
  logic                                  ingress_err_valid;
  err_t                                  ingress_err;
  err_num_t                              ingress_err_num;
  agent_mask_t                           ingress_grant_busy;
  agent_mask_t                           ingress_req_busy;
  logic                                  trk_err_valid;
  err_t                                  trk_err;
  err_num_t                              trk_err_num;
  logic                                  snp_err_valid;
  err_t                                  snp_err;
  err_num_t                              snp_err_num;
  logic                                  rsp_in_err_valid;
  err_t                                  rsp_in_err;
  err_num_t                              rsp_in_err_num;
  logic                                  data_err_valid;
  err_t                                  data_err;
  err_num_t                              data_err_num;
  logic                                  mem_err_valid;
  err_t                                  mem_err;
  err_num_t                              mem_err_num;
  logic        [NumErrUnits-1:0]         unit_err_valid;
  err_t        [NumErrUnits-1:0]         unit_err;
  err_num_t    [NumErrUnits-1:0]         unit_err_num;

  // I/O line operations between the port and the home
  logic                                  io_req_valid;
  req_t                                  io_req;
  logic                                  io_req_credit;

  nhn_ingress u_ingress (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done),
      .connected_i       (port_connected),
      .req_open_i        (req_open),
      .req_valid_i       (req_valid_i),
      .req_flit_i        (req_flit_i),
      .req_credit_o      (req_credit_o),
      .io_req_valid_i    (io_req_valid),
      .io_req_i          (io_req),
      .io_req_credit_o   (io_req_credit),
      .new_valid_o       (new_valid),
      .new_req_o         (new_req),
      .new_slot_o        (new_slot),
      .new_needs_trk_o   (new_needs_trk),
      .new_ready_i       (new_ready),
      .sf_bank_busy_i    (sf_bank_busy),
      .evict_done_i      (evict_done),
      .evict_done_src_i  (evict_done_src),
      .evict_done_slot_i (evict_done_slot),
      .evict_bounce_i    (evict_bounce),
      .evict_comp_valid_i(evict_comp_valid),
      .evict_comp_agent_i(evict_comp.agent),
      .evict_comp_sent_i (evict_comp_sent),
      .refuse_i          (refuse),
      .refuse_src_i      (refuse_src),
      .refuse_addr_i     (refuse_addr),
      .retry_rsp_valid_o (retry_rsp_valid),
      .retry_rsp_o       (retry_rsp),
      .retry_rsp_room_i  (retry_rsp_room),
      .retry_sent_i      (retry_sent),
      .retry_sent_class_i(retry_sent_class),
      .grant_rsp_valid_o (grant_rsp_valid),
      .grant_rsp_o       (grant_rsp),
      .grant_rsp_room_i  (grant_rsp_room),
      .trk_free_count_i  (trk_free_count),
      .trk_class_count_i (trk_class_count),
      .trk_evict_count_i (trk_evict_count),
      .trk_drain_count_i (trk_drain_count),
      .trk_late_take_i   (trk_late_take),
      .class_reserve_i   (class_reserve),
      .aging_threshold_i (aging_threshold),
      .grant_busy_o      (ingress_grant_busy),
      .req_busy_o        (ingress_req_busy),
      .err_valid_o       (ingress_err_valid),
      .err_o             (ingress_err),
      .err_num_o         (ingress_err_num)
  );

  nhn_req_pipe u_req_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .connected_i       (snoop_connected),
      .walk_valid_i      (walk_valid),
      .walk_set_i        (walk_set),
      .walk_remove_i     (walk_remove),
      .walk_absent_i     (walk_absent),
      .walk_ready_o      (walk_ready),
      .new_valid_i       (new_valid),
      .new_req_i         (new_req),
      .new_slot_i        (new_slot),
      .new_needs_trk_i   (new_needs_trk),
      .new_ready_o       (new_ready),
      .sf_bank_busy_o    (sf_bank_busy),
      .reent_valid_i     (reent_valid),
      .reent_trk_i       (reent_trk),
      .reent_kind_i      (reent_kind),
      .reent_req_i       (reent_req),
      .reent_ready_o     (reent_ready),
      .trk_busy_i        (trk_busy),
      .trk_entry_busy_i  (trk_entry_busy),
      .trk_evict_i       (trk_evict),
      .alloc_valid_o     (alloc_valid),
      .alloc_trk_o       (alloc_trk),
      .alloc_req_o       (alloc_req),
      .trk_line_i        (trk_line),
      .trk_way_valid_i   (trk_way_valid),
      .trk_way_i         (trk_way),
      .trk_has_succ_i    (trk_has_succ),
      .trk_free_i        (trk_free),
      .trk_src_i         (trk_src),
      .trk_open_i        (trk_open),
      .trk_ack_wait_i    (trk_ack_wait),
      .ack_held_i        (ack_held),
      .evict_comp_sent_i (evict_comp_sent),
      .dbuf_avail_i      (dbuf_avail),
      .dbuf_next_i       (dbuf_next),
      .dbuf_alloc_o      (p4_dbuf_alloc),
      .act_valid_o       (act_valid),
      .act_o             (act),
      .ar_valid_o        (p4_ar_valid),
      .ar_trk_o          (p4_ar_trk),
      .p3_ar_valid_o     (p3_ar_valid),
      .p3_ar_trk_o       (p3_ar_trk),
      .p3_ar_line_o      (p3_ar_line),
      .snp_valid_o       (p4_snp_valid),
      .snp_o             (p4_snp),
      .evict_comp_valid_o(evict_comp_valid),
      .evict_comp_o      (evict_comp),
      .evict_done_o      (evict_done),
      .evict_done_src_o  (evict_done_src),
      .evict_done_slot_o (evict_done_slot),
      .evict_bounce_o    (evict_bounce),
      .refuse_o          (refuse),
      .refuse_src_o      (refuse_src),
      .refuse_addr_o     (refuse_addr),
      .pass_o            (pipe_pass)
  );

  nhn_trackers u_trackers (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid),
      .alloc_trk_i       (alloc_trk),
      .alloc_req_i       (alloc_req),
      .act_valid_i       (act_valid),
      .act_i             (act),
      .trk_busy_o        (trk_busy),
      .trk_entry_busy_o  (trk_entry_busy),
      .trk_evict_o       (trk_evict),
      .trk_line_o        (trk_line),
      .trk_way_valid_o   (trk_way_valid),
      .trk_way_o         (trk_way),
      .trk_has_succ_o    (trk_has_succ),
      .trk_free_o        (trk_free),
      .trk_open_o        (trk_open),
      .trk_ack_wait_o    (trk_ack_wait),
      .trk_route_o       (trk_route),
      .free_count_o      (trk_free_count),
      .class_count_o     (trk_class_count),
      .evict_count_o     (trk_evict_count),
      .drain_count_o     (trk_drain_count),
      .late_take_o       (trk_late_take),
      .reent_valid_o     (reent_valid),
      .reent_trk_o       (reent_trk),
      .reent_kind_o      (reent_kind),
      .reent_req_o       (reent_req),
      .reent_ready_i     (reent_ready),
      .ar_valid_o        (trk_ar_valid),
      .ar_trk_o          (trk_ar_trk),
      .ar_ready_i        (trk_ar_ready),
      .wr_valid_o        (wr_valid),
      .wr_o              (wr_req),
      .wr_ready_i        (wr_ready),
      .snp_valid_o       (trk_snp_valid),
      .snp_o             (trk_snp),
      .snp_ready_i       (trk_snp_ready),
      .rsp_valid_o       (trk_rsp_valid),
      .rsp_o             (trk_rsp),
      .rsp_ready_i       (trk_rsp_ready),
      .dbuf_req_o        (trk_dbuf_req),
      .dbuf_gnt_i        (trk_dbuf_gnt),
      .dbuf_idx_i        (trk_dbuf_idx),
      .dbuf_release_o    (trk_dbuf_release),
      .dbuf_release_idx_o(trk_dbuf_release_idx),
      .alu_valid_o       (alu_valid),
      .alu_o             (alu_req),
      .alu_ready_i       (alu_ready),
      .cdata_valid_o     (cdata_valid),
      .cdata_o           (cdata_req),
      .cdata_ready_i     (cdata_ready),
      .wdone_valid_o     (trk_wdone_valid),
      .wdone_o           (trk_wdone),
      .wdone_ready_i     (trk_wdone_ready),
      .snp_done_i        (snp_done),
      .snp_sum_i         (snp_sum),
      .snp_unissued_i    (snp_unissued),
      .ack_valid_i       (ack_valid),
      .ack_lane_i        (rsp_lane),
      .dat_done_i        (dat_done),
      .dat_write_i       (dat_write),
      .rd_done_i         (rd_done),
      .rd_err_i          (rd_err),
      .opd_done_i        (opd_done),
      .alu_done_i        (alu_done),
      .err_valid_o       (trk_err_valid),
      .err_o             (trk_err),
      .err_num_o         (trk_err_num)
  );

  nhn_snoop u_snoop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done),
      .connected_i     (snoop_connected),
      .port_connected_i(port_connected),
      .trk_busy_i      (trk_busy),
      .trk_line_i      (trk_line),
      .p4_snp_valid_i  (p4_snp_valid),
      .p4_snp_i        (p4_snp),
      .trk_snp_valid_i (trk_snp_valid),
      .trk_snp_i       (trk_snp),
      .trk_snp_ready_o (trk_snp_ready),
      .snp_valid_o     (snp_valid_o),
      .snp_flit_o      (snp_flit_o),
      .snp_credit_i    (snp_credit_i),
      .rsp_valid_i     (snp_rsp_valid),
      .rsp_lane_i      (rsp_lane),
      .snp_done_o      (snp_done),
      .snp_sum_o       (snp_sum),
      .snp_unissued_o  (snp_unissued),
      .snp_owed_o      (snp_owed),
      .err_valid_o     (snp_err_valid),
      .err_o           (snp_err),
      .err_num_o       (snp_err_num)
  );

  nhn_rsp_in u_rsp_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done),
      .connected_i    (port_connected),
      .rspi_valid_i   (rspi_valid_i),
      .rspi_flit_i    (rspi_flit_i),
      .rspi_credit_o  (rspi_credit_o),
      .snp_rsp_valid_o(snp_rsp_valid),
      .ack_valid_o    (ack_valid),
      .lane_o         (rsp_lane),
      .ack_held_o     (ack_held),
      .err_valid_o    (rsp_in_err_valid),
      .err_o          (rsp_in_err),
      .err_num_o      (rsp_in_err_num)
  );

  nhn_rsp_out u_rsp_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done),
      .connected_i       (port_connected),
      .trk_rsp_valid_i   (trk_rsp_valid),
      .trk_rsp_i         (trk_rsp),
      .trk_rsp_ready_o   (trk_rsp_ready),
      .evict_comp_valid_i(evict_comp_valid),
      .evict_comp_i      (evict_comp),
      .evict_comp_sent_o (evict_comp_sent),
      .retry_rsp_valid_i (retry_rsp_valid),
      .retry_rsp_i       (retry_rsp),
      .retry_rsp_room_o  (retry_rsp_room),
      .retry_sent_o      (retry_sent),
      .retry_sent_class_o(retry_sent_class),
      .grant_rsp_valid_i (grant_rsp_valid),
      .grant_rsp_i       (grant_rsp),
      .grant_rsp_room_o  (grant_rsp_room),
      .rspo_valid_o      (rspo_valid_o),
      .rspo_flit_o       (rspo_flit_o),
      .rspo_credit_i     (rspo_credit_i),
      .busy_o            (rsp_out_busy)
  );

  nhn_data_path u_data_path (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .init_done_i           (init_done),
      .connected_i           (port_connected),
      .dati_valid_i          (dati_valid_i),
      .dati_flit_i           (dati_flit_i),
      .dati_credit_o         (dati_credit_o),
      .dato_valid_o          (dato_valid_o),
      .dato_flit_o           (dato_flit_o),
      .dato_credit_i         (dato_credit_i),
      .m_axi_rvalid_i        (m_axi_rvalid_i),
      .m_axi_rready_o        (m_axi_rready_o),
      .m_axi_rid_i           (m_axi_rid_i),
      .m_axi_rdata_i         (m_axi_rdata_i),
      .m_axi_rresp_i         (m_axi_rresp_i),
      .m_axi_rlast_i         (m_axi_rlast_i),
      .trk_busy_i            (trk_busy),
      .trk_route_i           (trk_route),
      .dat_done_o            (dat_done),
      .dat_write_o           (dat_write),
      .rd_done_o             (rd_done),
      .rd_err_o              (rd_err),
      .opd_done_o            (opd_done),
      .alu_valid_i           (alu_valid),
      .alu_i                 (alu_req),
      .alu_ready_o           (alu_ready),
      .alu_done_o            (alu_done),
      .cdata_valid_i         (cdata_valid),
      .cdata_i               (cdata_req),
      .cdata_ready_o         (cdata_ready),
      .io_rdata_valid_o      (io_rdata_valid),
      .io_rdata_o            (io_rdata),
      .dbuf_avail_o          (dbuf_avail),
      .dbuf_next_o           (dbuf_next),
      .p4_dbuf_alloc_i       (p4_dbuf_alloc),
      .trk_dbuf_req_i        (trk_dbuf_req),
      .trk_dbuf_gnt_o        (trk_dbuf_gnt),
      .trk_dbuf_idx_o        (trk_dbuf_idx),
      .trk_dbuf_release_i    (trk_dbuf_release),
      .trk_dbuf_release_idx_i(trk_dbuf_release_idx),
      .wbuf_rd_i             (wbuf_rd),
      .wbuf_rd_idx_i         (wbuf_rd_idx),
      .wbuf_rd_beat_i        (wbuf_rd_beat),
      .wbuf_rd_data_o        (wbuf_rd_data),
      .wbuf_release_i        (wbuf_release),
      .wbuf_release_idx_i    (wbuf_release_idx),
      .dbuf_count_o          (dbuf_count),
      .err_valid_o           (data_err_valid),
      .err_o                 (data_err),
      .err_num_o             (data_err_num)
  );

  nhn_mem_port u_mem_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .trk_line_i        (trk_line),
      .p3_ar_valid_i     (p3_ar_valid),
      .p3_ar_trk_i       (p3_ar_trk),
      .p3_ar_line_i      (p3_ar_line),
      .p4_ar_valid_i     (p4_ar_valid),
      .p4_ar_trk_i       (p4_ar_trk),
      .trk_ar_valid_i    (trk_ar_valid),
      .trk_ar_trk_i      (trk_ar_trk),
      .trk_ar_ready_o    (trk_ar_ready),
      .wr_valid_i        (wr_valid),
      .wr_i              (wr_req),
      .wr_ready_o        (wr_ready),
      .wbuf_rd_o         (wbuf_rd),
      .wbuf_rd_idx_o     (wbuf_rd_idx),
      .wbuf_rd_beat_o    (wbuf_rd_beat),
      .wbuf_rd_data_i    (wbuf_rd_data),
      .wbuf_release_o    (wbuf_release),
      .wbuf_release_idx_o(wbuf_release_idx),
      .io_wd_rd_o        (io_wd_rd),
      .io_wd_slot_o      (io_wd_slot),
      .io_wd_beat_o      (io_wd_beat),
      .io_wd_data_i      (io_wd_data),
      .io_wd_strb_i      (io_wd_strb),
      .trk_wdone_valid_i (trk_wdone_valid),
      .trk_wdone_i       (trk_wdone),
      .trk_wdone_ready_o (trk_wdone_ready),
      .io_wdone_valid_o  (io_wdone_valid),
      .io_wdone_o        (io_wdone),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .wt_count_o        (wt_count),
      .err_valid_o       (mem_err_valid),
      .err_o             (mem_err),
      .err_num_o         (mem_err_num)
  );

  // I/O-coherent port
  nhn_io_port u_io_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done),
      .s_axi_awvalid_i (s_axi_awvalid_i),
      .s_axi_awready_o (s_axi_awready_o),
      .s_axi_awid_i    (s_axi_awid_i),
      .s_axi_awaddr_i  (s_axi_awaddr_i),
      .s_axi_awlen_i   (s_axi_awlen_i),
      .s_axi_awsize_i  (s_axi_awsize_i),
      .s_axi_awburst_i (s_axi_awburst_i),
      .s_axi_awqos_i   (s_axi_awqos_i),
      .s_axi_wvalid_i  (s_axi_wvalid_i),
      .s_axi_wready_o  (s_axi_wready_o),
      .s_axi_wdata_i   (s_axi_wdata_i),
      .s_axi_wstrb_i   (s_axi_wstrb_i),
      .s_axi_wlast_i   (s_axi_wlast_i),
      .s_axi_bvalid_o  (s_axi_bvalid_o),
      .s_axi_bready_i  (s_axi_bready_i),
      .s_axi_bid_o     (s_axi_bid_o),
      .s_axi_bresp_o   (s_axi_bresp_o),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (s_axi_arready_o),
      .s_axi_arid_i    (s_axi_arid_i),
      .s_axi_araddr_i  (s_axi_araddr_i),
      .s_axi_arlen_i   (s_axi_arlen_i),
      .s_axi_arsize_i  (s_axi_arsize_i),
      .s_axi_arburst_i (s_axi_arburst_i),
      .s_axi_arqos_i   (s_axi_arqos_i),
      .s_axi_rvalid_o  (s_axi_rvalid_o),
      .s_axi_rready_i  (s_axi_rready_i),
      .s_axi_rid_o     (s_axi_rid_o),
      .s_axi_rdata_o   (s_axi_rdata_o),
      .s_axi_rresp_o   (s_axi_rresp_o),
      .s_axi_rlast_o   (s_axi_rlast_o),
      .io_req_valid_o  (io_req_valid),
      .io_req_o        (io_req),
      .io_req_credit_i (io_req_credit),
      .io_wd_rd_i      (io_wd_rd),
      .io_wd_slot_i    (io_wd_slot),
      .io_wd_beat_i    (io_wd_beat),
      .io_wd_data_o    (io_wd_data),
      .io_wd_strb_o    (io_wd_strb),
      .io_rdata_valid_i(io_rdata_valid),
      .io_rdata_i      (io_rdata),
      .io_wdone_valid_i(io_wdone_valid),
      .io_wdone_i      (io_wdone)
  );

  // control unit
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_trk_src
    assign trk_src[trk] = trk_route[trk].src;
  end

  assign ingress_busy                     = ingress_grant_busy | ingress_req_busy;

  assign unit_err_valid[ERR_UNIT_INGRESS] = ingress_err_valid;
  assign unit_err_valid[ERR_UNIT_RSP_IN]  = rsp_in_err_valid;
  assign unit_err_valid[ERR_UNIT_SNOOP]   = snp_err_valid;
  assign unit_err_valid[ERR_UNIT_TRK]     = trk_err_valid;
  assign unit_err_valid[ERR_UNIT_DATA]    = data_err_valid;
  assign unit_err_valid[ERR_UNIT_MEM]     = mem_err_valid;
  assign unit_err[ERR_UNIT_INGRESS]       = ingress_err;
  assign unit_err[ERR_UNIT_RSP_IN]        = rsp_in_err;
  assign unit_err[ERR_UNIT_SNOOP]         = snp_err;
  assign unit_err[ERR_UNIT_TRK]           = trk_err;
  assign unit_err[ERR_UNIT_DATA]          = data_err;
  assign unit_err[ERR_UNIT_MEM]           = mem_err;
  assign unit_err_num[ERR_UNIT_INGRESS]   = ingress_err_num;
  assign unit_err_num[ERR_UNIT_RSP_IN]    = rsp_in_err_num;
  assign unit_err_num[ERR_UNIT_SNOOP]     = snp_err_num;
  assign unit_err_num[ERR_UNIT_TRK]       = trk_err_num;
  assign unit_err_num[ERR_UNIT_DATA]      = data_err_num;
  assign unit_err_num[ERR_UNIT_MEM]       = mem_err_num;

  nhn_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pready_o     (apb_pready_o),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .irq_o            (irq_o),
      .err_valid_i      (unit_err_valid),
      .err_i            (unit_err),
      .err_num_i        (unit_err_num),
      .trk_busy_i       (trk_busy),
      .trk_src_i        (trk_src),
      .trk_free_i       (trk_free),
      .ingress_busy_i   (ingress_busy),
      .snp_owed_i       (snp_owed),
      .rsp_out_busy_i   (rsp_out_busy),
      .port_connected_o (port_connected),
      .req_open_o       (req_open),
      .snoop_connected_o(snoop_connected),
      .class_reserve_o  (class_reserve),
      .aging_threshold_o(aging_threshold),
      .walk_valid_o     (walk_valid),
      .walk_set_o       (walk_set),
      .walk_remove_o    (walk_remove),
      .walk_absent_o    (walk_absent),
      .walk_ready_i     (walk_ready)
  );

  // no completion in E or M leaves while the snoop unit holds a snoop of its transaction
  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_order_check
    `NHN_ASSERT_NEVER(a_top_exclusive_data_before_snoop,
                      dato_valid_o[agent_idx] &&
                      (dato_flit_o[agent_idx].opcode == DATO_COMP_DATA) &&
                      (dato_flit_o[agent_idx].grant inside {CS_E, CS_M}) &&
                      snp_unissued[dato_flit_o[agent_idx].trk])
    `NHN_ASSERT_NEVER(a_top_exclusive_comp_before_snoop,
                      rspo_valid_o[agent_idx] && (rspo_flit_o[agent_idx].opcode == RSPO_COMP) &&
                      (rspo_flit_o[agent_idx].grant inside {CS_E, CS_M}) &&
                      snp_unissued[rspo_flit_o[agent_idx].trk])
  end

endmodule
