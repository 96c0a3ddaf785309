`include "nhn_assert.svh"

module nhn_mem_port
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // tracker lines, for read addresses
    input  line_t      [NumTrackers-1:0] trk_line_i,
    // reads: the P3 decision, P4, then deferred ones
    input  logic                         p3_ar_valid_i,
    input  trk_t                         p3_ar_trk_i,
    input  line_t                        p3_ar_line_i,
    input  logic                         p4_ar_valid_i,
    input  trk_t                         p4_ar_trk_i,
    input  logic                         trk_ar_valid_i,
    input  trk_t                         trk_ar_trk_i,
    output logic                         trk_ar_ready_o,
    // writes from data buffers
    input  logic                         wr_valid_i,
    input  wr_req_t                      wr_i,
    output logic                         wr_ready_o,
    // data buffer read port
    output logic                         wbuf_rd_o,
    output dbuf_t                        wbuf_rd_idx_o,
    output logic                         wbuf_rd_beat_o,
    input  beat_t                        wbuf_rd_data_i,
    output logic                         wbuf_release_o,
    output dbuf_t                        wbuf_release_idx_o,
    // I/O slot write data, read in the same cycle as the buffer
    output logic                         io_wd_rd_o,
    output slot_t                        io_wd_slot_o,
    output logic                         io_wd_beat_o,
    input  beat_t                        io_wd_data_i,
    input  beat_strb_t                   io_wd_strb_i,
    // I/O write done: its B, or a suppressed write from a tracker
    input  logic                         trk_wdone_valid_i,
    input  io_wdone_t                    trk_wdone_i,
    output logic                         trk_wdone_ready_o,
    output logic                         io_wdone_valid_o,
    output io_wdone_t                    io_wdone_o,
    // AXI4 manager AR
    output logic                         m_axi_arvalid_o,
    input  logic                         m_axi_arready_i,
    output logic       [     AxiIdW-1:0] m_axi_arid_o,
    output addr_t                        m_axi_araddr_o,
    output logic       [            7:0] m_axi_arlen_o,
    output logic       [            2:0] m_axi_arsize_o,
    output logic       [            1:0] m_axi_arburst_o,
    // AXI4 manager AW
    output logic                         m_axi_awvalid_o,
    input  logic                         m_axi_awready_i,
    output logic       [     AxiIdW-1:0] m_axi_awid_o,
    output addr_t                        m_axi_awaddr_o,
    output logic       [            7:0] m_axi_awlen_o,
    output logic       [            2:0] m_axi_awsize_o,
    output logic       [            1:0] m_axi_awburst_o,
    // AXI4 manager W
    output logic                         m_axi_wvalid_o,
    input  logic                         m_axi_wready_i,
    output logic       [   AxiDataW-1:0] m_axi_wdata_o,
    output logic       [   AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                         m_axi_wlast_o,
    // AXI4 manager B
    input  logic                         m_axi_bvalid_i,
    output logic                         m_axi_bready_o,
    input  logic       [     AxiIdW-1:0] m_axi_bid_i,
    input  logic       [            1:0] m_axi_bresp_i,
    // occupancy for the reports
    output logic       [          WtW:0] wt_count_o,
    // memory errors
    output logic                         err_valid_o,
    output err_t                         err_o,
    output err_num_t                     err_num_o
);

  localparam int unsigned WqDepth = 4;
  localparam int unsigned SkidDepth = 2;

  typedef struct packed {
    beat_t data;
    logic  last;
    logic  release_buf;
    dbuf_t dbuf;
  } w_beat_t;

  // I/O write done from B
  logic                                b_wdone_valid;
  io_wdone_t                           b_wdone;

  // read side
  logic                                p3_hit;
  wt_t                                 p3_entry;
  logic                                p3_take;
  logic                                p4_expect_q;
  trk_t                                p4_trk_q;
  logic                                p4_taken_q;
  logic                                p4_hit_q;
  wt_t                                 p4_entry_q;
  line_t                               p4_line_q;
  logic                                p4_enter;
  logic                                p4_wait;
  logic                                hold_load;
  logic                                hold_valid_q;
  trk_t                                hold_trk_q;
  line_t                               hold_line_q;
  logic                                hold_hit;
  wt_t                                 hold_entry;
  logic                                ins_valid;
  trk_t                                ins_trk;
  line_t                               ins_line;
  logic                                ins_wait;
  wt_t                                 ins_entry;
  logic                                ins_ready;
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
  logic                                ar_load;
  logic                                ar_valid_q;
  trk_t                                ar_trk_q;
  line_t                               ar_line_q;
  logic                                free_valid;
  wt_t                                 free_entry;

  // write side
  logic                                wq_push;
  wr_src_t                             wq_push_src;
  logic                                wq_full;
  logic                                wq_empty;
  logic                                wq_pop;
  wr_src_t                             wq_head;
  logic      [  $clog2(WqDepth+1)-1:0] wq_count;
  logic                                rd_beat_q;
  logic                                rd_issue;
  logic                                inflight_q;
  logic                                inflight_last_q;
  logic                                inflight_buf_q;
  logic                                inflight_io_q;
  dbuf_t                               inflight_dbuf_q;
  beat_t                               merged;
  w_beat_t                             skid_in;
  w_beat_t                             skid_head;
  logic                                skid_empty;
  logic                                skid_full;
  logic      [$clog2(SkidDepth+1)-1:0] skid_count;
  logic                                w_fire;
  logic                                release_q;
  dbuf_t                               release_idx_q;

  // P4 reads not sent from P3 go first, and a deferred read waits in the hold register
  assign p4_enter = p4_ar_valid_i && !p4_taken_q;
  assign trk_ar_ready_o = !p4_enter;
  assign hold_load = trk_ar_valid_i && trk_ar_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_trk_q   <= '0;
    end else begin
      hold_valid_q <= hold_load || (hold_valid_q && p4_enter);
      if (hold_load) begin
        hold_trk_q <= trk_ar_trk_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_line_q <= trk_line_i[trk_ar_trk_i];
    end
  end

  nhn_write_track #(
      .LookupPorts(2)
  ) u_write_track (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (wr_valid_i),
      .wr_i            (wr_i),
      .wr_ready_o      (wr_ready_o),
      .lookup_valid_i  ({hold_valid_q, p3_ar_valid_i}),
      .lookup_line_i   ({hold_line_q, p3_ar_line_i}),
      .lookup_hit_o    ({hold_hit, p3_hit}),
      .lookup_entry_o  ({hold_entry, p3_entry}),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .wq_ready_i      (!wq_full),
      .wq_push_o       (wq_push),
      .wq_src_o        (wq_push_src),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .free_valid_o    (free_valid),
      .free_entry_o    (free_entry),
      .count_o         (wt_count_o),
      .io_wdone_valid_o(b_wdone_valid),
      .io_wdone_o      (b_wdone),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o)
  );

  // one B per cycle, so at most one error
  assign err_num_o = err_num_t'(err_valid_o);

  // The P3 lookup result is kept for the read's P4 cycle, where only an entry freed by a B
  // in that cycle can still change it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_expect_q <= 1'b0;
      p4_trk_q    <= '0;
      p4_taken_q  <= 1'b0;
      p4_hit_q    <= 1'b0;
      p4_entry_q  <= '0;
    end else begin
      p4_expect_q <= p3_ar_valid_i;
      p4_trk_q    <= p3_ar_trk_i;
      p4_taken_q  <= p3_take;
      p4_hit_q    <= p3_hit;
      p4_entry_q  <= p3_entry;
    end
  end

  always_ff @(posedge clk_i) begin
    p4_line_q <= p3_ar_line_i;
  end

  assign p4_wait   = p4_hit_q && !(free_valid && (free_entry == p4_entry_q));

  // read entering the pending set: P4 first, then the hold register
  assign ins_valid = p4_enter || hold_valid_q;
  assign ins_trk   = p4_enter ? p4_ar_trk_i : hold_trk_q;
  assign ins_line  = p4_enter ? p4_line_q : hold_line_q;
  assign ins_wait  = p4_enter ? p4_wait : hold_hit;
  assign ins_entry = p4_enter ? p4_entry_q : hold_entry;
  assign ins_ready = ins_valid && !ins_wait;

  // AR register: pending reads, then the entering read, then the read decided at P3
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

  assign ar_load  = !ar_valid_q || m_axi_arready_i;
  assign from_arb = ar_load && arb_valid;
  assign bypass   = ar_load && !arb_valid && ins_ready;
  assign p3_take  = ar_load && !arb_valid && !ins_ready && p3_ar_valid_i && !p3_hit;

  // only the valid bit waits for the P3 decision, because the line and ID take the P3 read
  // whenever nothing older is ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_trk_q   <= '0;
    end else if (ar_load) begin
      ar_valid_q <= arb_valid || ins_ready || (p3_ar_valid_i && !p3_hit);
      if (arb_valid) begin
        ar_trk_q <= arb_idx;
      end else if (ins_ready) begin
        ar_trk_q <= ins_trk;
      end else begin
        ar_trk_q <= p3_ar_trk_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      if (arb_valid) begin
        ar_line_q <= trk_line_i[arb_idx];
      end else if (ins_ready) begin
        ar_line_q <= ins_line;
      end else begin
        ar_line_q <= p3_ar_line_i;
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = AxiIdW'(ar_trk_q);
  assign m_axi_araddr_o = {ar_line_q, LineOffW'(0)};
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
      pending_q <= '0;
      waiting_q <= '0;
    end else begin
      pending_q <= pending_d;
      waiting_q <= waiting_d;
    end
  end

  // written for every entering read, since only a waiting read looks at its entry
  always_ff @(posedge clk_i) begin
    if (ins_valid) begin
      wait_entry_q[ins_trk] <= ins_entry;
    end
  end

  // W data in AW order
  nhn_fifo #(
      .Depth (WqDepth),
      .data_t(wr_src_t)
  ) u_w_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wq_push),
      .data_i (wq_push_src),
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

  assign wbuf_rd_o = rd_issue && wq_head.buf_valid;
  assign wbuf_rd_idx_o = wq_head.dbuf;
  assign wbuf_rd_beat_o = rd_beat_q;

  assign io_wd_rd_o = rd_issue && wq_head.io;
  assign io_wd_slot_o = wq_head.slot;
  assign io_wd_beat_o = rd_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q       <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_buf_q  <= 1'b0;
      inflight_io_q   <= 1'b0;
      inflight_dbuf_q <= '0;
    end else begin
      inflight_q <= rd_issue;
      if (rd_issue) begin
        rd_beat_q       <= !rd_beat_q;
        inflight_last_q <= rd_beat_q;
        inflight_buf_q  <= wq_head.buf_valid;
        inflight_io_q   <= wq_head.io;
        inflight_dbuf_q <= wq_head.dbuf;
      end
    end
  end

  // slot bytes replace buffer bytes by strobe, and a write without a buffer takes the slot whole
  for (genvar byte_idx = 0; byte_idx < AxiStrbW; byte_idx++) begin : g_merge
    logic take_slot;
    assign take_slot = inflight_io_q && (io_wd_strb_i[byte_idx] || !inflight_buf_q);
    assign merged[byte_idx*8+:8] = take_slot ? io_wd_data_i[byte_idx*8+:8] :
        wbuf_rd_data_i[byte_idx*8+:8];
  end

  assign skid_in.data = merged;
  assign skid_in.last = inflight_last_q;
  assign skid_in.release_buf = inflight_buf_q;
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
      release_q <= w_fire && skid_head.last && skid_head.release_buf;
      if (w_fire) begin
        release_idx_q <= skid_head.dbuf;
      end
    end
  end

  assign wbuf_release_o = release_q;
  assign wbuf_release_idx_o = release_idx_q;

  // I/O write done: a B first, a suppressed write when no B is returned
  assign trk_wdone_ready_o = !b_wdone_valid;
  assign io_wdone_valid_o = b_wdone_valid || trk_wdone_valid_i;
  assign io_wdone_o = b_wdone_valid ? b_wdone : trk_wdone_i;

  `NHN_ASSERT_NEVER(a_ar_already_pending,
                    ins_valid && (pending_q[ins_trk] || (ar_valid_q && (ar_trk_q == ins_trk))))
  `NHN_ASSERT_NEVER(a_ar_hold_is_p4, p4_enter && hold_valid_q && (hold_trk_q == p4_ar_trk_i))
  `NHN_ASSERT(a_ar_p4_as_p3, p4_ar_valid_i == p4_expect_q)
  `NHN_ASSERT_NEVER(a_ar_p4_trk, p4_ar_valid_i && (p4_ar_trk_i != p4_trk_q))
  `NHN_ASSERT_NEVER(a_ar_p4_line, p4_enter && (trk_line_i[p4_ar_trk_i] != p4_line_q))
  `NHN_ASSERT(a_ar_stable, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                           ({m_axi_arid_o, m_axi_araddr_o}))
  `NHN_ASSERT(a_w_stable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                          ({m_axi_wdata_o, m_axi_wlast_o}))
  `NHN_ASSERT_NEVER(a_w_skid_overflow, inflight_q && skid_full && !w_fire)
  `NHN_ASSERT_ONEHOT0(a_ar_gnt_onehot, arb_gnt)
  `NHN_ASSERT_KNOWN(a_ar_valid_known, m_axi_arvalid_o)
  `NHN_ASSERT_KNOWN(a_w_valid_known, m_axi_wvalid_o)

endmodule
