`include "nhn_assert.svh"

module nhn_mem_port
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // tracker lines, for read addresses
    input  line_t    [NumTrackers-1:0] trk_line_i,
    // reads: P4 first, then deferred ones
    input  logic                       p4_ar_valid_i,
    input  trk_t                       p4_ar_trk_i,
    input  logic                       trk_ar_valid_i,
    input  trk_t                       trk_ar_trk_i,
    output logic                       trk_ar_ready_o,
    // writes from data buffers
    input  logic                       wr_valid_i,
    input  wr_req_t                    wr_i,
    output logic                       wr_ready_o,
    // data buffer read port
    output logic                       wbuf_rd_o,
    output dbuf_t                      wbuf_rd_idx_o,
    output logic                       wbuf_rd_beat_o,
    input  beat_t                      wbuf_rd_data_i,
    output logic                       wbuf_release_o,
    output dbuf_t                      wbuf_release_idx_o,
    // AXI4 manager AR
    output logic                       m_axi_arvalid_o,
    input  logic                       m_axi_arready_i,
    output logic     [     AxiIdW-1:0] m_axi_arid_o,
    output addr_t                      m_axi_araddr_o,
    output logic     [            7:0] m_axi_arlen_o,
    output logic     [            2:0] m_axi_arsize_o,
    output logic     [            1:0] m_axi_arburst_o,
    // AXI4 manager AW
    output logic                       m_axi_awvalid_o,
    input  logic                       m_axi_awready_i,
    output logic     [     AxiIdW-1:0] m_axi_awid_o,
    output addr_t                      m_axi_awaddr_o,
    output logic     [            7:0] m_axi_awlen_o,
    output logic     [            2:0] m_axi_awsize_o,
    output logic     [            1:0] m_axi_awburst_o,
    // AXI4 manager W
    output logic                       m_axi_wvalid_o,
    input  logic                       m_axi_wready_i,
    output logic     [   AxiDataW-1:0] m_axi_wdata_o,
    output logic     [   AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                       m_axi_wlast_o,
    // AXI4 manager B
    input  logic                       m_axi_bvalid_i,
    output logic                       m_axi_bready_o,
    input  logic     [     AxiIdW-1:0] m_axi_bid_i,
    input  logic     [            1:0] m_axi_bresp_i,
    // occupancy for the reports
    output logic     [          WtW:0] wt_count_o,
    // memory errors
    output logic                       err_valid_o,
    output err_t                       err_o,
    output err_num_t                   err_num_o
);

  localparam int unsigned WqDepth = 4;
  localparam int unsigned SkidDepth = 2;

  typedef struct packed {
    beat_t data;
    logic  last;
    dbuf_t dbuf;
  } w_beat_t;

  // read side
  logic                                ins_valid;
  trk_t                                ins_trk;
  logic                                ins_wait;
  wt_t                                 ins_entry;
  logic                                bypass;
  trk_mask_t                           pending_q;
  trk_mask_t                           pending_d;
  trk_mask_t                           waiting_q;
  trk_mask_t                           waiting_d;
  wt_t                                 wait_entry_q    [NumTrackers];
  trk_mask_t                           eligible;
  trk_mask_t                           arb_gnt;
  trk_t                                arb_idx;
  logic                                arb_valid;
  logic                                from_arb;
  logic                                hold_valid_q;
  trk_t                                hold_trk_q;
  trk_t                                ar_trk;
  logic                                free_valid;
  logic                                ins_freeing;
  wt_t                                 free_entry;

  // write side
  logic                                wq_push;
  dbuf_t                               wq_push_dbuf;
  logic                                wq_full;
  logic                                wq_empty;
  logic                                wq_pop;
  dbuf_t                               wq_head;
  logic      [  $clog2(WqDepth+1)-1:0] wq_count;
  logic                                rd_beat_q;
  logic                                rd_issue;
  logic                                inflight_q;
  logic                                inflight_last_q;
  dbuf_t                               inflight_dbuf_q;
  w_beat_t                             skid_in;
  w_beat_t                             skid_head;
  logic                                skid_empty;
  logic                                skid_full;
  logic      [$clog2(SkidDepth+1)-1:0] skid_count;
  logic                                w_fire;
  logic                                release_q;
  dbuf_t                               release_idx_q;

  // read entry: P4 first, a deferred read only when P4 is idle
  assign trk_ar_ready_o = !p4_ar_valid_i;
  assign ins_valid = p4_ar_valid_i || trk_ar_valid_i;
  assign ins_trk = p4_ar_valid_i ? p4_ar_trk_i : trk_ar_trk_i;

  nhn_write_track u_write_track (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (wr_valid_i),
      .wr_i            (wr_i),
      .wr_ready_o      (wr_ready_o),
      .lookup_line_i   (trk_line_i[ins_trk]),
      .lookup_hit_o    (ins_wait),
      .lookup_entry_o  (ins_entry),
      .lookup_freeing_o(ins_freeing),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .wq_ready_i      (!wq_full),
      .wq_push_o       (wq_push),
      .wq_dbuf_o       (wq_push_dbuf),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .free_valid_o    (free_valid),
      .free_entry_o    (free_entry),
      .count_o         (wt_count_o),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o)
  );

  // one B per cycle, so at most one error
  assign err_num_o = err_num_t'(err_valid_o);

  // AR selection: a held request, then pending reads, then the entering read
  assign eligible  = pending_q & ~waiting_q;

  nhn_rr_arb #(
      .Width(NumTrackers)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(from_arb),
      .gnt_o    (arb_gnt),
      .idx_o    (arb_idx),
      .valid_o  (arb_valid)
  );

  assign from_arb = !hold_valid_q && arb_valid;
  assign bypass   = !hold_valid_q && !arb_valid && ins_valid && !ins_wait && !ins_freeing;

  always_comb begin
    ar_trk = ins_trk;
    if (hold_valid_q) begin
      ar_trk = hold_trk_q;
    end else if (arb_valid) begin
      ar_trk = arb_idx;
    end
  end

  assign m_axi_arvalid_o = hold_valid_q || arb_valid || bypass;
  assign m_axi_arid_o = AxiIdW'(ar_trk);
  assign m_axi_araddr_o = {trk_line_i[ar_trk], LineOffW'(0)};
  assign m_axi_arlen_o = 8'(BeatsPerLine - 1);
  assign m_axi_arsize_o = 3'($clog2(AxiStrbW));
  assign m_axi_arburst_o = 2'b01;

  always_comb begin
    pending_d = pending_q;
    waiting_d = waiting_q;
    if (from_arb) begin
      pending_d[arb_idx] = 1'b0;
    end
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (free_valid && (wait_entry_q[trk] == free_entry)) begin
        waiting_d[trk] = 1'b0;
      end
    end
    if (ins_valid && !bypass) begin
      pending_d[ins_trk] = 1'b1;
      waiting_d[ins_trk] = ins_wait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      waiting_q    <= '0;
      hold_valid_q <= 1'b0;
      hold_trk_q   <= '0;
    end else begin
      pending_q    <= pending_d;
      waiting_q    <= waiting_d;
      hold_valid_q <= m_axi_arvalid_o && !m_axi_arready_i;
      hold_trk_q   <= ar_trk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_valid && ins_wait) begin
      wait_entry_q[ins_trk] <= ins_entry;
    end
  end

  // W data in AW order
  nhn_fifo #(
      .Depth (WqDepth),
      .data_t(dbuf_t)
  ) u_w_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wq_push),
      .data_i (wq_push_dbuf),
      .full_o (wq_full),
      .pop_i  (wq_pop),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .count_o(wq_count)
  );

  // the buffer read lands a cycle later, so reads run only while the skid buffer has room
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign rd_issue = !wq_empty &&
      (((SkidDepth + 1)'(skid_count) + (SkidDepth + 1)'(inflight_q) < (SkidDepth + 1)'(SkidDepth)) ||
       w_fire);
  assign wq_pop = rd_issue && rd_beat_q;

  logic unused_wq_count;
  assign unused_wq_count = ^wq_count;

  assign wbuf_rd_o = rd_issue;
  assign wbuf_rd_idx_o = wq_head;
  assign wbuf_rd_beat_o = rd_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q       <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_dbuf_q <= '0;
    end else begin
      inflight_q <= rd_issue;
      if (rd_issue) begin
        rd_beat_q       <= !rd_beat_q;
        inflight_last_q <= rd_beat_q;
        inflight_dbuf_q <= wq_head;
      end
    end
  end

  assign skid_in.data = wbuf_rd_data_i;
  assign skid_in.last = inflight_last_q;
  assign skid_in.dbuf = inflight_dbuf_q;

  nhn_fifo #(
      .Depth (SkidDepth),
      .data_t(w_beat_t)
  ) u_w_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (inflight_q),
      .data_i (skid_in),
      .full_o (skid_full),
      .pop_i  (w_fire),
      .data_o (skid_head),
      .empty_o(skid_empty),
      .count_o(skid_count)
  );

  assign m_axi_wvalid_o = !skid_empty;
  assign m_axi_wdata_o  = skid_head.data;
  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = skid_head.last;

  // the buffer is released once its last beat is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q     <= 1'b0;
      release_idx_q <= '0;
    end else begin
      release_q <= w_fire && skid_head.last;
      if (w_fire) begin
        release_idx_q <= skid_head.dbuf;
      end
    end
  end

  assign wbuf_release_o = release_q;
  assign wbuf_release_idx_o = release_idx_q;

  `NHN_ASSERT_NEVER(a_ar_already_pending,
                    ins_valid && (pending_q[ins_trk] || (hold_valid_q && (hold_trk_q == ins_trk))))
  `NHN_ASSERT_NEVER(a_ar_both_sources, p4_ar_valid_i && trk_ar_valid_i && trk_ar_ready_o)
  `NHN_ASSERT(a_ar_stable, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                           ({m_axi_arid_o, m_axi_araddr_o}))
  `NHN_ASSERT(a_w_stable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                          ({m_axi_wdata_o, m_axi_wlast_o}))
  `NHN_ASSERT_NEVER(a_w_skid_overflow, inflight_q && skid_full && !w_fire)
  `NHN_ASSERT_ONEHOT0(a_ar_gnt_onehot, arb_gnt)
  `NHN_ASSERT_KNOWN(a_ar_valid_known, m_axi_arvalid_o)
  `NHN_ASSERT_KNOWN(a_w_valid_known, m_axi_wvalid_o)

endmodule
