`include "nhn_assert.svh"

module nhn_write_track
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
#(
    parameter int unsigned LookupPorts = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // write requests
    input  logic                        wr_valid_i,
    input  wr_req_t                     wr_i,
    output logic                        wr_ready_o,
    // read-after-write lookups for reads entering the memory port
    input  logic      [LookupPorts-1:0] lookup_valid_i,
    input  line_t     [LookupPorts-1:0] lookup_line_i,
    output logic      [LookupPorts-1:0] lookup_hit_o,
    output wt_t       [LookupPorts-1:0] lookup_entry_o,
    // AXI4 manager AW
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic      [     AxiIdW-1:0] m_axi_awid_o,
    output addr_t                       m_axi_awaddr_o,
    output logic      [            7:0] m_axi_awlen_o,
    output logic      [            2:0] m_axi_awsize_o,
    output logic      [            1:0] m_axi_awburst_o,
    // W sequencing, in AW order
    input  logic                        wq_ready_i,
    output logic                        wq_push_o,
    output wr_src_t                     wq_src_o,
    // AXI4 manager B
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    input  logic      [     AxiIdW-1:0] m_axi_bid_i,
    input  logic      [            1:0] m_axi_bresp_i,
    // entry freed by B
    output logic                        free_valid_o,
    output wt_t                         free_entry_o,
    output logic      [          WtW:0] count_o,
    // B of an I/O write, returned with its slot
    output logic                        io_wdone_valid_o,
    output io_wdone_t                   io_wdone_o,
    output logic                        err_valid_o,
    output err_t                        err_o
);

  typedef logic [NumWriteTrack-1:0] wt_mask_t;

  // table
  wt_mask_t         valid_q;
  wt_mask_t         issued_q;
  wt_mask_t         blocked_q;
  wt_mask_t         tail_q;
  wt_mask_t         succ_valid_q;
  wt_t              succ_q       [NumWriteTrack];
  line_t            line_q       [NumWriteTrack];
  wr_src_t          src_q        [NumWriteTrack];
  logic     [WtW:0] count_q;

  // input stage and allocation
  logic             accept;
  logic             in_valid_q;
  line_t            in_line_q;
  wr_src_t          in_src_q;
  wt_t              alloc_idx;

  // B
  wt_t              b_entry;
  logic             b_ok;
  logic             b_ready_q;
  wt_mask_t         free_mask;
  wt_mask_t         lookup_free;

  // ordering matches
  wt_mask_t         wr_match;
  wt_t              wr_pred;
  logic             wr_after;

  // AW
  wt_mask_t         aw_ready;
  wt_mask_t         aw_gnt;
  wt_t              aw_idx;
  logic             aw_any;
  logic             aw_load;
  logic             aw_valid_q;
  wt_t              aw_id_q;
  addr_t            aw_addr_q;

  // error report
  logic             err_valid_q;
  err_t             err_q;

  // lowest free entry
  always_comb begin
    alloc_idx = '0;
    for (int entry = NumWriteTrack - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        alloc_idx = wt_t'(entry);
      end
    end
  end

  // the count includes the staged write, so a staged write always finds a free entry
  assign wr_ready_o = (count_q != (WtW + 1)'(NumWriteTrack));
  assign accept = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_line_q <= wr_i.line;
      in_src_q  <= wr_i.src;
    end
  end

  // B frees its entry
  assign b_entry = wt_t'(m_axi_bid_i);
  assign m_axi_bready_o = b_ready_q;
  assign b_ok = m_axi_bvalid_i && b_ready_q && valid_q[b_entry] && issued_q[b_entry];
  assign free_mask = b_ok ? wt_mask_t'(1) << b_entry : '0;

  // The lookups decode BID in each entry instead of using free_mask, so the table select
  // behind b_ok stays off the path from BID to the AR register.
  for (genvar entry = 0; entry < NumWriteTrack; entry++) begin : g_lookup_free
    assign lookup_free[entry] = m_axi_bvalid_i && b_ready_q && (b_entry == wt_t'(entry)) &&
        valid_q[entry] && issued_q[entry];
  end

  assign free_valid_o = b_ok;
  assign free_entry_o = b_entry;

  // each line has one tail entry, the youngest write still tracked
  for (genvar entry = 0; entry < NumWriteTrack; entry++) begin : g_match
    assign wr_match[entry] = valid_q[entry] && tail_q[entry] && !free_mask[entry] &&
        (line_q[entry] == in_line_q);
  end

  always_comb begin
    wr_pred = '0;
    for (int entry = 0; entry < NumWriteTrack; entry++) begin
      wr_pred = wr_pred | (wt_t'(entry) & {WtW{wr_match[entry]}});
    end
  end

  assign wr_after = (wr_match != '0);

  // The staged write is younger than every tracked one. A write whose B arrives now is not
  // waited for, because the AR leaves from a register at the earliest in the next cycle.
  for (genvar port = 0; port < LookupPorts; port++) begin : g_lookup
    wt_mask_t match;
    wt_t      tail;

    for (genvar entry = 0; entry < NumWriteTrack; entry++) begin : g_entry
      assign match[entry] = valid_q[entry] && tail_q[entry] && !lookup_free[entry] &&
          (line_q[entry] == lookup_line_i[port]);
    end

    always_comb begin
      tail = '0;
      for (int entry = 0; entry < NumWriteTrack; entry++) begin
        tail = tail | (wt_t'(entry) & {WtW{match[entry]}});
      end
    end

    always_comb begin
      lookup_hit_o[port]   = (match != '0);
      lookup_entry_o[port] = tail;
      if (in_valid_q && (in_line_q == lookup_line_i[port])) begin
        lookup_hit_o[port]   = 1'b1;
        lookup_entry_o[port] = alloc_idx;
      end
    end

    `NHN_ASSERT_ONEHOT0(a_wt_one_tail_lookup, match)
    // one active tracker per line keeps a read and a write of one line out of the same cycle
    `NHN_ASSERT_NEVER(a_wt_lookup_same_cycle,
                      lookup_valid_i[port] && accept && (wr_i.line == lookup_line_i[port]))
  end

  // B is never accepted while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  // AW issue, which also queues the W data so that W never waits for AWREADY
  assign aw_ready = valid_q & ~issued_q & ~blocked_q;
  assign aw_load  = (!aw_valid_q || m_axi_awready_i) && aw_any && wq_ready_i;

  nhn_rr_arb #(
      .Width(NumWriteTrack)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (aw_ready),
      .advance_i(aw_load),
      .gnt_o    (aw_gnt),
      .idx_o    (aw_idx),
      .valid_o  (aw_any)
  );

  assign wq_push_o = aw_load;
  assign wq_src_o  = src_q[aw_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_addr_q  <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_id_q    <= aw_idx;
      aw_addr_q  <= {line_q[aw_idx], LineOffW'(0)};
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = AxiIdW'(aw_id_q);
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = 8'(BeatsPerLine - 1);
  assign m_axi_awsize_o = 3'($clog2(AxiStrbW));
  assign m_axi_awburst_o = 2'b01;

  // table update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      issued_q     <= '0;
      blocked_q    <= '0;
      tail_q       <= '0;
      succ_valid_q <= '0;
      count_q      <= '0;
    end else begin
      count_q <= count_q + (WtW + 1)'(accept) - (WtW + 1)'(b_ok);
      if (aw_load) begin
        issued_q[aw_idx] <= 1'b1;
      end
      if (b_ok) begin
        valid_q[b_entry] <= 1'b0;
        if (succ_valid_q[b_entry]) begin
          blocked_q[succ_q[b_entry]] <= 1'b0;
        end
      end
      if (in_valid_q) begin
        valid_q[alloc_idx]      <= 1'b1;
        issued_q[alloc_idx]     <= 1'b0;
        blocked_q[alloc_idx]    <= wr_after;
        tail_q[alloc_idx]       <= 1'b1;
        succ_valid_q[alloc_idx] <= 1'b0;
        if (wr_after) begin
          tail_q[wr_pred]       <= 1'b0;
          succ_valid_q[wr_pred] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      line_q[alloc_idx] <= in_line_q;
      src_q[alloc_idx]  <= in_src_q;
      if (wr_after) begin
        succ_q[wr_pred] <= alloc_idx;
      end
    end
  end

  assign count_o = count_q;

  // write errors, and the B of an I/O write back to its slot
  logic      io_wdone_valid_q;
  io_wdone_t io_wdone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q      <= 1'b0;
      err_q            <= '0;
      io_wdone_valid_q <= 1'b0;
      io_wdone_q       <= '0;
    end else begin
      err_valid_q      <= b_ok && (m_axi_bresp_i != 2'b00);
      io_wdone_valid_q <= b_ok && src_q[b_entry].io;
      if (b_ok) begin
        err_q.kind      <= ERR_MEM_WRITE;
        err_q.src       <= src_q[b_entry].io ? src_t'(IoSrc) : '0;
        err_q.addr      <= {line_q[b_entry], LineOffW'(0)};
        io_wdone_q.slot <= src_q[b_entry].slot;
        io_wdone_q.err  <= (m_axi_bresp_i != 2'b00);
      end
    end
  end

  assign io_wdone_valid_o = io_wdone_valid_q;
  assign io_wdone_o = io_wdone_q;

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // the entry index, not the tracker, travels in AWID
  logic unused_bits;
  assign unused_bits = ^{wr_i.trk, aw_gnt};

  if (WtW < AxiIdW) begin : g_bid_high
    logic unused_bid_high;
    assign unused_bid_high = ^m_axi_bid_i[AxiIdW-1:WtW];
    `NHN_ASSERT_NEVER(a_bid_range, m_axi_bvalid_i && (m_axi_bid_i[AxiIdW-1:WtW] != '0))
  end

  `NHN_ASSERT_NEVER(a_wt_overflow,
                    wr_valid_i && wr_ready_o && (count_q == (WtW + 1)'(NumWriteTrack)))
  `NHN_ASSERT(a_wt_count, int'(count_q) == $countones(valid_q) + int'(in_valid_q))
  `NHN_ASSERT_NEVER(a_wt_alloc_full, in_valid_q && (valid_q == '1))
  `NHN_ASSERT_NEVER(a_wt_b_unused, m_axi_bvalid_i && b_ready_q && !b_ok)
  `NHN_ASSERT_ONEHOT0(a_wt_one_tail_wr, wr_match)
  `NHN_ASSERT_NEVER(a_wt_issue_blocked, aw_load && (blocked_q[aw_idx] || issued_q[aw_idx]))
  `NHN_ASSERT(a_aw_stable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                           ({m_axi_awid_o, m_axi_awaddr_o}))
  `NHN_ASSERT_KNOWN(a_aw_valid_known, m_axi_awvalid_o)

endmodule
