`include "nhn_assert.svh"

// Two agents work on three lines of the one SF set. Each agent keeps its MOESI state
// per line, answers snoops by the snoop table, and sends only legal requests. The
// choice inputs are free in the proof and drawn at random in simulation.
module nhn_formal_tb
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_trk_pkg::*;
#(
    parameter int unsigned CompBound  = 256,
    parameter int unsigned GrantBound = 128,
    parameter bit          IoTraffic  = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // agent choices
    input agent_mask_t                      req_go_i,
    input logic        [NumAgents-1:0][1:0] req_line_i,
    input logic        [NumAgents-1:0][3:0] req_op_i,
    input logic        [NumAgents-1:0][2:0] req_atomic_i,
    input class_t      [NumAgents-1:0]      req_qos_i,
    input agent_mask_t                      drop_go_i,
    input agent_mask_t                      store_go_i,
    input logic        [NumAgents-1:0][2:0] rsp_pick_i,
    input logic        [NumAgents-1:0][2:0] dat_pick_i,

    // I/O master choices
    input logic         io_go_i,
    input logic   [1:0] io_kind_i,
    input logic         io_id_i,
    input logic   [1:0] io_line_i,
    input class_t       io_qos_i
);

  localparam int unsigned NumLines = 3;
  localparam int unsigned SnpSlots = NumTrackers;
  localparam int unsigned OfferSlots = 2;
  localparam int unsigned CountW = 10;

  typedef logic [$clog2(NumLines)-1:0] lsel_t;

  // the two lines share set 0, so tags alone tell them apart
  function automatic line_t model_line(lsel_t sel);
    return line_t'(sel) + line_t'(1);
  endfunction

  function automatic logic is_dirty(cstate_e state);
    return (state == CS_M) || (state == CS_O);
  endfunction

  // pending data messages are kept without their payload, which is always zero
  typedef struct packed {
    dati_op_e opcode;
    trk_t     trk;
    agent_t   fwd_agent;
    txn_t     fwd_txn_id;
    cstate_e  grant;
    logic     dirty;
    logic     beat;
    logic     last;
  } dati_head_t;

  function automatic dati_flit_t head_flit(dati_head_t head);
    dati_flit_t flit = '0;
    flit.opcode     = head.opcode;
    flit.trk        = head.trk;
    flit.fwd_agent  = head.fwd_agent;
    flit.fwd_txn_id = head.fwd_txn_id;
    flit.grant      = head.grant;
    flit.dirty      = head.dirty;
    flit.beat       = head.beat;
    flit.last       = head.last;
    return flit;
  endfunction

  // agent ports of the home
  agent_mask_t                                               req_valid;
  req_flit_t     [NumAgents-1:0]                             req_flit;
  agent_mask_t                                               req_credit;
  agent_mask_t                                               snp_valid;
  snp_flit_t     [NumAgents-1:0]                             snp_flit;
  agent_mask_t                                               snp_credit;
  agent_mask_t                                               rspi_valid;
  rspi_flit_t    [NumAgents-1:0]                             rspi_flit;
  agent_mask_t                                               rspi_credit;
  agent_mask_t                                               rspo_valid;
  rspo_flit_t    [NumAgents-1:0]                             rspo_flit;
  agent_mask_t                                               rspo_credit;
  agent_mask_t                                               dati_valid;
  dati_flit_t    [NumAgents-1:0]                             dati_flit;
  agent_mask_t                                               dati_credit;
  agent_mask_t                                               dato_valid;
  dato_flit_t    [NumAgents-1:0]                             dato_flit;
  agent_mask_t                                               dato_credit;

  // memory port
  logic                                                      m_awvalid;
  logic                                                      m_wvalid;
  logic                                                      m_arvalid;
  logic                                                      m_bready;
  logic                                                      m_rready;
  logic          [   AxiIdW-1:0]                             m_awid;
  logic          [   AxiIdW-1:0]                             m_arid;
  logic                                                      m_wlast;

  // agent model state
  cstate_e       [NumAgents-1:0][  NumLines-1:0]             cache_q;
  logic          [NumAgents-1:0][  NumLines-1:0]             out_q;
  req_op_e       [NumAgents-1:0][  NumLines-1:0]             out_op_q;
  class_t        [NumAgents-1:0][  NumLines-1:0]             out_qos_q;
  logic          [NumAgents-1:0][  NumLines-1:0]             retried_q;
  logic          [NumAgents-1:0][  NumLines-1:0][CountW-1:0] out_age_q;
  logic          [NumAgents-1:0][  NumLines-1:0][CountW-1:0] retry_age_q;
  logic          [NumAgents-1:0][  NumLines-1:0]             retry_io_q;
  cstate_e       [NumAgents-1:0][  NumLines-1:0]             copy_q;
  logic          [NumAgents-1:0][NumClasses-1:0][       2:0] grants_q;

  // pending outbound messages: snoop answers per tracker, CompAck and copy-back per line
  logic          [NumAgents-1:0][  SnpSlots-1:0]             snp_rsp_q;
  rspi_flit_t    [NumAgents-1:0][  SnpSlots-1:0]             snp_rsp_flit_q;
  logic          [NumAgents-1:0][  SnpSlots-1:0]             snp_dat_q;
  dati_head_t    [NumAgents-1:0][  SnpSlots-1:0]             snp_dat_flit_q;
  logic          [NumAgents-1:0][  NumLines-1:0]             ack_q;
  trk_t          [NumAgents-1:0][  NumLines-1:0]             ack_trk_q;
  logic          [NumAgents-1:0][  NumLines-1:0]             cb_q;
  dati_head_t    [NumAgents-1:0][  NumLines-1:0]             cb_flit_q;

  // credits the agent holds, and slots it still has to offer
  logic          [NumAgents-1:0][    CountW-1:0]             req_cr_q;
  logic          [NumAgents-1:0][    CountW-1:0]             rspi_cr_q;
  logic          [NumAgents-1:0][    CountW-1:0]             dati_cr_q;
  logic          [NumAgents-1:0][    CountW-1:0]             snp_owe_q;
  logic          [NumAgents-1:0][    CountW-1:0]             rspo_owe_q;
  logic          [NumAgents-1:0][    CountW-1:0]             dato_owe_q;

  // SF shadow, written by the posted writes of P4
  sf_set_words_t                                             sf_q;

  // memory model: always ready, answers in issue order, write response after the data.
  // Read data is zero, because no property looks at data and a free 256-bit input
  // per cycle only slows the solver.
  localparam int unsigned MemQueue = 8;
  localparam int unsigned MemPtrW = $clog2(MemQueue);

  logic [MemQueue-1:0][AxiIdW-1:0] ar_id_q;
  logic [ MemPtrW-1:0]             ar_head_q;
  logic [   MemPtrW:0]             ar_count_q;
  logic                            r_beat_q;
  logic [MemQueue-1:0][AxiIdW-1:0] aw_id_q;
  logic [ MemPtrW-1:0]             aw_head_q;
  logic [   MemPtrW:0]             aw_count_q;
  logic [   MemPtrW:0]             w_done_q;
  logic                            mem_rvalid;
  logic                            mem_bvalid;

  assign mem_rvalid = (ar_count_q != '0);
  assign mem_bvalid = (w_done_q != '0) && (aw_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_id_q    <= '0;
      ar_head_q  <= '0;
      ar_count_q <= '0;
      r_beat_q   <= 1'b0;
      aw_id_q    <= '0;
      aw_head_q  <= '0;
      aw_count_q <= '0;
      w_done_q   <= '0;
    end else begin
      automatic logic r_pop = mem_rvalid && m_rready && r_beat_q;
      automatic logic b_pop = mem_bvalid && m_bready;
      automatic logic w_last = m_wvalid && m_wlast;
      if (m_arvalid) begin
        ar_id_q[ar_head_q+MemPtrW'(ar_count_q)] <= m_arid;
      end
      ar_count_q <= ar_count_q + (MemPtrW + 1)'(m_arvalid) - (MemPtrW + 1)'(r_pop);
      if (r_pop) begin
        ar_head_q <= ar_head_q + MemPtrW'(1);
      end
      if (mem_rvalid && m_rready) begin
        r_beat_q <= !r_beat_q;
      end
      if (m_awvalid) begin
        aw_id_q[aw_head_q+MemPtrW'(aw_count_q)] <= m_awid;
      end
      aw_count_q <= aw_count_q + (MemPtrW + 1)'(m_awvalid) - (MemPtrW + 1)'(b_pop);
      w_done_q   <= w_done_q + (MemPtrW + 1)'(w_last) - (MemPtrW + 1)'(b_pop);
      if (b_pop) begin
        aw_head_q <= aw_head_q + MemPtrW'(1);
      end
    end
  end

  // I/O master, idle unless IoTraffic is set
  logic                io_awvalid;
  logic                io_awready;
  logic  [  IoIdW-1:0] io_awid;
  addr_t               io_awaddr;
  logic  [        7:0] io_awlen;
  logic  [        3:0] io_awqos;
  logic                io_wvalid;
  logic                io_wready;
  logic  [IoStrbW-1:0] io_wstrb;
  logic                io_wlast;
  logic                io_bvalid;
  logic  [  IoIdW-1:0] io_bid;
  logic  [        1:0] io_bresp;
  logic                io_arvalid;
  logic                io_arready;
  logic  [  IoIdW-1:0] io_arid;
  addr_t               io_araddr;
  logic  [        3:0] io_arqos;
  logic                io_rvalid;
  logic  [  IoIdW-1:0] io_rid;
  logic  [        1:0] io_rresp;
  logic                io_rlast;
  logic  [ CountW-1:0] io_read_age;
  logic  [ CountW-1:0] io_write_age;
  logic                io_error;
  logic                io_busy;

  nhn_formal_io #(
      .NumLines(NumLines),
      .AgeW    (CountW)
  ) u_io (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (IoTraffic),
      .go_i       (io_go_i),
      .kind_i     (io_kind_i),
      .id_i       (io_id_i),
      .line_i     (io_line_i),
      .qos_i      (io_qos_i),
      .awvalid_o  (io_awvalid),
      .awready_i  (io_awready),
      .awid_o     (io_awid),
      .awaddr_o   (io_awaddr),
      .awlen_o    (io_awlen),
      .awqos_o    (io_awqos),
      .wvalid_o   (io_wvalid),
      .wready_i   (io_wready),
      .wstrb_o    (io_wstrb),
      .wlast_o    (io_wlast),
      .bvalid_i   (io_bvalid),
      .bid_i      (io_bid),
      .bresp_i    (io_bresp),
      .arvalid_o  (io_arvalid),
      .arready_i  (io_arready),
      .arid_o     (io_arid),
      .araddr_o   (io_araddr),
      .arqos_o    (io_arqos),
      .rvalid_i   (io_rvalid),
      .rid_i      (io_rid),
      .rresp_i    (io_rresp),
      .rlast_i    (io_rlast),
      .read_age_o (io_read_age),
      .write_age_o(io_write_age),
      .error_o    (io_error),
      .busy_o     (io_busy)
  );

  nhn_top u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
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
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_awid_o   (m_awid),
      .m_axi_awaddr_o (),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_wvalid_o (m_wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (m_wlast),
      .m_axi_bvalid_i (mem_bvalid),
      .m_axi_bready_o (m_bready),
      .m_axi_bid_i    (aw_id_q[aw_head_q]),
      .m_axi_bresp_i  (2'b00),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_arid_o   (m_arid),
      .m_axi_araddr_o (),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_rvalid_i (mem_rvalid),
      .m_axi_rready_o (m_rready),
      .m_axi_rid_i    (ar_id_q[ar_head_q]),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  (2'b00),
      .m_axi_rlast_i  (r_beat_q),
      .s_axi_awvalid_i(io_awvalid),
      .s_axi_awready_o(io_awready),
      .s_axi_awid_i   (io_awid),
      .s_axi_awaddr_i (io_awaddr),
      .s_axi_awlen_i  (io_awlen),
      .s_axi_awsize_i (3'd4),
      .s_axi_awburst_i(2'b01),
      .s_axi_awqos_i  (io_awqos),
      .s_axi_wvalid_i (io_wvalid),
      .s_axi_wready_o (io_wready),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  (io_wstrb),
      .s_axi_wlast_i  (io_wlast),
      .s_axi_bvalid_o (io_bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_bid_o    (io_bid),
      .s_axi_bresp_o  (io_bresp),
      .s_axi_arvalid_i(io_arvalid),
      .s_axi_arready_o(io_arready),
      .s_axi_arid_i   (io_arid),
      .s_axi_araddr_i (io_araddr),
      .s_axi_arlen_i  (8'(LineBytes / IoStrbW - 1)),
      .s_axi_arsize_i (3'd4),
      .s_axi_arburst_i(2'b01),
      .s_axi_arqos_i  (io_arqos),
      .s_axi_rvalid_o (io_rvalid),
      .s_axi_rready_i (1'b1),
      .s_axi_rid_o    (io_rid),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (io_rresp),
      .s_axi_rlast_o  (io_rlast),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_pstrb_i    ('0),
      .apb_pready_o   (),
      .apb_prdata_o   (),
      .apb_pslverr_o  (),
      .irq_o          ()
  );

  // requests
  req_op_e     [NumAgents-1:0] new_op;
  agent_mask_t                 new_legal;
  agent_mask_t                 resend;
  agent_mask_t                 req_fire;
  agent_mask_t                 snp_here;
  lsel_t       [NumAgents-1:0] req_sel;

  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      automatic lsel_t   sel;
      automatic cstate_e state;
      automatic logic    line_ok;
      automatic logic    slot_free;
      line_ok = (int'(req_line_i[a]) < NumLines);
      sel = line_ok ? lsel_t'(req_line_i[a]) : lsel_t'(0);
      for (int l = NumLines - 1; l >= 0; l--) begin
        if (retried_q[a][l] && (grants_q[a][out_qos_q[a][l]] != '0)) begin
          sel = lsel_t'(l);
        end
      end
      req_sel[a] = sel;
      state = cache_q[a][sel];
      slot_free = !cb_q[a][sel];
      new_op[a] = REQ_READ_SHARED;
      new_legal[a] = 1'b0;
      unique case (req_op_i[a])
        4'd0: begin
          new_op[a] = REQ_READ_SHARED;
          new_legal[a] = (state == CS_I);
        end
        4'd1: begin
          new_op[a] = REQ_READ_UNIQUE;
          new_legal[a] = (state == CS_I);
        end
        4'd2: begin
          new_op[a] = REQ_CLEAN_UNIQUE;
          new_legal[a] = (state == CS_S) || (state == CS_O);
        end
        4'd3: begin
          new_op[a] = REQ_MAKE_UNIQUE;
          new_legal[a] = (state == CS_S) || (state == CS_O);
        end
        4'd4: begin
          new_op[a] = REQ_WRITE_BACK_FULL;
          new_legal[a] = is_dirty(state) && slot_free;
        end
        4'd5: begin
          new_op[a] = REQ_WRITE_CLEAN_FULL;
          new_legal[a] = is_dirty(state) && slot_free;
        end
        4'd6: begin
          new_op[a] = REQ_EVICT;
          new_legal[a] = (state == CS_E) || (state == CS_S);
        end
        4'd7: begin
          new_op[a] = REQ_CLEAN_SHARED;
          new_legal[a] = !is_dirty(state);
        end
        4'd8: begin
          new_op[a] = REQ_CLEAN_INVALID;
          new_legal[a] = (state == CS_I);
        end
        4'd9: begin
          new_op[a] = REQ_MAKE_INVALID;
          new_legal[a] = (state == CS_I);
        end
        default: begin
          new_op[a] = (req_atomic_i[a] == 3'd7) ? REQ_ATOMIC_UMIN :
              req_op_e'(5'(REQ_ATOMIC_ADD) + 5'(req_atomic_i[a]));
          new_legal[a] = (state == CS_I) && slot_free;
        end
      endcase
      new_legal[a] = new_legal[a] && line_ok;

      // a request waits a cycle when a snoop to its line arrives, so the snoop sees the
      // state the request was sent from
      snp_here[a] = snp_valid[a] && (snp_flit[a].line == model_line(sel));
      resend[a] = retried_q[a][sel] && (grants_q[a][out_qos_q[a][sel]] != '0);
      req_fire[a] = (req_go_i[a] || resend[a]) && !snp_here[a] && (req_cr_q[a] != '0) &&
          (resend[a] || (!out_q[a][sel] && !ack_q[a][sel] && new_legal[a]));
      req_valid[a] = req_fire[a];
      req_flit[a] = '0;
      req_flit[a].opcode = resend[a] ? out_op_q[a][sel] : new_op[a];
      req_flit[a].addr = {model_line(sel), LineOffW'(0)};
      req_flit[a].txn_id = txn_t'(sel);
      req_flit[a].qos = resend[a] ? out_qos_q[a][sel] : req_qos_i[a];
      req_flit[a].granted = resend[a];
    end
  end

  // outbound choice: the pick names a pending message if it can, else the first one is
  // sent. Once a message has waited AnswerWait cycles with a credit at hand, the oldest
  // waiting message goes instead, so the solver cannot starve an answer.
  localparam int unsigned OutSlots = SnpSlots + NumLines;
  localparam int unsigned AnswerWait = 4;
  localparam int unsigned AnswerLimit = AnswerWait + OutSlots - 1;
  localparam int unsigned WaitW = 4;

  logic [NumAgents-1:0][OutSlots-1:0]            rsp_ready;
  logic [NumAgents-1:0][OutSlots-1:0]            dat_ready;
  logic [NumAgents-1:0][OutSlots-1:0][WaitW-1:0] rsp_wait_q;
  logic [NumAgents-1:0][OutSlots-1:0][WaitW-1:0] dat_wait_q;
  logic [NumAgents-1:0][         2:0]            rsp_sel;
  logic [NumAgents-1:0][         2:0]            dat_sel;

  function automatic logic [2:0] oldest(logic [OutSlots-1:0] ready,
                                        logic [OutSlots-1:0][WaitW-1:0] wait_time);
    logic [2:0] pick = '0;
    logic [WaitW-1:0] longest = '0;
    for (int i = 0; i < OutSlots; i++) begin
      if (ready[i] && (wait_time[i] > longest)) begin
        pick = 3'(i);
        longest = wait_time[i];
      end
    end
    return pick;
  endfunction

  function automatic logic any_late(logic [OutSlots-1:0] ready,
                                    logic [OutSlots-1:0][WaitW-1:0] wait_time);
    logic late = 1'b0;
    for (int i = 0; i < OutSlots; i++) begin
      late = late || (ready[i] && (wait_time[i] >= WaitW'(AnswerWait)));
    end
    return late;
  endfunction

  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      rsp_ready[a] = {ack_q[a], snp_rsp_q[a]};
      dat_ready[a] = {cb_q[a], snp_dat_q[a]};
      rsp_sel[a]   = rsp_pick_i[a];
      dat_sel[a]   = dat_pick_i[a];
      if ((int'(rsp_pick_i[a]) >= OutSlots) || !rsp_ready[a][rsp_sel[a]]) begin
        for (int i = OutSlots - 1; i >= 0; i--) begin
          if (rsp_ready[a][i]) begin
            rsp_sel[a] = 3'(i);
          end
        end
      end
      if ((int'(dat_pick_i[a]) >= OutSlots) || !dat_ready[a][dat_sel[a]]) begin
        for (int i = OutSlots - 1; i >= 0; i--) begin
          if (dat_ready[a][i]) begin
            dat_sel[a] = 3'(i);
          end
        end
      end
      if (any_late(rsp_ready[a], rsp_wait_q[a])) begin
        rsp_sel[a] = oldest(rsp_ready[a], rsp_wait_q[a]);
      end
      if (any_late(dat_ready[a], dat_wait_q[a])) begin
        dat_sel[a] = oldest(dat_ready[a], dat_wait_q[a]);
      end

      rspi_valid[a] = 1'b0;
      rspi_flit[a]  = '0;
      if (rspi_cr_q[a] != '0) begin
        if (int'(rsp_sel[a]) < SnpSlots) begin
          rspi_valid[a] = snp_rsp_q[a][rsp_sel[a]];
          rspi_flit[a]  = snp_rsp_flit_q[a][rsp_sel[a]];
        end else if (int'(rsp_sel[a]) < OutSlots) begin
          rspi_valid[a]       = ack_q[a][rsp_sel[a]-SnpSlots];
          rspi_flit[a].opcode = RSPI_COMP_ACK;
          rspi_flit[a].trk    = ack_trk_q[a][rsp_sel[a]-SnpSlots];
        end
      end
      dati_valid[a] = 1'b0;
      dati_flit[a]  = '0;
      if (dati_cr_q[a] != '0) begin
        if (int'(dat_sel[a]) < SnpSlots) begin
          dati_valid[a] = snp_dat_q[a][dat_sel[a]];
          dati_flit[a]  = head_flit(snp_dat_flit_q[a][dat_sel[a]]);
        end else if (int'(dat_sel[a]) < OutSlots) begin
          dati_valid[a] = cb_q[a][dat_sel[a]-SnpSlots];
          dati_flit[a]  = head_flit(cb_flit_q[a][dat_sel[a]-SnpSlots]);
        end
      end
    end
  end

  // credits returned to the home
  for (genvar a = 0; a < NumAgents; a++) begin : g_credit
    assign snp_credit[a]  = (snp_owe_q[a] != '0);
    assign rspo_credit[a] = (rspo_owe_q[a] != '0);
    assign dato_credit[a] = (dato_owe_q[a] != '0);
  end

  // agent state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_q        <= '{default: '{default: CS_I}};
      copy_q         <= '{default: '{default: CS_I}};
      out_q          <= '0;
      out_op_q       <= '{default: '{default: REQ_READ_SHARED}};
      out_qos_q      <= '0;
      retried_q      <= '0;
      out_age_q      <= '0;
      retry_age_q    <= '0;
      retry_io_q     <= '0;
      grants_q       <= '0;
      snp_rsp_q      <= '0;
      snp_rsp_flit_q <= '0;
      snp_dat_q      <= '0;
      snp_dat_flit_q <= '0;
      ack_q          <= '0;
      ack_trk_q      <= '0;
      cb_q           <= '0;
      cb_flit_q      <= '0;
      req_cr_q       <= '0;
      rspi_cr_q      <= '0;
      dati_cr_q      <= '0;
      snp_owe_q      <= '{default: CountW'(OfferSlots)};
      rspo_owe_q     <= '{default: CountW'(OfferSlots)};
      dato_owe_q     <= '{default: CountW'(OfferSlots)};
      rsp_wait_q     <= '0;
      dat_wait_q     <= '0;
    end else begin
      for (int a = 0; a < NumAgents; a++) begin
        // credits
        req_cr_q[a]   <= req_cr_q[a] + CountW'(req_credit[a]) - CountW'(req_valid[a]);
        rspi_cr_q[a]  <= rspi_cr_q[a] + CountW'(rspi_credit[a]) - CountW'(rspi_valid[a]);
        dati_cr_q[a]  <= dati_cr_q[a] + CountW'(dati_credit[a]) - CountW'(dati_valid[a]);
        snp_owe_q[a]  <= snp_owe_q[a] + CountW'(snp_valid[a]) - CountW'(snp_credit[a]);
        rspo_owe_q[a] <= rspo_owe_q[a] + CountW'(rspo_valid[a]) - CountW'(rspo_credit[a]);
        dato_owe_q[a] <= dato_owe_q[a] + CountW'(dato_valid[a]) - CountW'(dato_credit[a]);

        // grants held per class, taken by a resend and added by CreditGrant
        for (int c = 0; c < NumClasses; c++) begin
          automatic
          logic
          take = req_fire[a] && resend[a] && (out_qos_q[a][req_sel[a]] == class_t'(c));
          automatic
          logic
          give = rspo_valid[a] && (rspo_flit[a].opcode == RSPO_CREDIT_GRANT) &&
              (rspo_flit[a].qos == class_t'(c));
          grants_q[a][c] <= grants_q[a][c] + 3'(give) - 3'(take);
        end

        // ages
        for (int l = 0; l < NumLines; l++) begin
          out_age_q[a][l] <= (out_q[a][l] && !retried_q[a][l]) ?
              out_age_q[a][l] + CountW'(out_age_q[a][l] != '1) : '0;
          retry_age_q[a][l] <= (retried_q[a][l] && (grants_q[a][out_qos_q[a][l]] == '0)) ?
              retry_age_q[a][l] + CountW'(retry_age_q[a][l] != '1) : '0;
          retry_io_q[a][l] <= retried_q[a][l] && (grants_q[a][out_qos_q[a][l]] == '0) &&
              (retry_io_q[a][l] || io_busy);
        end

        // waits of pending messages
        for (int i = 0; i < OutSlots; i++) begin
          automatic logic rsp_gone = rspi_valid[a] && (int'(rsp_sel[a]) == i);
          automatic logic dat_gone = dati_valid[a] && (int'(dat_sel[a]) == i);
          rsp_wait_q[a][i] <= (rsp_ready[a][i] && !rsp_gone) ?
              rsp_wait_q[a][i] + WaitW'((rspi_cr_q[a] != '0) && (rsp_wait_q[a][i] != '1)) : '0;
          dat_wait_q[a][i] <= (dat_ready[a][i] && !dat_gone) ?
              dat_wait_q[a][i] + WaitW'((dati_cr_q[a] != '0) && (dat_wait_q[a][i] != '1)) : '0;
        end

        // outbound messages leave
        if (rspi_valid[a]) begin
          if (int'(rsp_sel[a]) < SnpSlots) begin
            snp_rsp_q[a][rsp_sel[a]] <= 1'b0;
          end else begin
            ack_q[a][rsp_sel[a]-SnpSlots] <= 1'b0;
          end
        end
        if (dati_valid[a]) begin
          if (int'(dat_sel[a]) < SnpSlots) begin
            if (dati_flit[a].last) begin
              snp_dat_q[a][dat_sel[a]] <= 1'b0;
            end else begin
              snp_dat_flit_q[a][dat_sel[a]].beat <= 1'b1;
              snp_dat_flit_q[a][dat_sel[a]].last <= 1'b1;
            end
          end else begin
            if (dati_flit[a].last) begin
              cb_q[a][dat_sel[a]-SnpSlots] <= 1'b0;
            end else begin
              cb_flit_q[a][dat_sel[a]-SnpSlots].beat <= 1'b1;
              cb_flit_q[a][dat_sel[a]-SnpSlots].last <= 1'b1;
            end
          end
        end

        // new request or resend
        if (req_fire[a]) begin
          automatic lsel_t sel = req_sel[a];
          out_q[a][sel] <= 1'b1;
          if (resend[a]) begin
            retried_q[a][sel] <= 1'b0;
          end else begin
            out_op_q[a][sel]  <= new_op[a];
            out_qos_q[a][sel] <= req_qos_i[a];
            if (new_op[a] inside {REQ_WRITE_BACK_FULL, REQ_EVICT}) begin
              cache_q[a][sel] <= CS_I;
            end
            if (new_op[a] inside {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL}) begin
              copy_q[a][sel] <= cache_q[a][sel];
            end
          end
        end

        // silent drop of a clean line, and a store to an E line
        if (!req_fire[a] && !snp_here[a] && !out_q[a][req_sel[a]]) begin
          if (drop_go_i[a] && (cache_q[a][req_sel[a]] inside {CS_E, CS_S})) begin
            cache_q[a][req_sel[a]] <= CS_I;
          end else if (store_go_i[a] && (cache_q[a][req_sel[a]] == CS_E)) begin
            cache_q[a][req_sel[a]] <= CS_M;
          end
        end

        // snoops, answered from the copy-back buffer while a write-back waits for its DBID
        if (snp_valid[a]) begin
          automatic lsel_t sel = lsel_t'(snp_flit[a].line - line_t'(1));
          automatic
          logic
          from_copy = out_q[a][sel] &&
              (out_op_q[a][sel] inside {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL});
          automatic cstate_e prior = from_copy ? copy_q[a][sel] : cache_q[a][sel];
          automatic cstate_e next = prior;
          automatic logic fwd_data = 1'b0;
          automatic logic home_data = 1'b0;
          automatic cstate_e fwd_grant = CS_S;
          automatic rspi_flit_t rsp = '0;
          automatic dati_head_t dat = '0;
          if (prior != CS_I) begin
            unique case (snp_flit[a].opcode)
              SNP_SHARED: begin
                fwd_data  = (prior != CS_S);
                fwd_grant = CS_S;
                next      = is_dirty(prior) ? CS_O : CS_S;
              end
              SNP_UNIQUE: begin
                if (snp_flit[a].fwd) begin
                  fwd_data  = (prior != CS_S);
                  fwd_grant = is_dirty(prior) ? CS_M : CS_E;
                end else begin
                  home_data = is_dirty(prior);
                end
                next = CS_I;
              end
              SNP_ONCE: begin
                home_data = (prior != CS_S);
              end
              SNP_CLEAN_SHARED: begin
                home_data = is_dirty(prior);
                next      = CS_S;
              end
              default: begin
                home_data = is_dirty(prior) && (snp_flit[a].opcode == SNP_CLEAN_INVALID);
                next      = CS_I;
              end
            endcase
          end
          rsp.opcode     = RSPI_SNP_RESP;
          rsp.trk        = snp_flit[a].trk;
          rsp.kept       = next;
          rsp.fwded      = fwd_data;
          rsp.data_home  = home_data;
          rsp.dirty      = is_dirty(prior);
          dat.opcode     = fwd_data ? DATI_FWD_DATA : DATI_SNP_DATA;
          dat.trk        = snp_flit[a].trk;
          dat.fwd_agent  = snp_flit[a].fwd_agent;
          dat.fwd_txn_id = snp_flit[a].fwd_txn_id;
          dat.grant      = fwd_grant;
          dat.dirty      = home_data && is_dirty(prior);
          snp_rsp_q[a][snp_flit[a].trk]      <= 1'b1;
          snp_rsp_flit_q[a][snp_flit[a].trk] <= rsp;
          if (fwd_data || home_data) begin
            snp_dat_q[a][snp_flit[a].trk]      <= 1'b1;
            snp_dat_flit_q[a][snp_flit[a].trk] <= dat;
          end
          if (from_copy) begin
            copy_q[a][sel] <= next;
          end
          if (!from_copy || (out_op_q[a][sel] == REQ_WRITE_CLEAN_FULL)) begin
            cache_q[a][sel] <= next;
          end
        end

        // responses
        if (rspo_valid[a]) begin
          automatic lsel_t sel = lsel_t'(rspo_flit[a].txn_id);
          unique case (rspo_flit[a].opcode)
            RSPO_RETRY_ACK: begin
              retried_q[a][sel] <= 1'b1;
            end
            RSPO_CREDIT_GRANT: begin
            end
            RSPO_COMP_DBID: begin
              automatic cstate_e kept = copy_q[a][sel];
              cb_q[a][sel] <= 1'b1;
              cb_flit_q[a][sel] <= '0;
              cb_flit_q[a][sel].trk <= rspo_flit[a].trk;
              if (is_atomic(out_op_q[a][sel])) begin
                cb_flit_q[a][sel].opcode <= DATI_ATOMIC_DATA;
              end else begin
                out_q[a][sel] <= 1'b0;
                cb_flit_q[a][sel].opcode <= (kept == CS_I) ? DATI_COPY_CANCEL : DATI_COPY_BACK;
                cb_flit_q[a][sel].dirty <= is_dirty(kept);
                cb_flit_q[a][sel].last <= (kept == CS_I);
                copy_q[a][sel] <= CS_I;
                if (out_op_q[a][sel] == REQ_WRITE_CLEAN_FULL) begin
                  cache_q[a][sel] <= (kept == CS_M) ? CS_E : (kept == CS_O) ? CS_S : kept;
                end
              end
            end
            default: begin
              automatic cstate_e held = cache_q[a][sel];
              out_q[a][sel] <= 1'b0;
              if (out_op_q[a][sel] == REQ_CLEAN_UNIQUE) begin
                cache_q[a][sel] <= ((held == CS_O) || (rspo_flit[a].grant == CS_M)) ? CS_M : CS_E;
              end else if (out_op_q[a][sel] == REQ_MAKE_UNIQUE) begin
                cache_q[a][sel] <= CS_M;
              end
              if (out_op_q[a][sel] inside {REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE}) begin
                ack_q[a][sel]     <= 1'b1;
                ack_trk_q[a][sel] <= rspo_flit[a].trk;
              end
            end
          endcase
        end

        // line data, acted on at its last beat
        if (dato_valid[a] && dato_flit[a].last) begin
          automatic lsel_t   sel = lsel_t'(dato_flit[a].txn_id);
          automatic cstate_e held = cache_q[a][sel];
          out_q[a][sel] <= 1'b0;
          if (!is_atomic(out_op_q[a][sel])) begin
            ack_q[a][sel]     <= 1'b1;
            ack_trk_q[a][sel] <= dato_flit[a].trk;
            if ((out_op_q[a][sel] == REQ_CLEAN_UNIQUE) && (held inside {CS_S, CS_O})) begin
              cache_q[a][sel] <= ((held == CS_O) || (dato_flit[a].grant == CS_M)) ? CS_M : CS_E;
            end else begin
              cache_q[a][sel] <= dato_flit[a].grant;
            end
          end
        end
      end
    end
  end

  // SF shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sf_q <= '0;
    end else if (u_top.u_req_pipe.u_sf_array.wr_valid_i) begin
      sf_q <= u_top.u_req_pipe.u_sf_array.wr_words_i;
    end
  end

  // tracker view
  trk_phase_e  [NumTrackers-1:0] trk_phase;
  line_t       [NumTrackers-1:0] trk_line;
  agent_mask_t [NumTrackers-1:0] trk_snp_owed;
  trk_mask_t                     trk_evict;
  txn_t        [NumTrackers-1:0] trk_txn;

  for (genvar t = 0; t < NumTrackers; t++) begin : g_trk_view
    assign trk_phase[t] = u_top.u_trackers.phase[t];
    assign trk_line[t] = u_top.u_trackers.line[t];
    assign trk_snp_owed[t] = u_top.u_snoop.answer_q[t] |
        ({NumAgents{u_top.u_trackers.g_entry[t].u_entry.work_q.snp_send}} &
         u_top.u_trackers.g_entry[t].u_entry.snp_targets_q);
    assign trk_evict[t] = u_top.u_trackers.g_entry[t].u_entry.evict_q;
    assign trk_txn[t] = u_top.u_trackers.route[t].txn_id;
  end

  // pipeline and tracker invariants for the unbounded proofs
  localparam int unsigned Stages = 4;

  logic       [       Stages:1] stage_valid;
  pipe_kind_e [       Stages:1] stage_kind;
  logic       [       Stages:1] stage_has_trk;
  trk_t       [       Stages:1] stage_trk;
  line_t      [       Stages:1] stage_line;
  logic       [       Stages:1] stage_new;
  trk_mask_t  [       Stages:1] stage_tails;
  trk_mask_t  [       Stages:1] stage_own;
  logic       [       Stages:1] stage_phase_ok;
  logic       [       Stages:1] stage_alone;
  trk_mask_t                    trk_busy;
  trk_mask_t                    trk_staged;
  trk_mask_t                    has_succ;
  trk_mask_t                    pin_valid;
  way_t       [NumTrackers-1:0] pin_way;
  trk_mask_t                    p2_chain;
  trk_mask_t                    p3_chain;
  logic                         second;
  logic                         p4_chains;
  logic                         reent_valid;
  trk_t                         reent_idx;
  logic                         reent_held_ok;
  logic                         reent_offer_ok;
  logic       [            1:0] chain_off_line;
  trk_mask_t                    unpinned;

  assign trk_busy = u_top.u_trackers.busy;
  assign has_succ = u_top.u_trackers.has_succ;
  assign pin_valid = u_top.u_trackers.pin_valid;
  assign pin_way = u_top.u_trackers.pin_way;
  assign p2_chain = u_top.u_req_pipe.u_hazard.p2_chain_q;
  assign p3_chain = u_top.u_req_pipe.u_hazard.p3_chain_q;
  assign second = (u_top.u_req_pipe.u_hazard.p2_second_q != '0) ||
      u_top.u_req_pipe.u_hazard.p2_evict_second_q || u_top.u_req_pipe.u_hazard.p3_second_q;
  assign p4_chains = u_top.u_req_pipe.p4_act_q.act inside {ACT_CHAIN, ACT_BOUNCE};
  assign reent_valid = u_top.u_trackers.u_reent.valid_q;
  assign reent_idx = u_top.u_trackers.u_reent.idx_q;
  assign reent_held_ok = !reent_valid || u_top.u_trackers.reent_want[reent_idx];
  assign reent_offer_ok = !reent_valid ||
      (u_top.u_trackers.u_reent.offer_q == u_top.u_trackers.reent_offer[reent_idx]);

  for (genvar s = 1; s <= Stages; s++) begin : g_stage
    trk_mask_t own;

    assign stage_valid[s] = u_top.u_req_pipe.stage_valid_q[s];
    assign stage_kind[s] = u_top.u_req_pipe.stage_kind_q[s];
    assign stage_has_trk[s] = u_top.u_req_pipe.stage_has_trk_q[s];
    assign stage_trk[s] = u_top.u_req_pipe.stage_trk_q[s];
    assign stage_line[s] = addr_line(u_top.u_req_pipe.stage_req_q[s].addr);
    assign stage_new[s] = stage_valid[s] && (stage_kind[s] == PIPE_NEW);
    assign own = stage_has_trk[s] ? trk_mask_t'(1) << stage_trk[s] : '0;
    assign stage_own[s] = own;

    always_comb begin
      stage_tails[s] = '0;
      stage_alone[s] = 1'b1;
      for (int t = 0; t < NumTrackers; t++) begin
        if (trk_busy[t] && (trk_line[t] == stage_line[s]) && !own[t]) begin
          stage_tails[s][t] = !has_succ[t];
          stage_alone[s] = stage_alone[s] && (trk_phase[t] == TRK_CHAIN);
        end
      end
    end

    assign stage_phase_ok[s] = !(stage_valid[s] && stage_has_trk[s]) ||
        (((s == 1) && (stage_kind[s] == PIPE_NEW)) ? (trk_phase[stage_trk[s]] == TRK_IDLE) :
                                                      (trk_phase[stage_trk[s]] == TRK_PASS));

    logic line_ok;
    logic walk_ok;
    logic fresh_ok;
    logic reentry_ok;

    assign line_ok = !(stage_valid[s] && stage_has_trk[s] &&
                       (trk_phase[stage_trk[s]] == TRK_PASS)) ||
        (trk_line[stage_trk[s]] == stage_line[s]);
    assign walk_ok = !(stage_valid[s] && (stage_kind[s] == PIPE_WALK)) || !stage_has_trk[s];
    assign fresh_ok = !(stage_new[s] && stage_has_trk[s] && (s > 1)) || !has_succ[stage_trk[s]];
    assign reentry_ok = !(stage_valid[s] && (stage_kind[s] inside {PIPE_WAKE, PIPE_REPLAY})) ||
        stage_alone[s];

    `NHN_INVARIANT(i_stage_phase, stage_phase_ok[s])
    `NHN_INVARIANT(i_stage_line, line_ok)
    `NHN_INVARIANT(i_walk_untracked, walk_ok)
    `NHN_INVARIANT(i_stage_trackerless, !stage_valid[s] || stage_has_trk[s] ||
                   (stage_kind[s] == PIPE_WALK) || (stage_new[s] &&
                   (u_top.u_req_pipe.stage_req_q[s].opcode == REQ_EVICT)))
    `NHN_INVARIANT(i_new_no_successor, fresh_ok)
    `NHN_INVARIANT(i_reentry_alone, reentry_ok)
  end

  always_comb begin
    trk_staged = '0;
    for (int s = 1; s <= Stages; s++) begin
      if (stage_valid[s] && stage_has_trk[s] && !((s == 1) && (stage_kind[s] == PIPE_NEW))) begin
        trk_staged[stage_trk[s]] = 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NumTrackers; t++) begin : g_trk_staged
    `NHN_INVARIANT(i_pass_staged, (trk_phase[t] != TRK_PASS) || trk_staged[t])
  end

  always_comb begin
    chain_off_line = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_busy[t] && (trk_line[t] != stage_line[2]) && p2_chain[t]) begin
        chain_off_line[0] = 1'b1;
      end
      if (trk_busy[t] && (trk_line[t] != stage_line[3]) && p3_chain[t]) begin
        chain_off_line[1] = 1'b1;
      end
    end
  end

  // a pass reads the set as the posted writes left it, and an executing tracker pins its way
  always_comb begin
    unpinned = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      for (int w = 0; w < SfWays; w++) begin
        automatic sf_entry_t entry = word_entry(sf_q[w]);
        automatic logic held = (entry.state != SF_I) && (entry.tag == line_tag(trk_line[t]));
        automatic logic pinned = pin_valid[t] && (pin_way[t] == way_t'(w));
        if (trk_busy[t] && (trk_phase[t] == TRK_EXEC) && !trk_evict[t] && held && !pinned) begin
          unpinned[t] = 1'b1;
        end
      end
    end
  end

  // The one set is held by the RAM, or by the write buffer while a posted write waits. P2 reads
  // it as the posted writes left it, because the interlock keeps other passes of the set out.
  sf_set_words_t sf_stored;
  logic          sf_buffered;

  for (genvar w = 0; w < SfWays; w++) begin : g_sf_stored
    assign sf_stored[w] =
        u_top.u_req_pipe.u_sf_array.g_bank[0].u_bank.g_way[w].u_ram.g_flops.mem_q[0];
  end

  assign sf_buffered = (u_top.u_req_pipe.u_sf_array.g_bank[0].u_bank.count_q != '0);

  `NHN_INVARIANT(i_sf_stored, !u_top.init_done ||
                 ((u_top.u_req_pipe.u_sf_array.g_bank[0].u_bank.count_q <= 1) &&
                  (sf_buffered ? (u_top.u_req_pipe.u_sf_array.g_bank[0].u_bank.buf_words_q[
                   u_top.u_req_pipe.u_sf_array.g_bank[0].u_bank.head_q] == sf_q) :
                   (sf_stored == sf_q))))
  `NHN_INVARIANT(i_read_p2, !stage_valid[2] || (stage_kind[2] == PIPE_WALK) ||
                 (u_top.u_req_pipe.p2_words == sf_q))

  `NHN_INVARIANT(i_chain_line, chain_off_line == '0)
  `NHN_INVARIANT(
      i_read_current,
      !stage_valid[3] || (stage_kind[3] == PIPE_WALK) || (u_top.u_req_pipe.p3_words_q == sf_q))
  `NHN_INVARIANT(i_exec_pinned, unpinned == '0)
  `NHN_INVARIANT(i_reentry_held, reent_held_ok)
  `NHN_INVARIANT(i_reentry_offer, reent_offer_ok)
  `NHN_INVARIANT(i_init_quiet, u_top.init_done || ((stage_valid == '0) && (trk_busy == '0)))
  `NHN_INVARIANT(i_chain_at_p2, stage_new[2] || (p2_chain == '0))
  `NHN_INVARIANT(i_chain_at_p3, stage_new[3] || (p3_chain == '0))
  `NHN_INVARIANT(i_chain_not_own,
                 ((p2_chain & stage_own[2]) == '0) && ((p3_chain & stage_own[3]) == '0))
  `NHN_INVARIANT(i_chain_tail_p2, (p2_chain & trk_busy & has_succ) == '0)
  `NHN_INVARIANT(i_chain_tail_p3, (p3_chain & trk_busy & has_succ) == '0)
  `NHN_INVARIANT(i_tails_at_p2, !stage_new[2] || ((stage_tails[2] & ~p2_chain) == '0))
  `NHN_INVARIANT(i_tails_at_p3, !stage_new[3] || ((stage_tails[3] & ~p3_chain) == '0))
  `NHN_INVARIANT(i_tails_at_p4, !stage_new[4] || (stage_tails[4] == '0) || p4_chains)
  `NHN_INVARIANT(i_no_refusal, (u_top.u_trackers.refused & trk_busy) == '0)
  `NHN_INVARIANT(i_no_second, !second)

  // outstanding requests of the agent models
  // An outstanding request sits in exactly one place at the home until its last completion is
  // queued for RSP_OUT: an ingress slot, a pass, a tracker, or a completion in a queue. A tracker
  // that waits only for CompAck is kept apart, because its CompData can still be on its way.
  localparam int unsigned AgentSlots = NumAgents * ReqCredits;
  localparam int unsigned RspQueueDepth = 2;
  localparam int unsigned PlaceW = 5;

  typedef logic [PlaceW-1:0] place_count_t;

  function automatic logic model_txn(req_t req);
    return (int'(req.txn_id) < NumLines) &&
        (addr_line(req.addr) == model_line(lsel_t'(req.txn_id)));
  endfunction

  req_t         [NumTrackers-1:0]              trk_req;
  trk_mask_t                                   trk_live;
  trk_mask_t                                   trk_alu_wait;
  trk_mask_t                                   trk_dbid_send;
  trk_mask_t                                   trk_data_want;
  trk_mask_t                                   trk_snp_wait;
  trk_mask_t                                   trk_snp_send;
  trk_mask_t                                   trk_ack_only;
  place_count_t [NumAgents-1:0][NumLines-1:0]  home_places;
  place_count_t [NumAgents-1:0][NumLines-1:0]  request_places;
  place_count_t [NumAgents-1:0][NumLines-1:0]  queued_places;
  logic                                        places_named;
  trk_mask_t    [NumAgents-1:0]                ack_buffered;
  agent_mask_t                                 queued_named;
  agent_mask_t                                 pend_matched;
  logic         [NumAgents-1:0][RspQueueDepth-1:0] dbid_live;
  trk_t         [NumAgents-1:0][RspQueueDepth-1:0] dbid_trk;
  txn_t         [NumAgents-1:0][RspQueueDepth-1:0] dbid_txn;

  for (genvar t = 0; t < NumTrackers; t++) begin : g_trk_live
    logic pending;

    assign pending = u_top.u_trackers.g_entry[t].u_entry.work_q.comp_send ||
        u_top.u_trackers.g_entry[t].u_entry.work_q.dbid_send ||
        u_top.u_trackers.g_entry[t].u_entry.cdata_left;
    assign trk_req[t] = u_top.u_trackers.g_entry[t].u_entry.req_q;
    assign trk_alu_wait[t] = u_top.u_trackers.g_entry[t].u_entry.work_q.alu_wait;
    assign trk_dbid_send[t] = u_top.u_trackers.g_entry[t].u_entry.work_q.dbid_send;
    assign trk_data_want[t] = u_top.u_trackers.g_entry[t].u_entry.work_q.data_want;
    assign trk_snp_wait[t] = u_top.u_trackers.g_entry[t].u_entry.work_q.snp_wait;
    assign trk_snp_send[t] = u_top.u_trackers.g_entry[t].u_entry.work_q.snp_send;
    assign trk_ack_only[t] = u_top.u_trackers.open[t] && u_top.u_trackers.ack_wait[t] &&
        !pending;
    assign trk_live[t] = u_top.u_trackers.open[t] && !trk_ack_only[t] &&
        (trk_phase[t] != TRK_PASS);
  end

  // completions queued for RSP_OUT, and CompAcks in the RSP_IN buffer
  for (genvar a = 0; a < NumAgents; a++) begin : g_queued
    always_comb begin
      automatic int ptr;
      queued_places[a] = '0;
      ack_buffered[a] = '0;
      queued_named[a] = 1'b1;

      ptr = int'(u_top.u_rsp_out.g_port[a].u_port.u_trk_queue.rd_ptr_q);
      for (int k = 0; k < RspQueueDepth; k++) begin
        automatic rspo_flit_t flit = u_top.u_rsp_out.g_port[a].u_port.u_trk_queue.mem_q[ptr];
        dbid_live[a][k] = (k < int'(u_top.u_rsp_out.g_port[a].u_port.u_trk_queue.count_q)) &&
            (flit.opcode == RSPO_COMP_DBID);
        dbid_trk[a][k] = flit.trk;
        dbid_txn[a][k] = flit.txn_id;
        if (k < int'(u_top.u_rsp_out.g_port[a].u_port.u_trk_queue.count_q)) begin
          if ((int'(flit.txn_id) >= NumLines) ||
              !(flit.opcode inside {RSPO_COMP, RSPO_COMP_DBID})) begin
            queued_named[a] = 1'b0;
          end
          if ((int'(flit.txn_id) < NumLines) &&
              ((flit.opcode == RSPO_COMP) ||
               ((flit.opcode == RSPO_COMP_DBID) && !is_atomic(out_op_q[a][flit.txn_id])))) begin
            queued_places[a][flit.txn_id] = queued_places[a][flit.txn_id] + place_count_t'(1);
          end
        end
        ptr = (ptr == RspQueueDepth - 1) ? 0 : ptr + 1;
      end

      ptr = int'(u_top.u_rsp_out.g_port[a].u_port.u_evict_queue.rd_ptr_q);
      for (int k = 0; k < ReqCredits; k++) begin
        automatic rspo_flit_t flit = u_top.u_rsp_out.g_port[a].u_port.u_evict_queue.mem_q[ptr];
        if (k < int'(u_top.u_rsp_out.g_port[a].u_port.u_evict_queue.count_q)) begin
          if ((int'(flit.txn_id) >= NumLines) || (flit.opcode != RSPO_COMP)) begin
            queued_named[a] = 1'b0;
          end
          if (int'(flit.txn_id) < NumLines) begin
            queued_places[a][flit.txn_id] = queued_places[a][flit.txn_id] + place_count_t'(1);
          end
        end
        ptr = (ptr == ReqCredits - 1) ? 0 : ptr + 1;
      end

      ptr = int'(u_top.u_rsp_out.g_port[a].u_port.u_retry_queue.rd_ptr_q);
      for (int k = 0; k < RspQueueDepth; k++) begin
        automatic rspo_flit_t flit = u_top.u_rsp_out.g_port[a].u_port.u_retry_queue.mem_q[ptr];
        if (k < int'(u_top.u_rsp_out.g_port[a].u_port.u_retry_queue.count_q)) begin
          if ((int'(flit.txn_id) >= NumLines) || (flit.opcode != RSPO_RETRY_ACK)) begin
            queued_named[a] = 1'b0;
          end
          if (int'(flit.txn_id) < NumLines) begin
            queued_places[a][flit.txn_id] = queued_places[a][flit.txn_id] + place_count_t'(1);
          end
        end
        ptr = (ptr == RspQueueDepth - 1) ? 0 : ptr + 1;
      end

      ptr = int'(u_top.u_rsp_out.g_port[a].u_port.u_grant_queue.rd_ptr_q);
      for (int k = 0; k < RspQueueDepth; k++) begin
        automatic rspo_flit_t flit = u_top.u_rsp_out.g_port[a].u_port.u_grant_queue.mem_q[ptr];
        if ((k < int'(u_top.u_rsp_out.g_port[a].u_port.u_grant_queue.count_q)) &&
            (flit.opcode != RSPO_CREDIT_GRANT)) begin
          queued_named[a] = 1'b0;
        end
        ptr = (ptr == RspQueueDepth - 1) ? 0 : ptr + 1;
      end
      if (u_top.u_rsp_out.grant_push_q[a] &&
          (u_top.u_rsp_out.grant_flit_q.opcode != RSPO_CREDIT_GRANT)) begin
        queued_named[a] = 1'b0;
      end

      ptr = int'(u_top.u_rsp_in.g_agent[a].u_buffer.rd_ptr_q);
      for (int k = 0; k < RspInCredits; k++) begin
        automatic rspi_flit_t flit = u_top.u_rsp_in.g_agent[a].u_buffer.mem_q[ptr];
        if (k < int'(u_top.u_rsp_in.g_agent[a].u_buffer.count_q)) begin
          if (flit.opcode == RSPI_COMP_ACK) begin
            if (ack_buffered[a][flit.trk]) begin
              queued_named[a] = 1'b0;
            end
            ack_buffered[a][flit.trk] = 1'b1;
          end
          if (!(flit.opcode inside {RSPI_SNP_RESP, RSPI_COMP_ACK})) begin
            queued_named[a] = 1'b0;
          end
        end
        ptr = (ptr == RspInCredits - 1) ? 0 : ptr + 1;
      end
    end

    // the unsent Evict Comps of the hazard check are those of the RSP_OUT queue, in order
    always_comb begin
      automatic int pend_ptr = int'(u_top.u_req_pipe.u_hazard.pend_rd_q[a]);
      automatic int queue_ptr = int'(u_top.u_rsp_out.g_port[a].u_port.u_evict_queue.rd_ptr_q);
      pend_matched[a] = ($countones(u_top.u_req_pipe.u_hazard.pend_valid_q[a]) ==
                         int'(u_top.u_rsp_out.g_port[a].u_port.u_evict_queue.count_q));
      for (int k = 0; k < ReqCredits; k++) begin
        automatic rspo_flit_t flit =
            u_top.u_rsp_out.g_port[a].u_port.u_evict_queue.mem_q[queue_ptr];
        if (u_top.u_req_pipe.u_hazard.pend_valid_q[a][pend_ptr] &&
            ((int'(flit.txn_id) >= NumLines) ||
             (u_top.u_req_pipe.u_hazard.pend_line_q[a][pend_ptr] !=
              model_line(lsel_t'(flit.txn_id))))) begin
          pend_matched[a] = 1'b0;
        end
        pend_ptr  = (pend_ptr == ReqCredits - 1) ? 0 : pend_ptr + 1;
        queue_ptr = (queue_ptr == ReqCredits - 1) ? 0 : queue_ptr + 1;
      end
    end

    `NHN_INVARIANT(i_pend_queued, pend_matched[a])
    `NHN_INVARIANT(i_queued_named, queued_named[a])
  end

  // places at the home: slots, passes, trackers, the atomic CompData engine, the RetryAck
  // choice and the queues above
  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        home_places[a][l] = request_places[a][l] + queued_places[a][l];
      end
    end
  end

  always_comb begin
    request_places = '0;
    places_named = '1;

    for (int slot = 0; slot < AgentSlots; slot++) begin
      automatic req_t req = u_top.u_ingress.u_slots.slot_req_q[slot];
      if (u_top.u_ingress.u_slots.slot_valid_q[slot] && !u_top.u_ingress.u_slots.slot_bad_q[slot]) begin
        if (!model_txn(req) || (out_op_q[slot/ReqCredits][req.txn_id] != req.opcode)) begin
          places_named = '0;
        end else begin
          request_places[slot/ReqCredits][req.txn_id] =
              request_places[slot/ReqCredits][req.txn_id] + place_count_t'(1);
        end
      end
    end

    for (int s = 1; s <= Stages; s++) begin
      automatic req_t req = u_top.u_req_pipe.stage_req_q[s];
      if (stage_valid[s] && (stage_kind[s] != PIPE_WALK) && (int'(req.src) < NumAgents) &&
          !(stage_new[s] && !stage_has_trk[s] && (req.opcode == REQ_EVICT))) begin
        if (!model_txn(req) || (out_op_q[req.src][req.txn_id] != req.opcode)) begin
          places_named = '0;
        end else begin
          request_places[req.src][req.txn_id] =
              request_places[req.src][req.txn_id] + place_count_t'(1);
        end
      end
    end

    for (int t = 0; t < NumTrackers; t++) begin
      automatic req_t req = trk_req[t];
      if (u_top.u_trackers.open[t] &&
          (!model_txn(req) || (out_op_q[req.src][req.txn_id] != req.opcode))) begin
        places_named = '0;
      end else if (trk_live[t]) begin
        request_places[req.src][req.txn_id] =
            request_places[req.src][req.txn_id] + place_count_t'(1);
      end
    end

    if (u_top.u_data_path.u_atomic.out_busy_q) begin
      automatic agent_t agent = u_top.u_data_path.u_atomic.out_agent_q;
      automatic txn_t txn = u_top.u_data_path.u_atomic.out_txn_q;
      if (int'(txn) >= NumLines) begin
        places_named = '0;
      end else begin
        request_places[agent][txn] = request_places[agent][txn] + place_count_t'(1);
      end
    end

    if (u_top.u_ingress.u_retry.fire_q &&
        (u_top.u_ingress.retry_rsp_o.flit.opcode == RSPO_RETRY_ACK)) begin
      automatic rspo_req_t rsp = u_top.u_ingress.retry_rsp_o;
      if (int'(rsp.flit.txn_id) >= NumLines) begin
        places_named = '0;
      end else begin
        request_places[rsp.agent][rsp.flit.txn_id] =
            request_places[rsp.agent][rsp.flit.txn_id] + place_count_t'(1);
      end
    end
  end

  for (genvar a = 0; a < NumAgents; a++) begin : g_outstanding
    for (genvar l = 0; l < NumLines; l++) begin : g_line
      `NHN_INVARIANT(i_req_one_place, home_places[a][l] <= place_count_t'(1))
      `NHN_INVARIANT(i_req_outstanding,
                     (home_places[a][l] == '0) || (out_q[a][l] && !retried_q[a][l]))
    end
  end

  // a tracker that waits for CompAck only is owed it by its agent
  for (genvar t = 0; t < NumTrackers; t++) begin : g_ack_owed
    agent_t agent;
    lsel_t  sel;
    logic   owed;

    assign agent = agent_t'(trk_req[t].src);
    assign sel = lsel_t'(trk_req[t].txn_id);
    assign owed = out_q[agent][sel] || ack_buffered[agent][t] ||
        (ack_q[agent][sel] && (ack_trk_q[agent][sel] == trk_t'(t)));

    `NHN_INVARIANT(i_ack_owed, !trk_ack_only[t] || owed)
    `NHN_INVARIANT(i_ack_alone, !trk_ack_only[t] || (request_places[agent][sel] == '0) ||
                   ack_buffered[agent][t])
  end

  `NHN_INVARIANT(i_req_named, places_named)

  // the RetryAck register reads the freed slot of the retried agent request
  logic retry_slot_ok;

  always_comb begin
    automatic int   slot = int'(u_top.u_ingress.u_retry.slot_q);
    automatic req_t req = u_top.u_ingress.u_slots.slot_req_q[slot];
    retry_slot_ok = !u_top.u_ingress.u_retry.fire_q ||
        ((slot < AgentSlots) && (int'(u_top.u_ingress.u_retry.gnt_q) == (1 << slot)) &&
         !u_top.u_ingress.u_slots.slot_valid_q[slot] && model_txn(req) &&
         (int'(req.src) == slot / ReqCredits) &&
         (out_op_q[slot/ReqCredits][req.txn_id] == req.opcode));
  end

  `NHN_INVARIANT(i_retry_slot, retry_slot_ok)

  // a tracker-less Evict in the pipeline keeps its ingress slot, which counts as its place
  for (genvar s = 1; s <= Stages; s++) begin : g_evict_slot
    logic   evict_pass;
    req_t   req;
    int     slot;

    assign req = u_top.u_req_pipe.stage_req_q[s];
    assign evict_pass = stage_new[s] && !stage_has_trk[s] && (req.opcode == REQ_EVICT);
    assign slot = int'(req.src) * ReqCredits + int'(u_top.u_req_pipe.stage_slot_q[s]);

    `NHN_INVARIANT(i_evict_slot, !evict_pass ||
                   ((int'(req.src) < NumAgents) &&
                    (int'(u_top.u_req_pipe.stage_slot_q[s]) < ReqCredits) &&
                    u_top.u_ingress.u_slots.slot_valid_q[slot] &&
                    u_top.u_ingress.u_slots.slot_wait_q[slot] &&
                    (u_top.u_ingress.u_slots.slot_req_q[slot] == req)))
  end

  // a pass carries its tracker's request
  for (genvar s = 2; s <= Stages; s++) begin : g_stage_req
    `NHN_INVARIANT(i_stage_req,
                   !(stage_valid[s] && stage_has_trk[s] && (trk_phase[stage_trk[s]] == TRK_PASS)) ||
                   (u_top.u_req_pipe.stage_req_q[s] == trk_req[stage_trk[s]]))
  end

  // Line data and operands on their way to the home, counted at their last beat: in an agent
  // model, the DAT_IN buffers, the buffer stage or the done register. A CompDBIDResp not yet
  // received stands for the data it asks for. Each belongs to an executing tracker that still
  // waits for it.
  localparam int unsigned MsgW = 4;

  typedef logic [MsgW-1:0] msg_count_t;

  msg_count_t [NumTrackers-1:0]                   data_msgs;
  msg_count_t [NumTrackers-1:0]                   operand_msgs;
  dati_flit_t [  NumAgents-1:0][DatInCredits-1:0] dat_in_entry;
  logic       [  NumAgents-1:0][DatInCredits-1:0] dat_in_live;

  always_comb begin
    data_msgs    = '0;
    operand_msgs = '0;
    for (int a = 0; a < NumAgents; a++) begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (snp_dat_q[a][t] && (snp_dat_flit_q[a][t].opcode != DATI_FWD_DATA)) begin
          data_msgs[t] = data_msgs[t] + msg_count_t'(1);
        end
      end
      for (int l = 0; l < NumLines; l++) begin
        if (cb_q[a][l] && (cb_flit_q[a][l].opcode == DATI_ATOMIC_DATA)) begin
          operand_msgs[cb_flit_q[a][l].trk] =
              operand_msgs[cb_flit_q[a][l].trk] + msg_count_t'(1);
        end else if (cb_q[a][l]) begin
          data_msgs[cb_flit_q[a][l].trk] = data_msgs[cb_flit_q[a][l].trk] + msg_count_t'(1);
        end
      end
    end
    for (int a = 0; a < NumAgents; a++) begin
      for (int k = 0; k < DatInCredits; k++) begin
        automatic dati_flit_t flit = dat_in_entry[a][k];
        if (dat_in_live[a][k] && flit.last) begin
          if (flit.opcode == DATI_ATOMIC_DATA) begin
            operand_msgs[flit.trk] = operand_msgs[flit.trk] + msg_count_t'(1);
          end else if (flit.opcode != DATI_FWD_DATA) begin
            data_msgs[flit.trk] = data_msgs[flit.trk] + msg_count_t'(1);
          end
        end
      end
    end
    if (u_top.u_data_path.buf_valid_q && u_top.u_data_path.buf_last_q) begin
      if (u_top.u_data_path.buf_op_q == DATI_ATOMIC_DATA) begin
        operand_msgs[u_top.u_data_path.buf_trk_q] =
            operand_msgs[u_top.u_data_path.buf_trk_q] + msg_count_t'(1);
      end else begin
        data_msgs[u_top.u_data_path.buf_trk_q] =
            data_msgs[u_top.u_data_path.buf_trk_q] + msg_count_t'(1);
      end
    end
    for (int t = 0; t < NumTrackers; t++) begin
      if ((trk_phase[t] == TRK_EXEC) && trk_dbid_send[t]) begin
        if (is_atomic(trk_req[t].opcode)) begin
          operand_msgs[t] = operand_msgs[t] + msg_count_t'(1);
        end else begin
          data_msgs[t] = data_msgs[t] + msg_count_t'(1);
        end
      end
    end
    for (int a = 0; a < NumAgents; a++) begin
      for (int k = 0; k < RspQueueDepth; k++) begin
        if (dbid_live[a][k] && is_atomic(trk_req[dbid_trk[a][k]].opcode)) begin
          operand_msgs[dbid_trk[a][k]] = operand_msgs[dbid_trk[a][k]] + msg_count_t'(1);
        end else if (dbid_live[a][k]) begin
          data_msgs[dbid_trk[a][k]] = data_msgs[dbid_trk[a][k]] + msg_count_t'(1);
        end
      end
    end
    if (u_top.u_data_path.done_q) begin
      data_msgs[u_top.u_data_path.done_trk_q] =
          data_msgs[u_top.u_data_path.done_trk_q] + msg_count_t'(1);
    end
    if (u_top.u_data_path.opd_done_q) begin
      operand_msgs[u_top.u_data_path.done_trk_q] =
          operand_msgs[u_top.u_data_path.done_trk_q] + msg_count_t'(1);
    end
  end

  for (genvar a = 0; a < NumAgents; a++) begin : g_dat_in_view
    always_comb begin
      automatic int ptr = int'(u_top.u_data_path.g_dat_in[a].u_port.u_fifo.rd_ptr_q);
      for (int k = 0; k < DatInCredits; k++) begin
        dat_in_entry[a][k] = u_top.u_data_path.g_dat_in[a].u_port.u_fifo.mem_q[ptr];
        dat_in_live[a][k]  = (k < int'(u_top.u_data_path.g_dat_in[a].u_port.u_fifo.count_q));
        ptr = (ptr == DatInCredits - 1) ? 0 : ptr + 1;
      end
    end
  end

  // a CopyCancel is a single flit, because the buffer stage acts on it whatever its last bit
  logic cancels_last;

  always_comb begin
    cancels_last = !(u_top.u_data_path.buf_valid_q &&
                     (u_top.u_data_path.buf_op_q == DATI_COPY_CANCEL) &&
                     !u_top.u_data_path.buf_last_q);
    for (int a = 0; a < NumAgents; a++) begin
      for (int k = 0; k < DatInCredits; k++) begin
        if (dat_in_live[a][k] && (dat_in_entry[a][k].opcode == DATI_COPY_CANCEL) &&
            !dat_in_entry[a][k].last) begin
          cancels_last = 1'b0;
        end
      end
      for (int l = 0; l < NumLines; l++) begin
        if (cb_q[a][l] && (cb_flit_q[a][l].opcode == DATI_COPY_CANCEL) &&
            !cb_flit_q[a][l].last) begin
          cancels_last = 1'b0;
        end
      end
    end
  end

  `NHN_INVARIANT(i_cancel_last, cancels_last)

  // At most one agent owns a line (E, M or O, in its cache or in the copy-back buffer that
  // answers snoops). While line data is on its way to an executing tracker, no agent that its
  // snoop has still to reach owns the line, so the tracker gets one data message.
  logic [NumAgents-1:0][NumLines-1:0] owner;
  logic                               owners_one;
  logic                               owned_data_one;

  always_comb begin
    owners_one = 1'b1;
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        if (!(cache_q[a][l] inside {CS_I, CS_S, CS_E, CS_O, CS_M}) ||
            !(copy_q[a][l] inside {CS_I, CS_S, CS_E, CS_O, CS_M})) begin
          owners_one = 1'b0;
        end
      end
    end
    for (int l = 0; l < NumLines; l++) begin
      automatic int owners = 0;
      for (int a = 0; a < NumAgents; a++) begin
        automatic logic from_copy = out_q[a][l] &&
            (out_op_q[a][l] inside {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL});
        owner[a][l] = (cache_q[a][l] inside {CS_E, CS_M, CS_O}) ||
            (from_copy && (copy_q[a][l] inside {CS_E, CS_M, CS_O}));
        owners = owners + int'(owner[a][l]);
      end
      if (owners > 1) begin
        owners_one = 1'b0;
      end
    end

    owned_data_one = 1'b1;
    for (int t = 0; t < NumTrackers; t++) begin
      automatic lsel_t sel = lsel_t'(trk_line[t] - line_t'(1));
      for (int a = 0; a < NumAgents; a++) begin
        automatic logic unsent = u_top.u_snoop.issue_q[t][a] ||
            (u_top.u_snoop.held_valid[a] && (u_top.u_snoop.held_trk[a] == trk_t'(t)));
        if ((data_msgs[t] != '0) && unsent && (trk_line[t] >= line_t'(1)) &&
            (trk_line[t] <= line_t'(NumLines)) && owner[a][sel]) begin
          owned_data_one = 1'b0;
        end
      end
    end
  end

  `NHN_INVARIANT(i_owners_one, owners_one)
  `NHN_INVARIANT(i_owned_data_one, owned_data_one)

  for (genvar t = 0; t < NumTrackers; t++) begin : g_data_owed
    trk_work_t work;

    assign work = u_top.u_trackers.g_entry[t].u_entry.work_q;

    `NHN_INVARIANT(i_data_one, data_msgs[t] <= msg_count_t'(1))
    `NHN_INVARIANT(i_data_owed, (data_msgs[t] == '0) || ((trk_phase[t] == TRK_EXEC) &&
                   !work.data_seen && (work.data_want || work.snp_wait)))
    `NHN_INVARIANT(i_operand_one, operand_msgs[t] <= msg_count_t'(1))
    `NHN_INVARIANT(i_operand_owed,
                   (operand_msgs[t] == '0) || ((trk_phase[t] == TRK_EXEC) && work.opd_wait))
  end

  // the APB port is idle, so both agents stay connected
  `NHN_INVARIANT(i_links_up, u_top.req_open == '1)

  // credits: what an agent holds is what its home port has given, and what it has still to
  // offer is what the home port has not received
  for (genvar a = 0; a < NumAgents; a++) begin : g_credit_held
    logic [CountW-1:0] req_room;
    logic [CountW-1:0] acks_seen;

    always_comb begin
      req_room = '0;
      for (int k = 0; k < ReqCredits; k++) begin
        req_room = req_room + CountW'(!u_top.u_ingress.u_slots.slot_valid_q[a*ReqCredits+k]);
      end
      acks_seen = '0;
      for (int i = 0; i < NumTrackers; i++) begin
        acks_seen = acks_seen + CountW'(ack_buffered[a][i]);
      end
    end

    `NHN_INVARIANT(i_credit_req,
                   (req_cr_q[a] + CountW'(u_top.u_ingress.credit_q[a]) ==
                    CountW'(u_top.u_ingress.given_q[a])) &&
                   (CountW'(u_top.u_ingress.given_q[a]) +
                    CountW'(u_top.u_ingress.pending_q[a]) <= req_room) &&
                   (int'(u_top.u_ingress.pending_q[a]) ==
                    $countones(u_top.u_req_pipe.u_hazard.pend_valid_q[a])))
    `NHN_INVARIANT(i_credit_rspi, rspi_cr_q[a] + CountW'(u_top.u_rsp_in.credit_q[a]) ==
                   CountW'(u_top.u_rsp_in.outstanding_q[a]))
    `NHN_INVARIANT(i_credit_dati,
                   dati_cr_q[a] == CountW'(u_top.u_data_path.g_dat_in[a].u_port.held_q))
    `NHN_INVARIANT(i_credit_snp, (snp_owe_q[a] <= CountW'(OfferSlots)) &&
                   (snp_owe_q[a] + CountW'(u_top.u_snoop.g_port[a].u_port.credit_q) ==
                    CountW'(OfferSlots)))
    `NHN_INVARIANT(i_credit_rspo, (rspo_owe_q[a] <= CountW'(OfferSlots)) &&
                   (rspo_owe_q[a] + CountW'(u_top.u_rsp_out.g_port[a].u_port.credit_q) ==
                    CountW'(OfferSlots)))
    `NHN_INVARIANT(i_credit_dato, (dato_owe_q[a] <= CountW'(OfferSlots)) &&
                   (dato_owe_q[a] + CountW'(u_top.u_data_path.out_credit_q[a]) +
                    CountW'(u_top.u_data_path.out_valid_q[a]) == CountW'(OfferSlots)))
    `NHN_INVARIANT(i_acks_counted,
                   acks_seen == CountW'(u_top.u_rsp_in.g_agent[a].acks_q))
  end

  // a CompDBIDResp and the data it asks for name the executing tracker of their request
  logic copy_named;

  always_comb begin
    copy_named = 1'b1;
    for (int a = 0; a < NumAgents; a++) begin
      for (int k = 0; k < RspQueueDepth; k++) begin
        if (dbid_live[a][k] && !((trk_phase[dbid_trk[a][k]] == TRK_EXEC) &&
                                 !trk_dbid_send[dbid_trk[a][k]] &&
                                 (trk_req[dbid_trk[a][k]].src == src_t'(a)) &&
                                 (trk_req[dbid_trk[a][k]].txn_id == dbid_txn[a][k]) &&
                                 (int'(dbid_txn[a][k]) < NumLines) &&
                                 (trk_req[dbid_trk[a][k]].opcode ==
                                  out_op_q[a][lsel_t'(dbid_txn[a][k])]) &&
                                 ((trk_req[dbid_trk[a][k]].opcode inside
                                   {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL}) ||
                                  is_atomic(trk_req[dbid_trk[a][k]].opcode)))) begin
          copy_named = 1'b0;
        end
      end
      for (int l = 0; l < NumLines; l++) begin
        if (cb_q[a][l] && !((trk_phase[cb_flit_q[a][l].trk] == TRK_EXEC) &&
                            (trk_req[cb_flit_q[a][l].trk].src == src_t'(a)) &&
                            (trk_req[cb_flit_q[a][l].trk].txn_id == txn_t'(l)) &&
                            ((cb_flit_q[a][l].opcode == DATI_ATOMIC_DATA) ?
                             is_atomic(trk_req[cb_flit_q[a][l].trk].opcode) :
                             (trk_req[cb_flit_q[a][l].trk].opcode inside
                              {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL})))) begin
          copy_named = 1'b0;
        end
      end
    end
  end

  `NHN_INVARIANT(i_copy_named, copy_named)

  // Every snoop response the snoop unit waits for is in exactly one place: still to be
  // issued, held in the SNP port, owed by the agent model, or in the RSP_IN buffer. Snoop
  // data on its way to the home is announced by a response with data_home that is in flight
  // or already collected.
  logic [NumAgents-1:0][NumTrackers-1:0] rsp_buffered;
  logic [NumAgents-1:0][NumTrackers-1:0] rsp_home_buffered;
  logic [NumAgents-1:0][NumTrackers-1:0] rsp_fwd_buffered;
  agent_mask_t                           rsp_twice;
  logic                                  snoops_placed;
  logic                                  snoops_owned;

  for (genvar a = 0; a < NumAgents; a++) begin : g_rsp_view
    always_comb begin
      automatic int ptr = int'(u_top.u_rsp_in.g_agent[a].u_buffer.rd_ptr_q);
      rsp_buffered[a] = '0;
      rsp_home_buffered[a] = '0;
      rsp_fwd_buffered[a] = '0;
      rsp_twice[a] = 1'b0;
      for (int k = 0; k < RspInCredits; k++) begin
        automatic rspi_flit_t flit = u_top.u_rsp_in.g_agent[a].u_buffer.mem_q[ptr];
        if ((k < int'(u_top.u_rsp_in.g_agent[a].u_buffer.count_q)) &&
            (flit.opcode == RSPI_SNP_RESP)) begin
          rsp_twice[a] = rsp_twice[a] || rsp_buffered[a][flit.trk];
          rsp_buffered[a][flit.trk] = 1'b1;
          rsp_home_buffered[a][flit.trk] = flit.data_home;
          rsp_fwd_buffered[a][flit.trk] = flit.fwded;
        end
        ptr = (ptr == RspInCredits - 1) ? 0 : ptr + 1;
      end
    end
  end

  always_comb begin
    snoops_placed = (rsp_twice == '0);
    snoops_owned  = 1'b1;
    for (int t = 0; t < NumTrackers; t++) begin
      automatic logic collecting = (u_top.u_snoop.answer_q[t] != '0) || u_top.u_snoop.done_q[t];
      automatic logic announced = u_top.u_snoop.sum_q[t].data_home ||
          trk_data_want[t];
      automatic logic data_on_way = 1'b0;
      for (int a = 0; a < NumAgents; a++) begin
        automatic int places = int'(u_top.u_snoop.issue_q[t][a]) +
            int'(u_top.u_snoop.held_valid[a] && (u_top.u_snoop.held_trk[a] == trk_t'(t))) +
            int'(snp_rsp_q[a][t]) + int'(rsp_buffered[a][t]);
        if (places != int'(u_top.u_snoop.answer_q[t][a])) begin
          snoops_placed = 1'b0;
        end
        if ((snp_rsp_q[a][t] && (snp_rsp_flit_q[a][t].trk != trk_t'(t))) ||
            (snp_dat_q[a][t] && (snp_dat_flit_q[a][t].trk != trk_t'(t)))) begin
          snoops_placed = 1'b0;
        end
        if (snp_rsp_q[a][t] && snp_rsp_flit_q[a][t].data_home) begin
          announced = 1'b1;
        end
        if (rsp_home_buffered[a][t]) begin
          announced = 1'b1;
        end
        if (snp_dat_q[a][t] && (snp_dat_flit_q[a][t].opcode == DATI_SNP_DATA)) begin
          data_on_way = 1'b1;
        end
        for (int k = 0; k < DatInCredits; k++) begin
          if (dat_in_live[a][k] && (dat_in_entry[a][k].opcode == DATI_SNP_DATA) &&
              (dat_in_entry[a][k].trk == trk_t'(t))) begin
            data_on_way = 1'b1;
          end
        end
      end
      if ((collecting != ((trk_phase[t] == TRK_EXEC) && trk_snp_wait[t] && !trk_snp_send[t])) ||
          (data_on_way && !announced)) begin
        snoops_owned = 1'b0;
      end
    end
  end

  `NHN_INVARIANT(i_snoop_placed, snoops_placed)
  `NHN_INVARIANT(i_snoop_owned, snoops_owned)

  // every operation in the atomic ALU belongs to a tracker that waits for it
  logic [2:0] alu_stage_valid;
  trk_t [2:0] alu_stage_trk;
  logic       alu_owned;

  assign alu_stage_valid = {u_top.u_data_path.u_atomic.u_alu.out_valid_q,
                            u_top.u_data_path.u_atomic.u_alu.calc_valid_q,
                            u_top.u_data_path.u_atomic.u_alu.in_valid_q};
  assign alu_stage_trk = {u_top.u_data_path.u_atomic.u_alu.out_tag_q.trk,
                          u_top.u_data_path.u_atomic.u_alu.calc_tag_q.trk,
                          u_top.u_data_path.u_atomic.u_alu.in_tag_q.trk};

  always_comb begin
    alu_owned = 1'b1;
    for (int i = 0; i < 3; i++) begin
      if (alu_stage_valid[i] && !((trk_phase[alu_stage_trk[i]] == TRK_EXEC) &&
                                  trk_alu_wait[alu_stage_trk[i]])) begin
        alu_owned = 1'b0;
      end
      for (int j = i + 1; j < 3; j++) begin
        if (alu_stage_valid[i] && alu_stage_valid[j] &&
            (alu_stage_trk[i] == alu_stage_trk[j])) begin
          alu_owned = 1'b0;
        end
      end
    end
  end

  `NHN_INVARIANT(i_alu_owned, alu_owned)

  // Memory reads, counted once each: at P4, in the hold register, pending, in the AR register,
  // in the memory model, as the last beat in the R buffer, or as the done pulse. A read belongs
  // to its executing tracker, which waits for it, or at P4 to the tracker in its pass.
  msg_count_t [NumTrackers-1:0] read_msgs;
  trk_mask_t                    read_at_p4;
  logic                         reads_known;

  always_comb begin
    automatic int ptr = int'(u_top.u_data_path.u_r_beats.rd_ptr_q);
    read_msgs   = '0;
    read_at_p4  = '0;
    reads_known = (ar_count_q <= (MemPtrW + 1)'(NumTrackers)) &&
        (!r_beat_q || (ar_count_q != '0)) &&
        (!u_top.u_mem_port.p4_taken_q || (u_top.p4_ar_valid && u_top.u_mem_port.ar_valid_q &&
                                          (u_top.u_mem_port.ar_trk_q == u_top.p4_ar_trk)));
    if (u_top.p4_ar_valid) begin
      read_at_p4[u_top.p4_ar_trk] = 1'b1;
      if (!u_top.u_mem_port.p4_taken_q) begin
        read_msgs[u_top.p4_ar_trk] = read_msgs[u_top.p4_ar_trk] + msg_count_t'(1);
      end
    end
    if (u_top.u_mem_port.hold_valid_q) begin
      read_msgs[u_top.u_mem_port.hold_trk_q] =
          read_msgs[u_top.u_mem_port.hold_trk_q] + msg_count_t'(1);
    end
    if (u_top.u_mem_port.ar_valid_q) begin
      read_msgs[u_top.u_mem_port.ar_trk_q] =
          read_msgs[u_top.u_mem_port.ar_trk_q] + msg_count_t'(1);
    end
    for (int t = 0; t < NumTrackers; t++) begin
      read_msgs[t] = read_msgs[t] + msg_count_t'(u_top.u_mem_port.pending_q[t]);
    end
    for (int k = 0; k < MemQueue; k++) begin
      automatic logic [AxiIdW-1:0] id = ar_id_q[ar_head_q+MemPtrW'(k)];
      if (k < int'(ar_count_q)) begin
        if (int'(id) >= NumTrackers) begin
          reads_known = 1'b0;
        end else begin
          read_msgs[id] = read_msgs[id] + msg_count_t'(1);
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      if ((k < int'(u_top.u_data_path.u_r_beats.count_q)) &&
          u_top.u_data_path.u_r_beats.mem_q[ptr].last) begin
        read_msgs[u_top.u_data_path.u_r_beats.mem_q[ptr].trk] =
            read_msgs[u_top.u_data_path.u_r_beats.mem_q[ptr].trk] + msg_count_t'(1);
      end
      ptr = (ptr == 1) ? 0 : ptr + 1;
    end
    if (u_top.u_data_path.rd_done_q) begin
      read_msgs[u_top.u_data_path.rd_done_trk_q] =
          read_msgs[u_top.u_data_path.rd_done_trk_q] + msg_count_t'(1);
    end
  end

  `NHN_INVARIANT(i_reads_known, reads_known)

  // Forwarded data, counted at its last beat: owed by the snooped agent, in DAT_IN, in the
  // forward stage or in the DAT_OUT register. It belongs to the executing tracker of its
  // requester's request, which waits for the CompAck.
  msg_count_t [NumTrackers-1:0] fwd_msgs;
  logic                         fwds_named;

  // count a forwarded line and check its requester
  function automatic void count_fwd(trk_t trk, src_t requester, txn_t txn);
    fwd_msgs[trk] = fwd_msgs[trk] + msg_count_t'(1);
    if ((requester != trk_req[trk].src) || (txn != trk_req[trk].txn_id)) begin
      fwds_named = 1'b0;
    end
  endfunction

  always_comb begin
    fwd_msgs   = '0;
    fwds_named = 1'b1;
    for (int a = 0; a < NumAgents; a++) begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (snp_dat_q[a][t] && (snp_dat_flit_q[a][t].opcode == DATI_FWD_DATA)) begin
          count_fwd(trk_t'(t), src_t'(snp_dat_flit_q[a][t].fwd_agent),
                    snp_dat_flit_q[a][t].fwd_txn_id);
        end
      end
      for (int k = 0; k < DatInCredits; k++) begin
        automatic dati_flit_t flit = dat_in_entry[a][k];
        if (dat_in_live[a][k] && (flit.opcode == DATI_FWD_DATA) && flit.last) begin
          count_fwd(flit.trk, src_t'(flit.fwd_agent), flit.fwd_txn_id);
        end
      end
      if (u_top.u_data_path.out_valid_q[a] && u_top.u_data_path.out_flit_q[a].last &&
          (u_top.u_data_path.out_flit_q[a].grant != CS_I)) begin
        count_fwd(u_top.u_data_path.out_flit_q[a].trk, src_t'(a),
                  u_top.u_data_path.out_flit_q[a].txn_id);
      end
    end
    if (u_top.u_data_path.fwd_valid_q && u_top.u_data_path.buf_last_q) begin
      count_fwd(u_top.u_data_path.buf_trk_q, src_t'(u_top.u_data_path.fwd_agent_q),
                u_top.u_data_path.fwd_txn_id_q);
    end
  end

  `NHN_INVARIANT(i_fwds_named, fwds_named)

  // Forwarding snoops not yet at the agent, still to be issued or held in the SNP port, name
  // their tracker's request. Forwarded data is announced by a response with fwded in flight or
  // already collected.
  trk_mask_t                 fwd_issue;
  trk_mask_t                 fwd_announced;
  logic                      snoops_named;
  snp_flit_t [NumAgents-1:0] held_flit;

  for (genvar a = 0; a < NumAgents; a++) begin : g_held_flit
    assign held_flit[a] = u_top.u_snoop.g_port[a].u_port.held_flit_q;
  end

  always_comb begin
    fwd_issue = '0;
    fwd_announced = '0;
    snoops_named = 1'b1;
    for (int t = 0; t < NumTrackers; t++) begin
      fwd_announced[t] = u_top.u_snoop.sum_q[t].fwded;
      // the agents forward on every SnpShared
      if (((u_top.u_snoop.issue_q[t] & u_top.u_snoop.fwd_q[t]) != '0) ||
          ((u_top.u_snoop.issue_q[t] != '0) && (u_top.u_snoop.op_q[t] == SNP_SHARED))) begin
        fwd_issue[t] = 1'b1;
      end
      if (((u_top.u_snoop.issue_q[t] != '0) && (u_top.u_snoop.line_q[t] != trk_line[t])) ||
          (fwd_issue[t] && ((src_t'(u_top.u_snoop.fwd_agent_q[t]) != trk_req[t].src) ||
                            (u_top.u_snoop.fwd_txn_q[t] != trk_req[t].txn_id)))) begin
        snoops_named = 1'b0;
      end
    end
    for (int a = 0; a < NumAgents; a++) begin
      automatic snp_flit_t held = held_flit[a];
      if (u_top.u_snoop.held_valid[a]) begin
        if (held.fwd || (held.opcode == SNP_SHARED)) begin
          fwd_issue[held.trk] = 1'b1;
        end
        if ((held.line != trk_line[held.trk]) ||
            (fwd_issue[held.trk] && ((src_t'(held.fwd_agent) != trk_req[held.trk].src) ||
                                     (held.fwd_txn_id != trk_req[held.trk].txn_id)))) begin
          snoops_named = 1'b0;
        end
      end
      for (int t = 0; t < NumTrackers; t++) begin
        if ((snp_rsp_q[a][t] && snp_rsp_flit_q[a][t].fwded) || rsp_fwd_buffered[a][t]) begin
          fwd_announced[t] = 1'b1;
        end
      end
    end
  end

  `NHN_INVARIANT(i_snoops_named, snoops_named)

  // line data to a requester (memory data routed to the agent, forwarded data, an atomic's
  // CompData) finds its request outstanding, its CompAck not yet sent and no other place of it
  // at the home
  for (genvar t = 0; t < NumTrackers; t++) begin : g_line_data
    trk_work_t work;
    agent_t    agent;
    lsel_t     sel;
    logic      to_agent;
    logic      awaited;

    assign work = u_top.u_trackers.g_entry[t].u_entry.work_q;
    assign agent = agent_t'(trk_req[t].src);
    assign sel = lsel_t'(trk_req[t].txn_id);
    assign to_agent = (int'(trk_req[t].src) < NumAgents) && !is_atomic(trk_req[t].opcode) &&
        (trk_req[t].opcode != REQ_IO_WRITE_PARTIAL);
    assign awaited = (trk_phase[t] == TRK_EXEC) && work.ack_wait && !trk_evict[t] &&
        (int'(trk_req[t].src) < NumAgents) && (int'(trk_req[t].txn_id) < NumLines) &&
        out_q[agent][sel] && !retried_q[agent][sel] && !ack_q[agent][sel] &&
        !ack_buffered[agent][t] && (home_places[agent][sel] == '0);

    `NHN_INVARIANT(i_read_one, read_msgs[t] <= msg_count_t'(1))
    `NHN_INVARIANT(i_read_owned, read_at_p4[t] ?
                   ((read_msgs[t] == msg_count_t'(1)) && (trk_phase[t] == TRK_PASS)) :
                   ((read_msgs[t] == msg_count_t'(1)) == ((trk_phase[t] == TRK_EXEC) && work.rd_wait)))
    `NHN_INVARIANT(i_fwd_one, fwd_msgs[t] + msg_count_t'(read_msgs[t] != '0) <= msg_count_t'(1))
    `NHN_INVARIANT(i_fwd_owed, (fwd_msgs[t] == '0) || awaited)
    `NHN_INVARIANT(i_read_awaited, !((trk_phase[t] == TRK_EXEC) && work.rd_wait && to_agent &&
                   !(u_top.u_data_path.rd_done_q && (u_top.u_data_path.rd_done_trk_q == trk_t'(t)))) ||
                   awaited)
    `NHN_INVARIANT(i_fwd_no_read, (fwd_msgs[t] == '0) || (!work.rd_wait && !work.ar_send &&
                   (!work.ar_check || fwd_announced[t])))
    `NHN_INVARIANT(i_fwd_snoop, !fwd_issue[t] || ((trk_phase[t] == TRK_EXEC) && work.ar_check &&
                   awaited))
  end

  // the atomic CompData engine and the DAT_OUT registers serve a request still outstanding
  logic atomic_data_named;

  always_comb begin
    automatic agent_t agent = u_top.u_data_path.u_atomic.out_agent_q;
    automatic txn_t txn = u_top.u_data_path.u_atomic.out_txn_q;
    atomic_data_named = !u_top.u_data_path.u_atomic.out_busy_q ||
        ((int'(txn) < NumLines) && is_atomic(out_op_q[agent][txn]));
    for (int a = 0; a < NumAgents; a++) begin
      automatic dato_flit_t flit = u_top.u_data_path.out_flit_q[a];
      if (u_top.u_data_path.out_valid_q[a] && flit.last) begin
        if ((int'(flit.txn_id) >= NumLines) || !out_q[a][flit.txn_id] ||
            retried_q[a][flit.txn_id] || ack_q[a][flit.txn_id] ||
            (home_places[a][flit.txn_id] != '0) ||
            (is_atomic(out_op_q[a][flit.txn_id]) != (flit.grant == CS_I))) begin
          atomic_data_named = 1'b0;
        end
      end
    end
  end

  `NHN_INVARIANT(i_out_data_named, atomic_data_named)
  `NHN_INVARIANT(i_slot_good, (u_top.u_ingress.u_slots.slot_valid_q & u_top.u_ingress.u_slots.slot_bad_q) == '0)

  // legal agents and memory never cause an error report
  logic no_error;

  assign no_error = !(u_top.ingress_err_valid || u_top.trk_err_valid || u_top.snp_err_valid ||
                      u_top.rsp_in_err_valid || u_top.data_err_valid || u_top.mem_err_valid ||
                      io_error);

  // properties
  logic one_active;
  logic included;
  logic completes;
  logic granted;
  logic answered;

  always_comb begin
    one_active = 1'b1;
    for (int i = 0; i < NumTrackers; i++) begin
      for (int j = i + 1; j < NumTrackers; j++) begin
        if ((trk_phase[i] == TRK_EXEC) && (trk_phase[j] == TRK_EXEC) &&
            (trk_line[i] == trk_line[j])) begin
          one_active = 1'b0;
        end
      end
    end

    included = 1'b1;
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        automatic logic listed = 1'b0;
        for (int w = 0; w < SfWays; w++) begin
          automatic sf_entry_t entry = word_entry(sf_q[w]);
          if ((entry.state != SF_I) && (entry.tag == line_tag(
                  model_line(lsel_t'(l))
              )) && entry.sharers[a]) begin
            listed = 1'b1;
          end
        end
        for (int t = 0; t < NumTrackers; t++) begin
          if ((trk_phase[t] == TRK_EXEC) && (trk_line[t] == model_line(
                  lsel_t'(l)
              )) && trk_snp_owed[t][a]) begin
            listed = 1'b1;
          end
        end
        if ((cache_q[a][l] != CS_I) && !listed) begin
          included = 1'b0;
        end
      end
    end

    completes = 1'b1;
    granted   = 1'b1;
    answered  = 1'b1;
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        if (out_age_q[a][l] > CountW'(CompBound)) begin
          completes = 1'b0;
        end
        if ((retry_age_q[a][l] > CountW'(GrantBound)) && !retry_io_q[a][l]) begin
          granted = 1'b0;
        end
      end
      for (int i = 0; i < OutSlots; i++) begin
        if ((rsp_wait_q[a][i] > WaitW'(AnswerLimit)) ||
            (dat_wait_q[a][i] > WaitW'(AnswerLimit))) begin
          answered = 1'b0;
        end
      end
    end
  end

  // progress of each phase
  logic        [NumAgents-1:0][NumLines-1:0] owed;
  agent_mask_t                               grant_sent;

  for (genvar a = 0; a < NumAgents; a++) begin : g_grant_sent
    assign grant_sent[a] = rspo_valid[a] && (rspo_flit[a].opcode == RSPO_CREDIT_GRANT);
  end

  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        owed[a][l] = retried_q[a][l] && (grants_q[a][out_qos_q[a][l]] == '0) && !retry_io_q[a][l];
      end
    end
  end

  nhn_formal_bounds #(
      .NumLines(NumLines)
  ) u_bounds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .trk_phase_i(trk_phase),
      .trk_evict_i(trk_evict),
      .trk_src_i  (u_top.u_trackers.src),
      .trk_txn_i  (trk_txn),
      .out_i      (out_q),
      .retried_i  (retried_q),
      .owed_i     (owed),
      .grant_i    (grant_sent)
  );

  // events for the cover task
  trk_mask_t snooped_q;
  trk_mask_t chained_q;
  logic      snoop_done;
  logic      chained;
  logic      back_invalidation;
  logic      chain_done;
  logic      granted_retry;
  logic      wb_crossing;
  logic      atomic_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snooped_q <= '0;
      chained_q <= '0;
    end else begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (trk_phase[t] == TRK_IDLE) begin
          snooped_q[t] <= 1'b0;
          chained_q[t] <= 1'b0;
        end else if (trk_phase[t] == TRK_CHAIN) begin
          chained_q[t] <= 1'b1;
        end
        for (int a = 0; a < NumAgents; a++) begin
          if (snp_valid[a] && (snp_flit[a].trk == trk_t'(t))) begin
            snooped_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    snoop_done = 1'b0;
    chained    = 1'b0;
    chain_done = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      snoop_done = snoop_done || (snooped_q[t] && (trk_phase[t] == TRK_IDLE));
      chained    = chained || (trk_phase[t] == TRK_CHAIN);
      chain_done = chain_done || (chained_q[t] && (trk_phase[t] == TRK_EXEC));
    end

    back_invalidation = 1'b0;
    granted_retry = 1'b0;
    wb_crossing = 1'b0;
    atomic_done = 1'b0;
    for (int a = 0; a < NumAgents; a++) begin
      automatic lsel_t snp_sel = lsel_t'(snp_flit[a].line - line_t'(1));
      automatic lsel_t dat_sel = lsel_t'(dato_flit[a].txn_id);
      if (snp_valid[a] && (snp_flit[a].opcode == SNP_CLEAN_INVALID) &&
          trk_evict[snp_flit[a].trk] &&
          (cache_q[a][snp_sel] != CS_I)) begin
        back_invalidation = 1'b1;
      end
      if (req_valid[a] && req_flit[a].granted) begin
        granted_retry = 1'b1;
      end
      if (snp_valid[a] && (snp_flit[a].opcode == SNP_UNIQUE) && out_q[a][snp_sel] &&
          (out_op_q[a][snp_sel] == REQ_WRITE_BACK_FULL)) begin
        wb_crossing = 1'b1;
      end
      if (dato_valid[a] && dato_flit[a].last && is_atomic(out_op_q[a][dat_sel])) begin
        atomic_done = 1'b1;
      end
    end
  end

`ifdef FORMAL
  // the proof starts in reset and then leaves it for good
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

`ifdef NHN_FORMAL_GUIDE
  // Narrowed agents for the chain search: one line, reads and CleanShared only. Every trace
  // of these agents is also a trace of the full ones, so a cover step found here bounds the
  // first step of the full harness from above.
  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      assume (req_line_i[a] == 2'd0);
      assume (req_op_i[a] inside {4'd0, 4'd1, 4'd7});
      assume (req_qos_i[a] == class_t'(0));
      assume (!drop_go_i[a] && !store_go_i[a]);
    end
  end
`endif

  always_comb begin
    assume (rst_ni == past_valid_q);
    if (rst_ni) begin
      f_no_error : assert (no_error);
      f_one_active : assert (one_active);
      f_inclusion : assert (included);
      f_completion_bound : assert (completes);
      f_grant_bound : assert (granted);
      f_answer_bound : assert (answered);
      f_snoop_done : cover (snoop_done);
      f_back_invalidation : cover (back_invalidation);
      f_chained : cover (chained);
      f_chain_done : cover (chain_done);
      f_granted_retry : cover (granted_retry);
      f_wb_crossing : cover (wb_crossing);
      f_atomic_done : cover (atomic_done);
    end
  end
`else
  `NHN_ASSERT(a_formal_no_error, no_error)
  `NHN_ASSERT(a_formal_one_active, one_active)
  `NHN_ASSERT(a_formal_inclusion, included)
  `NHN_ASSERT(a_formal_completion_bound, completes)
  `NHN_ASSERT(a_formal_grant_bound, granted)
  `NHN_ASSERT(a_formal_answer_bound, answered)
`endif

endmodule
