`include "nhn_assert.svh"

module nhn_ingress
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 init_done_i,
    input  agent_mask_t                          connected_i,
    input  agent_mask_t                          req_open_i,
    // REQ channel
    input  agent_mask_t                          req_valid_i,
    input  req_flit_t   [ NumAgents-1:0]         req_flit_i,
    output agent_mask_t                          req_credit_o,
    // line operations from the I/O port
    input  logic                                 io_req_valid_i,
    input  req_t                                 io_req_i,
    output logic                                 io_req_credit_o,
    // to the pipeline
    output logic                                 new_valid_o,
    output req_t                                 new_req_o,
    output logic        [  ReqSlotW-1:0]         new_slot_o,
    output logic                                 new_needs_trk_o,
    input  logic                                 new_ready_i,
    input  logic        [   SfBanks-1:0]         sf_bank_busy_i,
    // outcome of a tracker-less Evict at P4
    input  logic                                 evict_done_i,
    input  src_t                                 evict_done_src_i,
    input  logic        [  ReqSlotW-1:0]         evict_done_slot_i,
    input  logic                                 evict_bounce_i,
    input  logic                                 evict_comp_valid_i,
    input  agent_t                               evict_comp_agent_i,
    input  agent_mask_t                          evict_comp_sent_i,
    // second request to a line from one agent, refused at P4
    input  logic                                 refuse_i,
    input  src_t                                 refuse_src_i,
    input  addr_t                                refuse_addr_i,
    // RetryAck and CreditGrant toward RSP_OUT
    output logic                                 retry_rsp_valid_o,
    output rspo_req_t                            retry_rsp_o,
    input  agent_mask_t                          retry_rsp_room_i,
    input  agent_mask_t                          retry_sent_i,
    input  class_t      [ NumAgents-1:0]         retry_sent_class_i,
    output logic                                 grant_rsp_valid_o,
    output rspo_req_t                            grant_rsp_o,
    input  agent_mask_t                          grant_rsp_room_i,
    // tracker accounting
    input  logic        [        TrkW:0]         trk_free_count_i,
    input  logic        [NumClasses-1:0][TrkW:0] trk_class_count_i,
    input  logic        [        TrkW:0]         trk_evict_count_i,
    input  logic        [        TrkW:0]         trk_drain_count_i,
    input  logic                                 trk_late_take_i,
    // configuration
    input  logic        [NumClasses-1:0][TrkW:0] class_reserve_i,
    input  logic        [NumClasses-1:0][   7:0] aging_threshold_i,
    // agents with a grant owed or issued, or a request or Evict Comp outstanding
    output agent_mask_t                          grant_busy_o,
    output agent_mask_t                          req_busy_o,
    // protocol errors found here
    output logic                                 err_valid_o,
    output err_t                                 err_o,
    output err_num_t                             err_num_o
);

  localparam int unsigned AgentSlots = NumAgents * ReqCredits;
  localparam int unsigned NumSlots = AgentSlots + IoReqCredits;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);

  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [CreditW-1:0] credit_t;

  // admission and grants
  logic        [NumClasses-1:0]                 class_ok;
  logic        [NumClasses-1:0]                 class_ok_after_grant;
  logic        [NumClasses-1:0]                 others_short;
  logic                                         granted_ok;
  logic        [NumClasses-1:0]                 granted_wait;
  logic        [NumClasses-1:0]                 granted_hold;
  logic        [NumClasses-1:0]                 turn_hold;
  logic        [NumClasses-1:0]                 owed_class;
  logic        [ NumAgents-1:0][NumClasses-1:0] issued;
  logic        [NumClasses-1:0]                 slot_demand;
  logic        [NumClasses-1:0]                 grant_has;
  logic                                         grant_fire;
  class_t                                       grant_class;
  logic                                         evict_drop;
  class_t                                       evict_class;
  logic                                         offer_take;
  logic                                         offer_granted;
  class_t                                       offer_class;
  logic                                         offer_fire;
  logic        [NumClasses-1:0]                 io_wait;
  logic        [NumClasses-1:0]                 io_held;
  logic                                         io_grant;
  logic                                         io_late;
  agent_mask_t                                  agent_grant_used;
  agent_mask_t                                  agent_grant_lost;
  class_t      [ NumAgents-1:0]                 agent_class;

  // request slots
  slot_mask_t                                   slot_valid;
  slot_mask_t                                   slot_bad;
  slot_mask_t                                   slot_granted;
  req_t        [  NumSlots-1:0]                 slot_req;
  slot_mask_t                                   retry_want;
  logic                                         retry_fire;
  slot_idx_t                                    retry_slot;
  logic                                         retry_owes;
  logic                                         retry_push;
  agent_t                                       retry_push_agent;
  class_t                                       retry_push_class;

  // arrivals from the agents
  agent_mask_t                                  agent_accept;
  agent_mask_t                                  agent_consume;
  req_t        [ NumAgents-1:0]                 agent_req;
  err_kind_e   [ NumAgents-1:0]                 agent_err;
  credit_t     [ NumAgents-1:0]                 given_q;
  credit_t     [ NumAgents-1:0]                 pending_q;
  agent_mask_t                                  credit_q;
  agent_mask_t                                  agent_bad;

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_agent_in
    req_flit_t flit;
    logic      bad_opcode;
    logic      misaligned;
    logic      bad_grant;
    logic      closed;

    assign flit                     = req_flit_i[agent];
    assign bad_opcode               = !is_agent_op(flit.opcode);
    assign misaligned               = is_atomic(flit.opcode) && (flit.addr[2:0] != '0);
    assign bad_grant                = flit.granted && !issued[agent][flit.qos];
    assign closed                   = !req_open_i[agent] && !flit.granted;

    assign agent_req[agent].opcode  = flit.opcode;
    assign agent_req[agent].addr    = flit.addr;
    assign agent_req[agent].src     = src_t'(agent);
    assign agent_req[agent].txn_id  = flit.txn_id;
    assign agent_req[agent].qos     = flit.qos;
    assign agent_req[agent].granted = flit.granted;
    assign agent_class[agent]       = flit.qos;

    always_comb begin
      agent_err[agent] = ERR_NONE;
      if (!req_valid_i[agent]) begin
        agent_err[agent] = ERR_NONE;
      end else if (!connected_i[agent]) begin
        agent_err[agent] = ERR_DISCONNECTED;
      end else if ((given_q[agent] == '0) || bad_grant) begin
        agent_err[agent] = ERR_NO_CREDIT;
      end else if (closed) begin
        agent_err[agent] = ERR_DISCONNECTED;
      end else if (bad_opcode) begin
        agent_err[agent] = ERR_BAD_OPCODE;
      end else if (misaligned) begin
        agent_err[agent] = ERR_MISALIGNED;
      end
    end

    // a bad request takes a slot only to be answered with an error completion
    assign agent_consume[agent] = req_valid_i[agent] && connected_i[agent] && (given_q[agent] != '0);
    assign agent_bad[agent] = closed || bad_opcode || misaligned;
    assign agent_accept[agent] = agent_consume[agent] && !bad_grant;
    assign agent_grant_used[agent] = agent_consume[agent] && flit.granted && !bad_grant;

    // a refused granted flit gives its reservation back
    assign agent_grant_lost[agent] = agent_grant_used[agent] && agent_bad[agent];
  end

  // arrivals from the I/O port
  logic      io_consume;
  logic      io_accept;
  err_kind_e io_err;
  credit_t   io_given_q;
  logic      io_credit_q;

  assign io_consume = io_req_valid_i && (io_given_q != '0);
  assign io_accept  = io_consume && is_io_op(io_req_i.opcode);

  always_comb begin
    io_err = ERR_NONE;
    if (io_req_valid_i && (io_given_q == '0)) begin
      io_err = ERR_NO_CREDIT;
    end else if (io_req_valid_i && !is_io_op(io_req_i.opcode)) begin
      io_err = ERR_BAD_OPCODE;
    end
  end

  nhn_ingress_slots u_slots (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .agent_accept_i        (agent_accept),
      .agent_req_i           (agent_req),
      .agent_bad_i           (agent_bad),
      .io_accept_i           (io_accept),
      .io_req_i              (io_req_i),
      .new_valid_o           (new_valid_o),
      .new_req_o             (new_req_o),
      .new_slot_o            (new_slot_o),
      .new_needs_trk_o       (new_needs_trk_o),
      .new_ready_i           (new_ready_i),
      .bank_busy_i           (sf_bank_busy_i),
      .evict_done_i          (evict_done_i),
      .evict_done_src_i      (evict_done_src_i),
      .evict_done_slot_i     (evict_done_slot_i),
      .evict_bounce_i        (evict_bounce_i),
      .retry_want_o          (retry_want),
      .retry_fire_i          (retry_fire),
      .retry_slot_i          (retry_slot),
      .class_ok_i            (class_ok),
      .class_ok_after_grant_i(class_ok_after_grant),
      .others_short_i        (others_short),
      .granted_ok_i          (granted_ok),
      .owed_class_i          (owed_class),
      .grant_has_i           (grant_has),
      .grant_fire_i          (grant_fire),
      .io_grant_i            (io_grant),
      .grant_class_o         (grant_class),
      .offer_take_o          (offer_take),
      .offer_granted_o       (offer_granted),
      .offer_class_o         (offer_class),
      .offer_fire_o          (offer_fire),
      .slot_demand_o         (slot_demand),
      .granted_wait_o        (granted_wait),
      .granted_hold_i        (granted_hold),
      .turn_hold_i           (turn_hold),
      .evict_drop_o          (evict_drop),
      .evict_class_o         (evict_class),
      .io_wait_o             (io_wait),
      .io_held_o             (io_held),
      .io_late_o             (io_late),
      .aging_threshold_i     (aging_threshold_i),
      .slot_valid_o          (slot_valid),
      .slot_bad_o            (slot_bad),
      .slot_granted_o        (slot_granted),
      .slot_req_o            (slot_req)
  );

  nhn_ingress_retry u_retry (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .want_i      (retry_want),
      .slot_bad_i  (slot_bad),
      .slot_req_i  (slot_req),
      .fire_o      (retry_fire),
      .slot_o      (retry_slot),
      .owes_o      (retry_owes),
      .push_o      (retry_push),
      .push_agent_o(retry_push_agent),
      .push_class_o(retry_push_class),
      .rsp_valid_o (retry_rsp_valid_o),
      .rsp_o       (retry_rsp_o),
      .rsp_room_i  (retry_rsp_room_i)
  );

  nhn_ingress_grant u_grant (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .slot_demand_i         (slot_demand),
      .granted_wait_i        (granted_wait),
      .granted_hold_o        (granted_hold),
      .turn_hold_o           (turn_hold),
      .offer_take_i          (offer_take),
      .offer_granted_i       (offer_granted),
      .offer_class_i         (offer_class),
      .offer_fire_i          (offer_fire),
      .retry_push_i          (retry_push),
      .retry_push_agent_i    (retry_push_agent),
      .retry_push_class_i    (retry_push_class),
      .retry_sent_i          (retry_sent_i),
      .retry_sent_class_i    (retry_sent_class_i),
      .used_i                (agent_grant_used),
      .lost_i                (agent_grant_lost),
      .used_class_i          (agent_class),
      .evict_drop_i          (evict_drop),
      .evict_class_i         (evict_class),
      .io_wait_i             (io_wait),
      .io_held_i             (io_held),
      .io_grant_o            (io_grant),
      .io_late_i             (io_late),
      .grant_class_i         (grant_class),
      .grant_has_o           (grant_has),
      .grant_fire_o          (grant_fire),
      .grant_rsp_valid_o     (grant_rsp_valid_o),
      .grant_rsp_o           (grant_rsp_o),
      .grant_rsp_room_i      (grant_rsp_room_i),
      .class_ok_o            (class_ok),
      .class_ok_after_grant_o(class_ok_after_grant),
      .others_short_o        (others_short),
      .granted_ok_o          (granted_ok),
      .owed_class_o          (owed_class),
      .issued_o              (issued),
      .grant_busy_o          (grant_busy_o),
      .trk_free_count_i      (trk_free_count_i),
      .trk_class_count_i     (trk_class_count_i),
      .trk_evict_count_i     (trk_evict_count_i),
      .trk_drain_count_i     (trk_drain_count_i),
      .trk_late_take_i       (trk_late_take_i),
      .class_reserve_i       (class_reserve_i)
  );

  // credits: a free slot not yet promised and not held back for an Evict Comp is owed
  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_agent_credit
    localparam int unsigned Base = agent * ReqCredits;

    credit_t free_slots;
    credit_t promised;
    logic    owed;
    logic    credit;

    always_comb begin
      free_slots = '0;
      for (int unsigned local_slot = 0; local_slot < ReqCredits; local_slot++) begin
        free_slots = free_slots + credit_t'(!slot_valid[Base+local_slot]);
      end
    end

    assign promised = given_q[agent] + pending_q[agent];
    assign owed     = (free_slots > promised);
    assign credit   = init_done_i && connected_i[agent] && owed;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        given_q[agent]   <= '0;
        pending_q[agent] <= '0;
        credit_q[agent]  <= 1'b0;
      end else begin
        credit_q[agent] <= credit;
        if (!connected_i[agent]) begin
          given_q[agent] <= '0;
        end else begin
          given_q[agent] <= given_q[agent] - credit_t'(agent_consume[agent]) + credit_t'(credit);
        end
        pending_q[agent] <= pending_q[agent]
            + credit_t'(evict_comp_valid_i && (evict_comp_agent_i == agent_t'(agent)))
            - credit_t'(evict_comp_sent_i[agent]);
      end
    end

    assign req_busy_o[agent] = (slot_valid[Base+:ReqCredits] != '0) || (pending_q[agent] != '0);

    `NHN_ASSERT(a_ingress_no_overpromise, free_slots >= promised)
    `NHN_ASSERT(a_ingress_comp_pending, !evict_comp_sent_i[agent] || (pending_q[agent] != '0))
  end

  credit_t io_free_slots;
  logic    io_credit;

  always_comb begin
    io_free_slots = '0;
    for (int unsigned local_slot = 0; local_slot < IoReqCredits; local_slot++) begin
      io_free_slots = io_free_slots + credit_t'(!slot_valid[AgentSlots+local_slot]);
    end
  end

  assign io_credit = init_done_i && (io_free_slots > io_given_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_given_q  <= '0;
      io_credit_q <= 1'b0;
    end else begin
      io_credit_q <= io_credit;
      io_given_q  <= io_given_q - credit_t'(io_consume) + credit_t'(io_credit);
    end
  end

  assign req_credit_o    = credit_q;
  assign io_req_credit_o = io_credit_q;

  // errors: the first of the cycle, agents before the I/O port, and how many
  logic     err_valid_q;
  err_t     err_q;
  err_num_t err_num_q;
  logic     err_valid;
  err_t     err;
  err_num_t err_num;

  always_comb begin
    err_valid = 1'b0;
    err       = '0;
    err_num   = err_num_t'(io_err != ERR_NONE) + err_num_t'(refuse_i);
    if (io_err != ERR_NONE) begin
      err_valid = 1'b1;
      err.kind  = io_err;
      err.src   = src_t'(IoSrc);
      err.addr  = io_req_i.addr;
    end
    for (int agent = NumAgents - 1; agent >= 0; agent--) begin
      if (refuse_i && (refuse_src_i == src_t'(agent))) begin
        err_valid = 1'b1;
        err.kind  = ERR_SECOND_REQ;
        err.src   = refuse_src_i;
        err.addr  = refuse_addr_i;
      end
      if (agent_err[agent] != ERR_NONE) begin
        err_valid = 1'b1;
        err.kind  = agent_err[agent];
        err.src   = src_t'(agent);
        err.addr  = req_flit_i[agent].addr;
        err_num   = err_num + err_num_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
      err_num_q   <= '0;
    end else begin
      err_valid_q <= err_valid;
      err_q       <= err;
      err_num_q   <= err_num;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;
  assign err_num_o   = err_num_q;

  logic unused_io_src;

  assign unused_io_src = ^io_req_i.src;

  // checks
  `NHN_ASSERT(a_ingress_credit_connected, (req_credit_o & ~$past(connected_i)) == '0)
  `NHN_ASSERT(a_ingress_credit_after_init, !(req_credit_o != '0 || io_req_credit_o) || $past
              (init_done_i))
  `NHN_ASSERT(a_ingress_io_credit, io_free_slots >= io_given_q)
  `NHN_ASSERT(a_ingress_io_source, !io_req_valid_i || (io_req_i.src == src_t'(IoSrc)))
  `NHN_ASSERT_NEVER(a_ingress_retry_granted, retry_owes && slot_granted[retry_slot])
  `NHN_ASSERT(a_ingress_err_count, err_valid_o == (err_num_o != '0))

`ifndef SYNTHESIS
  // Every reservation of a class is one grant: issued to an agent and not yet used, held by the
  // I/O port, carried by a request in a slot, or used in the last cycle by an offer or by a
  // refused flit, whose reservation drops a cycle late.
  int unsigned grants_held[NumClasses];

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      grants_held[cls] = int'(io_held[cls])
          + int'(u_grant.taken_granted_q && (u_grant.taken_class_q == class_t'(cls)));
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        grants_held[cls] = grants_held[cls] + int'(u_grant.issued_q[agent][cls])
            + int'(u_grant.lost_q[agent] && (u_grant.lost_class_q[agent] == class_t'(cls)));
      end
      for (int unsigned slot = 0; slot < AgentSlots; slot++) begin
        if (slot_valid[slot] && !slot_bad[slot] && slot_req[slot].granted &&
            (slot_req[slot].qos == class_t'(cls))) begin
          grants_held[cls] = grants_held[cls] + 1;
        end
      end
    end
  end

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_grant_check
    `NHN_ASSERT(a_ingress_grants_held, grants_held[cls] == int'(u_grant.reserved_q[cls]))
  end
`endif

endmodule
