`include "nhn_assert.svh"

module nhn_data_path
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    input  agent_mask_t                   connected_i,
    // DAT_IN channel
    input  agent_mask_t                   dati_valid_i,
    input  dati_flit_t  [  NumAgents-1:0] dati_flit_i,
    output agent_mask_t                   dati_credit_o,
    // DAT_OUT channel
    output agent_mask_t                   dato_valid_o,
    output dato_flit_t  [  NumAgents-1:0] dato_flit_o,
    input  agent_mask_t                   dato_credit_i,
    // AXI R
    input  logic                          m_axi_rvalid_i,
    output logic                          m_axi_rready_o,
    input  logic        [     AxiIdW-1:0] m_axi_rid_i,
    input  logic        [   AxiDataW-1:0] m_axi_rdata_i,
    input  logic        [            1:0] m_axi_rresp_i,
    input  logic                          m_axi_rlast_i,
    // trackers
    input  trk_mask_t                     trk_busy_i,
    input  trk_route_t  [NumTrackers-1:0] trk_route_i,
    output trk_mask_t                     dat_done_o,
    output trk_mask_t                     dat_write_o,
    output trk_mask_t                     rd_done_o,
    output trk_mask_t                     rd_err_o,
    // data buffer allocation: P4 first, then deferred requests
    output logic                          dbuf_avail_o,
    output dbuf_t                         dbuf_next_o,
    input  logic                          p4_dbuf_alloc_i,
    input  logic                          trk_dbuf_req_i,
    output logic                          trk_dbuf_gnt_o,
    output dbuf_t                         trk_dbuf_idx_o,
    input  logic                          trk_dbuf_release_i,
    input  dbuf_t                         trk_dbuf_release_idx_i,
    // data buffer read port for the W channel
    input  logic                          wbuf_rd_i,
    input  dbuf_t                         wbuf_rd_idx_i,
    input  logic                          wbuf_rd_beat_i,
    output beat_t                         wbuf_rd_data_o,
    input  logic                          wbuf_release_i,
    input  dbuf_t                         wbuf_release_idx_i,
    // occupancy for the reports
    output logic        [        DbufW:0] dbuf_count_o,
    // protocol errors found here
    output logic                          err_valid_o,
    output err_t                          err_o,
    output err_num_t                      err_num_o
);

  // DAT_IN ports
  agent_mask_t                 head_valid;
  dati_flit_t  [NumAgents-1:0] head;
  agent_mask_t                 in_pop;
  agent_mask_t                 in_err_valid;
  err_kind_e                   in_err_kind  [NumAgents];

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_dat_in
    nhn_dat_in_port u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_done_i (init_done_i),
        .connected_i (connected_i[agent]),
        .valid_i     (dati_valid_i[agent]),
        .flit_i      (dati_flit_i[agent]),
        .credit_o    (dati_credit_o[agent]),
        .head_valid_o(head_valid[agent]),
        .head_o      (head[agent]),
        .pop_i       (in_pop[agent]),
        .err_valid_o (in_err_valid[agent]),
        .err_kind_o  (in_err_kind[agent])
    );
  end

  // DAT_OUT credits and registers
  logic        [  CreditW-1:0] out_credit_q      [NumAgents];
  agent_mask_t                 out_has_credit;
  agent_mask_t                 out_valid_q;
  dato_flit_t  [NumAgents-1:0] out_flit_q;
  agent_mask_t                 out_take;
  agent_mask_t                 out_free;

  // AXI R
  trk_t                        r_trk;
  trk_route_t                  r_route;
  logic                        r_to_buf;
  logic                        r_to_agent;
  agent_t                      r_agent;
  logic                        r_fire;
  logic                        r_err;
  agent_mask_t                 r_want;
  agent_mask_t                 r_take;
  dato_flit_t                  r_flit;
  trk_mask_t                   r_err_seen_q;
  logic                        rd_done_q;
  trk_t                        rd_done_trk_q;
  logic                        rd_err_q;

  // DAT_IN selection
  agent_mask_t                 in_eligible;
  agent_mask_t                 in_gnt;
  agent_t                      in_idx;
  logic                        in_valid;
  dati_flit_t                  sel;
  logic                        sel_fwd;
  logic                        sel_known;
  logic                        sel_idle;
  logic                        fwd_fire;
  agent_mask_t                 fwd_take;
  dato_flit_t                  fwd_flit;

  // buffer stage
  logic                        buf_valid_q;
  logic                        buf_drop_q;
  err_kind_e                   buf_drop_kind_q;
  dati_op_e                    buf_op_q;
  trk_t                        buf_trk_q;
  agent_t                      buf_agent_q;
  logic                        buf_dirty_q;
  logic                        buf_beat_q;
  logic                        buf_last_q;
  beat_t                       buf_data_q;
  logic                        buf_busy;
  logic                        buf_dbuf_valid;
  dbuf_t                       buf_dbuf;
  logic                        buf_cancel;
  logic                        buf_we;
  logic                        buf_bad;
  logic                        buf_done;
  logic                        done_q;
  trk_t                        done_trk_q;
  logic                        done_write_q;

  // data buffer write port
  logic                        ram_we;
  dbuf_t                       ram_widx;
  logic                        ram_wbeat;
  beat_t                       ram_wdata;

  // errors
  agent_mask_t                 in_err_pend_q;
  err_kind_e                   in_err_pend_kind_q[NumAgents];
  agent_mask_t                 in_err_clear;
  logic                        err_valid_d;
  err_t                        err_d;
  logic                        err_valid_q;
  err_t                        err_q;

  // memory data routing
  assign r_trk = trk_t'(m_axi_rid_i);
  assign r_route = trk_route_i[r_trk];
  assign r_to_buf = r_route.mem_to_buf;
  assign r_to_agent = !r_to_buf && (r_route.src < src_t'(NumAgents));
  assign r_agent = agent_t'(r_route.src);
  assign r_err = (m_axi_rresp_i != 2'b00);

  // a beat into the data buffer yields the write port to the DAT_IN stage
  assign m_axi_rready_o = r_to_buf ? !buf_we : (r_to_agent && out_has_credit[r_agent]);
  assign r_fire = m_axi_rvalid_i && m_axi_rready_o;

  for (genvar port = 0; port < NumAgents; port++) begin : g_r_want
    assign out_has_credit[port] = (out_credit_q[port] != '0);
    assign r_want[port] = m_axi_rvalid_i && r_to_agent && (r_agent == agent_t'(port));
    assign r_take[port] = r_want[port] && out_has_credit[port];
    assign out_free[port] = out_has_credit[port] && !r_want[port];
  end

  always_comb begin
    r_flit = '0;
    r_flit.opcode = DATO_COMP_DATA;
    r_flit.txn_id = r_route.txn_id;
    r_flit.trk = r_trk;
    r_flit.grant = r_route.grant;
    r_flit.err = r_err;
    r_flit.beat = m_axi_rlast_i;
    r_flit.last = m_axi_rlast_i;
    r_flit.data = m_axi_rdata_i;
  end

  // read completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_err_seen_q  <= '0;
      rd_done_q     <= 1'b0;
      rd_done_trk_q <= '0;
      rd_err_q      <= 1'b0;
    end else begin
      rd_done_q <= r_fire && m_axi_rlast_i;
      if (r_fire) begin
        r_err_seen_q[r_trk] <= r_err && !m_axi_rlast_i;
        rd_done_trk_q <= r_trk;
        rd_err_q <= r_err || r_err_seen_q[r_trk];
      end
    end
  end

  always_comb begin
    rd_done_o = '0;
    rd_err_o  = '0;
    if (rd_done_q) begin
      rd_done_o[rd_done_trk_q] = 1'b1;
      rd_err_o[rd_done_trk_q]  = rd_err_q;
    end
  end

  // DAT_IN arbitration
  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_eligible
    assign in_eligible[agent] = head_valid[agent] &&
        ((head[agent].opcode != DATI_FWD_DATA) || !trk_busy_i[head[agent].trk] ||
         out_free[head[agent].fwd_agent]);
  end

  nhn_rr_arb #(
      .Width(NumAgents)
  ) u_in_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (in_eligible),
      .advance_i(1'b1),
      .gnt_o    (in_gnt),
      .idx_o    (in_idx),
      .valid_o  (in_valid)
  );

  assign in_pop = in_gnt;

  always_comb begin
    sel = '0;
    for (int agent = 0; agent < NumAgents; agent++) begin
      sel = sel | (head[agent] & {$bits(dati_flit_t) {in_gnt[agent]}});
    end
  end

  assign sel_fwd = in_valid && (sel.opcode == DATI_FWD_DATA);
  assign sel_known = sel.opcode inside {DATI_COPY_BACK, DATI_COPY_CANCEL, DATI_SNP_DATA,
                                        DATI_FWD_DATA, DATI_ATOMIC_DATA};
  assign sel_idle = !trk_busy_i[sel.trk];
  assign fwd_fire = sel_fwd && !sel_idle;

  always_comb begin
    fwd_flit = '0;
    fwd_flit.opcode = DATO_COMP_DATA;
    fwd_flit.txn_id = sel.fwd_txn_id;
    fwd_flit.trk = sel.trk;
    fwd_flit.grant = sel.grant;
    fwd_flit.err = 1'b0;
    fwd_flit.beat = sel.beat;
    fwd_flit.last = sel.last;
    fwd_flit.data = sel.data;
  end

  for (genvar port = 0; port < NumAgents; port++) begin : g_fwd_take
    assign fwd_take[port] = fwd_fire && (sel.fwd_agent == agent_t'(port));
  end

  // DAT_OUT ports: memory data first
  assign out_take = r_take | fwd_take;

  for (genvar port = 0; port < NumAgents; port++) begin : g_dat_out
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_credit_q[port] <= '0;
        out_valid_q[port]  <= 1'b0;
      end else begin
        out_valid_q[port] <= out_take[port];
        if (!connected_i[port]) begin
          out_credit_q[port] <= '0;
        end else begin
          out_credit_q[port] <= out_credit_q[port] + CreditW'(dato_credit_i[port])
              - CreditW'(out_take[port]);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_take[port]) begin
        out_flit_q[port] <= r_take[port] ? r_flit : fwd_flit;
      end
    end

    `NHN_ASSERT_NEVER(a_dat_out_no_credit, out_take[port] && !out_has_credit[port])
    `NHN_ASSERT_NEVER(a_dat_out_credit_overflow,
                      dato_credit_i[port] && (out_credit_q[port] == '1) && !out_take[port])
    `NHN_ASSERT_NEVER(a_dat_out_two_sources, r_take[port] && fwd_take[port])
  end

  assign dato_valid_o = out_valid_q;
  assign dato_flit_o  = out_flit_q;

  // buffer stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= 1'b0;
      buf_drop_q  <= 1'b0;
      buf_drop_kind_q <= ERR_NONE;
      buf_op_q    <= DATI_COPY_BACK;
      buf_trk_q   <= '0;
      buf_agent_q <= '0;
      buf_dirty_q <= 1'b0;
      buf_beat_q  <= 1'b0;
      buf_last_q  <= 1'b0;
    end else begin
      buf_valid_q <= in_valid && !fwd_fire;
      if (in_valid) begin
        buf_drop_q  <= !sel_known || sel_fwd;
        buf_drop_kind_q <= sel_known ? ERR_IDLE_TRK : ERR_BAD_OPCODE;
        buf_op_q    <= sel.opcode;
        buf_trk_q   <= sel.trk;
        buf_agent_q <= in_idx;
        buf_dirty_q <= sel.dirty;
        buf_beat_q  <= sel.beat;
        buf_last_q  <= sel.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      buf_data_q <= sel.data;
    end
  end

  assign buf_busy = trk_busy_i[buf_trk_q];
  assign buf_dbuf_valid = trk_route_i[buf_trk_q].dbuf_valid;
  assign buf_dbuf = trk_route_i[buf_trk_q].dbuf;
  assign buf_cancel = (buf_op_q == DATI_COPY_CANCEL);
  assign buf_we = buf_valid_q && !buf_drop_q && buf_busy && !buf_cancel && buf_dbuf_valid;
  assign buf_bad = buf_valid_q && !buf_drop_q && (!buf_busy || (!buf_cancel && !buf_dbuf_valid));
  assign buf_done = buf_valid_q && !buf_drop_q && buf_busy &&
      (buf_cancel || (buf_dbuf_valid && buf_last_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      done_trk_q   <= '0;
      done_write_q <= 1'b0;
    end else begin
      done_q <= buf_done;
      if (buf_done) begin
        done_trk_q   <= buf_trk_q;
        done_write_q <= !buf_cancel && buf_dirty_q;
      end
    end
  end

  always_comb begin
    dat_done_o  = '0;
    dat_write_o = '0;
    if (done_q) begin
      dat_done_o[done_trk_q]  = 1'b1;
      dat_write_o[done_trk_q] = done_write_q;
    end
  end

  // data buffer
  assign ram_we = buf_we || (r_fire && r_to_buf);
  assign ram_widx = buf_we ? buf_dbuf : r_route.dbuf;
  assign ram_wbeat = buf_we ? buf_beat_q : m_axi_rlast_i;
  assign ram_wdata = buf_we ? buf_data_q : m_axi_rdata_i;

  nhn_data_buf u_data_buf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .avail_o          (dbuf_avail_o),
      .next_o           (dbuf_next_o),
      .p4_alloc_i       (p4_dbuf_alloc_i),
      .trk_req_i        (trk_dbuf_req_i),
      .trk_gnt_o        (trk_dbuf_gnt_o),
      .trk_idx_o        (trk_dbuf_idx_o),
      .trk_release_i    (trk_dbuf_release_i),
      .trk_release_idx_i(trk_dbuf_release_idx_i),
      .wr_release_i     (wbuf_release_i),
      .wr_release_idx_i (wbuf_release_idx_i),
      .count_o          (dbuf_count_o),
      .we_i             (ram_we),
      .widx_i           (ram_widx),
      .wbeat_i          (ram_wbeat),
      .wdata_i          (ram_wdata),
      .re_i             (wbuf_rd_i),
      .ridx_i           (wbuf_rd_idx_i),
      .rbeat_i          (wbuf_rd_beat_i),
      .rdata_o          (wbuf_rd_data_o)
  );

  // error report: the buffer stage first, then held DAT_IN errors, lowest agent first
  always_comb begin
    err_valid_d = 1'b0;
    err_d = '0;
    in_err_clear = '0;
    if (buf_valid_q && (buf_drop_q || buf_bad)) begin
      err_valid_d = 1'b1;
      err_d.kind  = buf_drop_q ? buf_drop_kind_q : ERR_IDLE_TRK;
      err_d.src   = src_t'(buf_agent_q);
    end else begin
      for (int agent = NumAgents - 1; agent >= 0; agent--) begin
        if (in_err_pend_q[agent]) begin
          err_valid_d  = 1'b1;
          err_d.kind   = in_err_pend_kind_q[agent];
          err_d.src    = src_t'(agent);
          in_err_clear = agent_mask_t'(1) << agent;
        end
      end
    end
  end

  // one DAT_IN error per agent waits to be reported; more from that agent meanwhile are not
  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_in_err
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_err_pend_q[agent]      <= 1'b0;
        in_err_pend_kind_q[agent] <= ERR_NONE;
      end else if (in_err_clear[agent]) begin
        in_err_pend_q[agent] <= 1'b0;
      end else if (in_err_valid[agent] && !in_err_pend_q[agent]) begin
        in_err_pend_q[agent]      <= 1'b1;
        in_err_pend_kind_q[agent] <= in_err_kind[agent];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= err_valid_d;
      if (err_valid_d) begin
        err_q <= err_d;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // counted when found, although a DAT_IN error may be reported some cycles later
  err_num_t err_num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_num_q <= '0;
    end else begin
      err_num_q <= err_num_t'($countones(in_err_valid)) +
          err_num_t'(buf_valid_q && (buf_drop_q || buf_bad));
    end
  end

  assign err_num_o = err_num_q;

  if (TrkW < AxiIdW) begin : g_rid_high
    logic unused_rid_high;
    assign unused_rid_high = ^m_axi_rid_i[AxiIdW-1:TrkW];
    `NHN_ASSERT_NEVER(a_rid_range, m_axi_rvalid_i && (m_axi_rid_i[AxiIdW-1:TrkW] != '0))
  end

  `NHN_ASSERT_NEVER(a_r_idle_trk, m_axi_rvalid_i && !trk_busy_i[r_trk])
  `NHN_ASSERT_NEVER(a_r_to_buf_none, m_axi_rvalid_i && r_to_buf && !r_route.dbuf_valid)
  `NHN_ASSERT_NEVER(a_r_no_target, m_axi_rvalid_i && !r_to_buf && !r_to_agent)
  `NHN_ASSERT(a_r_stable, m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i && $stable
                          ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}))
  `NHN_ASSERT_ONEHOT0(a_dat_in_one_pop, in_pop)
  `NHN_ASSERT_NEVER(a_ram_write_clash, buf_we && r_fire && r_to_buf)

endmodule
