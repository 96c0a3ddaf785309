`include "nhn_assert.svh"

module nhn_data_path
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_trk_pkg::*;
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
    output trk_mask_t                     opd_done_o,
    // atomics
    input  logic                          alu_valid_i,
    input  alu_req_t                      alu_i,
    output logic                          alu_ready_o,
    output trk_mask_t                     alu_done_o,
    input  logic                          cdata_valid_i,
    input  cdata_req_t                    cdata_i,
    output logic                          cdata_ready_o,
    // read data of I/O line operations
    output logic                          io_rdata_valid_o,
    output io_rdata_t                     io_rdata_o,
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

  localparam int unsigned RBeats = 2;
  localparam int unsigned RCountW = $clog2(RBeats + 1);

  typedef struct packed {
    trk_t       trk;
    src_t       src;
    beat_t      data;
    logic [1:0] resp;
    logic       last;
  } r_beat_t;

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
  agent_mask_t                 port_open;
  agent_mask_t                 fwd_credit_ok;
  logic                        atm_valid;
  agent_t                      atm_agent;
  dato_flit_t                  atm_flit;
  agent_mask_t                 atm_take;

  // AXI R
  r_beat_t                     r_in;
  r_beat_t                     r_head;
  logic                        r_push;
  logic                        r_valid;
  logic                        r_empty;
  logic                        r_full;
  logic        [  RCountW-1:0] r_count;
  logic        [  RCountW-1:0] r_count_next;
  logic                        r_ready_q;
  logic                        r_go;
  logic                        r_pop;
  trk_t                        r_trk;
  trk_route_t                  r_route;
  logic                        r_to_buf;
  logic                        r_to_agent;
  logic                        r_to_io;
  agent_t                      r_agent;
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
  agent_mask_t                 head_fwd_go;
  logic                        sel_fwd;
  logic                        sel_known;
  logic                        fwd_fire;
  logic                        fwd_valid_q;
  agent_t                      fwd_agent_q;
  txn_t                        fwd_txn_id_q;
  cstate_e                     fwd_grant_q;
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
  trk_route_t                  buf_route;
  logic                        buf_live;
  logic                        buf_to_io;
  logic                        buf_operand;
  logic                        opd_done_q;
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

  // R beat register
  assign r_push = m_axi_rvalid_i && r_ready_q;
  assign r_in.trk = trk_t'(m_axi_rid_i);
  assign r_in.src = trk_route_i[r_in.trk].src;
  assign r_in.data = m_axi_rdata_i;
  assign r_in.resp = m_axi_rresp_i;
  assign r_in.last = m_axi_rlast_i;

  nhn_fifo #(
      .Depth (RBeats),
      .data_t(r_beat_t)
  ) u_r_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r_push),
      .data_i (r_in),
      .full_o (r_full),
      .pop_i  (r_pop),
      .data_o (r_head),
      .empty_o(r_empty),
      .count_o(r_count)
  );

  assign r_valid = !r_empty;

  // RREADY comes from a flop, so neither an R input nor the route lookup reaches it
  assign r_count_next = r_count + RCountW'(r_push) - RCountW'(r_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= (r_count_next < RCountW'(RBeats));
    end
  end

  assign m_axi_rready_o = r_ready_q;

  // memory data routing
  // The source is looked up as the beat enters, which keeps the P4 tracker decode off the
  // DAT_OUT valid. It is still the tracker's source at the head, because a tracker keeps its
  // source while busy and stays busy until its last beat has left.
  assign r_trk = r_head.trk;
  assign r_route = trk_route_i[r_trk];
  assign r_to_buf = r_route.mem_to_buf;
  assign r_to_agent = !r_to_buf && (r_head.src < src_t'(NumAgents));
  assign r_to_io = !r_to_buf && (r_head.src == src_t'(IoSrc));
  assign r_agent = agent_t'(r_head.src);
  assign r_err = (r_head.resp != 2'b00);

  // a beat into the data buffer yields the write port to the DAT_IN stage, and a beat to the
  // I/O port yields io_rdata to snooped data
  always_comb begin
    if (r_to_buf) begin
      r_go = !buf_we;
    end else if (r_to_io) begin
      r_go = !buf_to_io;
    end else begin
      r_go = r_to_agent && port_open[r_agent];
    end
  end
  assign r_pop = r_valid && r_go;

  // A staged forward owns its port, then memory data, then atomic CompData. Memory data leaves
  // from the beat register in the cycle it is taken, so it also waits while the port shows a
  // flit loaded in the previous cycle.
  for (genvar port = 0; port < NumAgents; port++) begin : g_r_want
    assign out_has_credit[port] = (out_credit_q[port] != '0);
    assign fwd_take[port] = fwd_valid_q && (fwd_agent_q == agent_t'(port));
    assign port_open[port] = out_has_credit[port] && !fwd_take[port] && !out_valid_q[port];
    assign r_want[port] = r_valid && r_to_agent && (r_agent == agent_t'(port));
    assign r_take[port] = r_want[port] && port_open[port];
    assign out_free[port] = out_has_credit[port] && !fwd_take[port] && !r_want[port];
  end

  always_comb begin
    r_flit = '0;
    r_flit.opcode = DATO_COMP_DATA;
    r_flit.txn_id = r_route.txn_id;
    r_flit.trk = r_trk;
    r_flit.grant = r_route.grant;
    r_flit.err = r_err;
    r_flit.beat = r_head.last;
    r_flit.last = r_head.last;
    r_flit.data = r_head.data;
  end

  // read completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_err_seen_q  <= '0;
      rd_done_q     <= 1'b0;
      rd_done_trk_q <= '0;
      rd_err_q      <= 1'b0;
    end else begin
      rd_done_q <= r_pop && r_head.last;
      if (r_pop) begin
        r_err_seen_q[r_trk] <= r_err && !r_head.last;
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

  // A forward is staged for a cycle and then takes its port ahead of R. It is chosen only if
  // the port keeps a credit whatever the port sends in the choosing cycle, so the choice does
  // not wait for the R routing.
  for (genvar port = 0; port < NumAgents; port++) begin : g_fwd_credit
    logic may_send;
    assign may_send = fwd_take[port] || r_valid || (atm_valid && (atm_agent == agent_t'(port)));
    assign fwd_credit_ok[port] = connected_i[port] &&
        ((out_credit_q[port] > CreditW'(1)) || (out_has_credit[port] && !may_send));
  end

  // DAT_IN arbitration; a forward to an idle tracker is taken and dropped
  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_eligible
    logic is_fwd;
    logic trk_busy;
    assign is_fwd = (head[agent].opcode == DATI_FWD_DATA);
    assign trk_busy = trk_busy_i[head[agent].trk];
    assign head_fwd_go[agent] = is_fwd && trk_busy;
    assign in_eligible[agent] = head_valid[agent] &&
        (!is_fwd || !trk_busy || fwd_credit_ok[head[agent].fwd_agent]);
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
  assign fwd_fire = ((in_gnt & head_fwd_go) != '0);

  // forward stage; its trk, beats and data sit in the buffer stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_agent_q <= '0;
    end else begin
      fwd_valid_q <= fwd_fire;
      if (fwd_fire) begin
        fwd_agent_q <= sel.fwd_agent;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_fire) begin
      fwd_txn_id_q <= sel.fwd_txn_id;
      fwd_grant_q  <= sel.grant;
    end
  end

  always_comb begin
    fwd_flit = '0;
    fwd_flit.opcode = DATO_COMP_DATA;
    fwd_flit.txn_id = fwd_txn_id_q;
    fwd_flit.trk = buf_trk_q;
    fwd_flit.grant = fwd_grant_q;
    fwd_flit.err = 1'b0;
    fwd_flit.beat = buf_beat_q;
    fwd_flit.last = buf_last_q;
    fwd_flit.data = buf_data_q;
  end

  // atomic CompData, after forwarded and memory data
  for (genvar port = 0; port < NumAgents; port++) begin : g_atm_take
    assign atm_take[port] = atm_valid && (atm_agent == agent_t'(port)) && out_free[port];
  end

  assign out_take = r_take | fwd_take | atm_take;

  for (genvar port = 0; port < NumAgents; port++) begin : g_dat_out
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_credit_q[port] <= '0;
        out_valid_q[port]  <= 1'b0;
      end else begin
        out_valid_q[port] <= fwd_take[port] || atm_take[port];
        if (!connected_i[port]) begin
          out_credit_q[port] <= '0;
        end else begin
          out_credit_q[port] <= out_credit_q[port] + CreditW'(dato_credit_i[port])
              - CreditW'(out_take[port]);
        end
      end
    end

    // The flit is loaded whenever the port holds a credit, because valid marks it. This keeps
    // the atomic take off the enable of the wide register.
    always_ff @(posedge clk_i) begin
      if (out_has_credit[port]) begin
        if (fwd_take[port]) begin
          out_flit_q[port] <= fwd_flit;
        end else begin
          out_flit_q[port] <= atm_flit;
        end
      end
    end

    // the port shows its own register or else the R beat, and valid says whether either is sent
    assign dato_valid_o[port] = out_valid_q[port] || r_take[port];
    assign dato_flit_o[port]  = out_valid_q[port] ? out_flit_q[port] : r_flit;

    `NHN_ASSERT_NEVER(a_dat_out_no_credit, out_take[port] && !out_has_credit[port])
    `NHN_ASSERT_NEVER(a_dat_out_credit_overflow,
                      dato_credit_i[port] && (out_credit_q[port] == '1) && !out_take[port])
    `NHN_ASSERT_NEVER(a_dat_out_two_sources, $countones(
                      {r_take[port], fwd_take[port], atm_take[port]}) > 1)
    `NHN_ASSERT_NEVER(a_dat_out_r_over_flit, r_take[port] && out_valid_q[port])
  end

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

  assign buf_route = trk_route_i[buf_trk_q];

  // each consumer reads only the fields of its own data
  logic unused_route;
  assign unused_route = ^{
      r_route.src, r_route.data_to_io, buf_route.src, buf_route.grant, buf_route.mem_to_buf
  };
  assign buf_busy = trk_busy_i[buf_trk_q];
  assign buf_dbuf_valid = buf_route.dbuf_valid;
  assign buf_dbuf = buf_route.dbuf;
  assign buf_cancel = (buf_op_q == DATI_COPY_CANCEL);
  assign buf_live = buf_valid_q && !buf_drop_q && buf_busy;

  // snooped data of an I/O read goes straight to the port, and an operand to its own store
  assign buf_to_io = buf_live && buf_route.data_to_io && (buf_op_q == DATI_SNP_DATA);
  assign buf_operand = buf_live && buf_dbuf_valid && buf_route.atomic &&
      (buf_op_q == DATI_ATOMIC_DATA);
  assign buf_we = buf_live && !buf_cancel && buf_dbuf_valid && !buf_to_io &&
      (buf_op_q != DATI_ATOMIC_DATA);
  assign buf_bad = buf_valid_q && !buf_drop_q && (!buf_busy ||
      (!buf_cancel && !buf_to_io && !buf_we && !buf_operand));
  assign buf_done = buf_live && !buf_operand &&
      (buf_cancel || ((buf_we || buf_to_io) && buf_last_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      opd_done_q   <= 1'b0;
      done_trk_q   <= '0;
      done_write_q <= 1'b0;
    end else begin
      done_q     <= buf_done;
      opd_done_q <= buf_operand && buf_last_q;
      if (buf_done || buf_operand) begin
        done_trk_q   <= buf_trk_q;
        done_write_q <= !buf_cancel && buf_dirty_q;
      end
    end
  end

  always_comb begin
    dat_done_o  = '0;
    dat_write_o = '0;
    opd_done_o  = '0;
    if (done_q) begin
      dat_done_o[done_trk_q]  = 1'b1;
      dat_write_o[done_trk_q] = done_write_q;
    end
    if (opd_done_q) begin
      opd_done_o[done_trk_q] = 1'b1;
    end
  end

  // I/O read data: snooped data first, memory data otherwise
  logic      io_valid_q;
  io_rdata_t io_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_valid_q <= 1'b0;
    end else begin
      io_valid_q <= buf_to_io || (r_pop && r_to_io);
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_to_io) begin
      io_rdata_q.slot <= slot_t'(buf_route.txn_id);
      io_rdata_q.beat <= buf_beat_q;
      io_rdata_q.err  <= 1'b0;
      io_rdata_q.data <= buf_data_q;
    end else if (r_pop && r_to_io) begin
      io_rdata_q.slot <= slot_t'(r_route.txn_id);
      io_rdata_q.beat <= r_head.last;
      io_rdata_q.err  <= r_err || (r_head.last && r_err_seen_q[r_trk]);
      io_rdata_q.data <= r_head.data;
    end
  end

  assign io_rdata_valid_o = io_valid_q;
  assign io_rdata_o = io_rdata_q;

  // data buffer
  assign ram_we = buf_we || (r_pop && r_to_buf);
  assign ram_widx = buf_we ? buf_dbuf : r_route.dbuf;
  assign ram_wbeat = buf_we ? buf_beat_q : r_head.last;
  assign ram_wdata = buf_we ? buf_data_q : r_head.data;

  // the old word of an atomic is kept as its line enters the buffer
  logic        ram_atomic;
  logic  [2:0] ram_word;
  logic        old_we;
  beat_t       raw_rd_data;

  assign ram_atomic = buf_we ? buf_route.atomic : r_route.atomic;
  assign ram_word = buf_we ? buf_route.word : r_route.word;
  assign old_we = ram_we && ram_atomic && (ram_wbeat == ram_word[2]);

  nhn_atomic u_atomic (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .operand_we_i  (buf_operand),
      .operand_idx_i (buf_dbuf),
      .operand_beat_i(buf_beat_q),
      .operand_data_i(buf_data_q[63:0]),
      .old_we_i      (old_we),
      .old_idx_i     (ram_widx),
      .old_data_i    (ram_wdata[ram_word[1:0]*64+:64]),
      .take_i        (p4_dbuf_alloc_i || trk_dbuf_gnt_o),
      .take_idx_i    (dbuf_next_o),
      .alu_valid_i   (alu_valid_i),
      .alu_i         (alu_i),
      .alu_ready_o   (alu_ready_o),
      .alu_done_o    (alu_done_o),
      .cdata_valid_i (cdata_valid_i),
      .cdata_i       (cdata_i),
      .cdata_ready_o (cdata_ready_o),
      .credit_i      (out_has_credit),
      .out_valid_o   (atm_valid),
      .out_agent_o   (atm_agent),
      .out_flit_o    (atm_flit),
      .out_take_i    (atm_take != '0),
      .rd_i          (wbuf_rd_i),
      .ridx_i        (wbuf_rd_idx_i),
      .rbeat_i       (wbuf_rd_beat_i),
      .rdata_i       (raw_rd_data),
      .rdata_o       (wbuf_rd_data_o)
  );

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
      .rdata_o          (raw_rd_data)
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

  `NHN_ASSERT_NEVER(a_r_idle_trk, m_axi_rvalid_i && !trk_busy_i[trk_t'(m_axi_rid_i)])
  `NHN_ASSERT_NEVER(a_r_head_idle_trk, r_valid && !trk_busy_i[r_trk])
  `NHN_ASSERT_NEVER(a_r_src_kept, r_valid && (r_head.src != r_route.src))
  `NHN_ASSERT_NEVER(a_r_to_buf_none, r_valid && r_to_buf && !r_route.dbuf_valid)
  `NHN_ASSERT_NEVER(a_r_no_target, r_valid && !r_to_buf && !r_to_agent && !r_to_io)
  `NHN_ASSERT(a_r_stable, m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i && $stable
                          ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}))
  `NHN_ASSERT_ONEHOT0(a_dat_in_one_pop, in_pop)
  `NHN_ASSERT_NEVER(a_ram_write_clash, buf_we && r_pop && r_to_buf)

  // R beat register handshake
  `NHN_ASSERT(a_rready_registered, 1'b1 |=> m_axi_rready_o == ($past(r_count_next)
                                   < RCountW'(RBeats)))
  `NHN_ASSERT_NEVER(a_r_push_full, r_push && r_full)
  `NHN_ASSERT(a_r_head_kept, r_valid && !r_pop |=> r_valid && $stable(r_head))
  `NHN_ASSERT(a_r_one_target, $countones({r_take != '0, r_pop && r_to_buf, r_pop && r_to_io})
              == int'(r_pop))

endmodule
