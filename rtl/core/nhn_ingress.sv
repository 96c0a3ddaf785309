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
  localparam int unsigned AgeW = 8;

  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [CreditW-1:0] credit_t;

  // highest class first, except that promoted classes go ahead, in turn from first
  function automatic class_t pick_class(logic [NumClasses-1:0] class_has,
                                        logic [NumClasses-1:0] promoted, class_t first);
    class_t pick;
    class_t cls;
    pick = '0;
    for (int unsigned rank = 0; rank < NumClasses; rank++) begin
      if (class_has[rank]) begin
        pick = class_t'(rank);
      end
    end
    for (int unsigned step = NumClasses; step > 0; step--) begin
      cls = first + class_t'(step - 1);
      if (class_has[cls] && promoted[cls]) begin
        pick = cls;
      end
    end
    return pick;
  endfunction

  // request slots
  slot_mask_t                              slot_valid_q;
  slot_mask_t                              slot_valid_d;
  slot_mask_t                              slot_wait_q;
  slot_mask_t                              slot_wait_d;
  slot_mask_t                              slot_bounce_q;
  slot_mask_t                              slot_bounce_d;
  req_t       [NumSlots-1:0]               slot_req_q;
  slot_mask_t                              slot_arrive;
  req_t       [NumSlots-1:0]               slot_req;
  logic       [NumSlots-1:0][ReqSlotW-1:0] slot_local;
  slot_mask_t                              slot_needs_trk;
  slot_mask_t                              slot_bad;
  slot_mask_t                              slot_bad_q;
  slot_mask_t                              slot_granted;
  slot_mask_t                              slot_offered;
  slot_mask_t                              slot_evict_done;

  // offer register toward P0
  logic                                    offer_valid_q;
  slot_idx_t                               offer_slot_q;
  req_t                                    offer_req_q;
  logic                                    offer_needs_trk_q;
  logic                                    offer_granted_q;
  logic                                    offer_fire;
  logic                                    offer_take;
  logic                                    keep_offer;
  logic                                    load_offer;
  logic       [    ClassW:0]               sel_rank;
  logic       [    ClassW:0]               offer_rank;

  assign offer_fire = offer_valid_q && new_ready_i;
  assign offer_take = offer_valid_q && offer_needs_trk_q;

  // trackers granted to the I/O port, one per class
  logic                  offer_io;
  logic [NumClasses-1:0] io_grant_q;
  logic [NumClasses-1:0] io_grant_free;
  logic [NumClasses-1:0] io_wait;
  logic [NumClasses-1:0] io_refused_q;
  logic                  io_grant;
  logic                  io_used;
  logic                  io_late;

  assign offer_io = offer_slot_q >= SlotIdxW'(AgentSlots);

  // grant bookkeeping and admission
  logic        [NumClasses-1:0]                 class_ok;
  logic        [NumClasses-1:0]                 class_ok_after_grant;
  logic        [NumClasses-1:0]                 others_short;
  logic                                         granted_ok;
  logic        [NumClasses-1:0]                 owed_class;
  logic        [ NumAgents-1:0][NumClasses-1:0] issued;
  logic        [NumClasses-1:0]                 slot_demand;
  logic        [NumClasses-1:0]                 grant_has;
  logic                                         grant_fire;
  class_t                                       grant_class;
  logic                                         retry_owes;
  logic                                         evict_drop;
  class_t                                       evict_class;
  agent_mask_t                                  agent_grant_used;
  agent_mask_t                                  agent_grant_lost;
  class_t      [ NumAgents-1:0]                 agent_class;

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

  // slot map: the agents' buffers first, then the I/O port
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    localparam bit IsIo = (slot >= AgentSlots);
    localparam int unsigned Source = IsIo ? NumAgents : slot / ReqCredits;
    localparam int unsigned Local = IsIo ? slot - AgentSlots : slot % ReqCredits;
    localparam int unsigned Width = IsIo ? IoReqCredits : ReqCredits;
    localparam int unsigned Base = IsIo ? AgentSlots : Source * ReqCredits;

    logic [Width-1:0] free;
    logic [Width-1:0] first_free;
    logic             accept;

    assign free       = ~slot_valid_q[Base+:Width];
    assign first_free = free & ~(free - Width'(1));
    if (IsIo) begin : g_io
      assign accept = io_accept;
    end else begin : g_agent
      assign accept = agent_accept[Source];
    end
    assign slot_arrive[slot] = accept && first_free[Local];

    assign slot_local[slot]  = ReqSlotW'(Local);
    if (IsIo) begin : g_io_req
      assign slot_req[slot] = slot_arrive[slot] ? io_req_i : slot_req_q[slot];
    end else begin : g_agent_req
      assign slot_req[slot] = slot_arrive[slot] ? agent_req[Source] : slot_req_q[slot];
    end
    if (IsIo) begin : g_io_bad
      assign slot_bad[slot] = 1'b0;
    end else begin : g_agent_bad
      assign slot_bad[slot] = agent_bad[Source];
    end
    assign slot_needs_trk[slot] = IsIo || (slot_req_q[slot].opcode != REQ_EVICT);
    if (IsIo) begin : g_io_granted
      assign slot_granted[slot] = io_grant_free[slot_req_q[slot].qos];
    end else begin : g_agent_granted
      assign slot_granted[slot] = slot_req_q[slot].granted;
    end
    assign slot_offered[slot] = offer_valid_q && (offer_slot_q == SlotIdxW'(slot));
    assign slot_evict_done[slot] = evict_done_i && (evict_done_src_i == src_t'(Source))
        && (evict_done_slot_i == ReqSlotW'(Local));
  end

  always_comb begin
    slot_demand = '0;
    evict_drop  = 1'b0;
    evict_class = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_valid_q[slot] && slot_needs_trk[slot] && !slot_bad_q[slot]) begin
        slot_demand[slot_req_q[slot].qos] = 1'b1;
      end
      if (slot_evict_done[slot] && !evict_bounce_i && slot_granted[slot]) begin
        evict_drop  = 1'b1;
        evict_class = slot_req_q[slot].qos;
      end
    end
  end

  nhn_ingress_grant u_grant (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .slot_demand_i         (slot_demand),
      .offer_take_i          (offer_take),
      .offer_granted_i       (offer_granted_q),
      .offer_class_i         (offer_req_q.qos),
      .offer_fire_i          (offer_fire),
      .retry_sent_i          (retry_sent_i),
      .retry_sent_class_i    (retry_sent_class_i),
      .used_i                (agent_grant_used),
      .lost_i                (agent_grant_lost),
      .used_class_i          (agent_class),
      .evict_drop_i          (evict_drop),
      .evict_class_i         (evict_class),
      .io_wait_i             (io_wait),
      .io_held_i             (io_grant_q),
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
      .class_reserve_i       (class_reserve_i)
  );

  // The I/O port asks for a grant only in a class that was refused a tracker in the last
  // cycle, taken from a register to keep the margins off the grant choice. An I/O request
  // offered without its grant still returns the grant when it enters P0. The grant is then
  // hidden from the other I/O slots of the class while that offer is held.
  always_comb begin
    io_wait = '0;
    for (int unsigned slot = AgentSlots; slot < NumSlots; slot++) begin
      if (slot_valid_q[slot] && !slot_wait_q[slot] && !slot_offered[slot]) begin
        io_wait[slot_req_q[slot].qos] = 1'b1;
      end
    end
    io_wait = io_wait & io_refused_q & ~io_grant_q;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      io_grant_free[cls] = io_grant_q[cls]
          && !(offer_valid_q && offer_io && (offer_req_q.qos == class_t'(cls)));
    end
  end

  assign io_used = offer_fire && offer_io && io_grant_q[offer_req_q.qos];
  assign io_late = offer_io && io_grant_q[offer_req_q.qos] && !offer_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_grant_q   <= '0;
      io_refused_q <= '0;
    end else begin
      io_refused_q <= ~class_ok;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (io_grant && (grant_class == class_t'(cls))) begin
          io_grant_q[cls] <= 1'b1;
        end else if (io_used && (offer_req_q.qos == class_t'(cls))) begin
          io_grant_q[cls] <= 1'b0;
        end
      end
    end
  end

  // candidates by class
  slot_mask_t                  candidate;
  slot_mask_t [NumClasses-1:0] class_candidate;
  logic       [NumClasses-1:0] offer_has;
  slot_mask_t                  slot_idle;
  logic                        admit;
  logic                        class_fits;

  // A request is offered from the cycle after it arrives, so the REQ inputs reach only the
  // slot registers and never the admission and offer choice. A granted I/O request, unlike a
  // granted agent request, still yields to the shortfall of the other classes, because its
  // grant does not end the shortfall of its own class.
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_idle[slot] = slot_valid_q[slot] && !slot_wait_q[slot] && !slot_offered[slot];
      class_fits = grant_fire ? class_ok_after_grant[slot_req_q[slot].qos] :
          class_ok[slot_req_q[slot].qos];
      if (slot_bad_q[slot]) begin
        admit = 1'b0;
      end else if (!slot_needs_trk[slot]) begin
        admit = !slot_bounce_q[slot] || (slot_granted[slot] && granted_ok);
      end else if (slot_granted[slot] && (slot < AgentSlots)) begin
        admit = granted_ok;
      end else if (slot_granted[slot]) begin
        admit = granted_ok && (!others_short[slot_req_q[slot].qos] || class_fits);
      end else begin
        admit = class_fits;
      end
      candidate[slot] = slot_idle[slot] && admit;
    end
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        class_candidate[cls][slot] = candidate[slot] && (slot_req_q[slot].qos == class_t'(cls));
      end
      offer_has[cls] = (class_candidate[cls] != '0);
    end
  end

  // class order, the same for offers and grants, each with its own age
  logic   [NumClasses-1:0][AgeW-1:0] age_q;
  logic   [NumClasses-1:0][AgeW-1:0] grant_age_q;
  logic   [NumClasses-1:0]           waiting;
  logic   [NumClasses-1:0]           class_promoted;
  logic   [NumClasses-1:0]           grant_promoted;
  class_t                            offer_first_q;
  class_t                            grant_first_q;
  logic                              sel_valid;
  class_t                            sel_class;

  always_comb begin
    waiting = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_valid_q[slot] && !slot_wait_q[slot]) begin
        waiting[slot_req_q[slot].qos] = 1'b1;
      end
    end
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      class_promoted[cls] = waiting[cls] && (age_q[cls] >= aging_threshold_i[cls]);
      grant_promoted[cls] = owed_class[cls] && (grant_age_q[cls] >= aging_threshold_i[cls]);
    end
  end

  assign sel_valid   = (offer_has != '0);
  assign sel_class   = pick_class(offer_has, class_promoted, offer_first_q);
  assign grant_class = pick_class(grant_has, grant_promoted, grant_first_q);

  // RetryAck to a request refused a tracker, or to an Evict that bounced
  slot_mask_t retry_cand;
  logic       retry_fire;
  slot_idx_t  retry_slot;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_retry_cand
    localparam int unsigned Source = slot / ReqCredits;

    if (slot >= AgentSlots) begin : g_io
      assign retry_cand[slot] = 1'b0;
    end else begin : g_agent
      logic refused;

      assign refused = !slot_granted[slot] && (slot_bounce_q[slot] ||
          (slot_needs_trk[slot] && !class_ok[slot_req_q[slot].qos]));
      assign retry_cand[slot] = slot_idle[slot] && retry_rsp_room_i[Source] &&
          (slot_bad_q[slot] || refused);
    end
  end

  // Retries take turns over the slots. A fixed order lets the low agents, refused and
  // sending again at once, keep the RetryAck from the others, whose grants then wait.
  slot_mask_t retry_gnt;

  nhn_rr_arb #(
      .Width(NumSlots)
  ) u_retry_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (retry_cand),
      .advance_i(retry_fire),
      .gnt_o    (retry_gnt),
      .idx_o    (retry_slot),
      .valid_o  (retry_fire)
  );

  // The choice is registered and the RetryAck is built from its slot a cycle later, to keep the
  // slot multiplexer behind the retry arbiter out of one cycle. A new request written into the
  // freed slot lands at the end of that cycle at the earliest, so the slot still holds the
  // retried request.
  logic       retry_fire_q;
  slot_mask_t retry_gnt_q;
  slot_idx_t  retry_slot_q;
  agent_t     retry_agent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_fire_q <= 1'b0;
      retry_gnt_q  <= '0;
      retry_slot_q <= '0;
    end else begin
      retry_fire_q <= retry_fire;
      retry_gnt_q  <= retry_fire ? retry_gnt : '0;
      if (retry_fire) begin
        retry_slot_q <= retry_slot;
      end
    end
  end

  always_comb begin
    retry_agent = '0;
    for (int unsigned slot = 0; slot < AgentSlots; slot++) begin
      if (retry_gnt_q[slot]) begin
        retry_agent = retry_agent | agent_t'(slot / ReqCredits);
      end
    end
  end

  always_comb begin
    retry_rsp_o             = '0;
    retry_rsp_o.agent       = retry_agent;
    retry_rsp_o.flit.opcode = slot_bad_q[retry_slot_q] ? RSPO_COMP : RSPO_RETRY_ACK;
    retry_rsp_o.flit.err    = slot_bad_q[retry_slot_q];
    retry_rsp_o.flit.grant  = CS_I;
    retry_rsp_o.flit.txn_id = slot_req_q[retry_slot_q].txn_id;
    retry_rsp_o.flit.qos    = slot_req_q[retry_slot_q].qos;
  end

  assign retry_rsp_valid_o = retry_fire_q;
  assign retry_owes = retry_fire && !slot_bad_q[retry_slot];

  // round robin inside each class
  slot_mask_t [NumClasses-1:0] class_gnt;
  slot_idx_t  [NumClasses-1:0] class_idx;
  logic       [NumClasses-1:0] class_gnt_valid;
  slot_idx_t                   sel_slot;

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class_arb
    nhn_rr_arb #(
        .Width(NumSlots)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (class_candidate[cls]),
        .advance_i(load_offer && (sel_class == class_t'(cls))),
        .gnt_o    (class_gnt[cls]),
        .idx_o    (class_idx[cls]),
        .valid_o  (class_gnt_valid[cls])
    );
  end

  // the offer is loaded through the one-hot grant, which is shorter than a decoded index
  slot_mask_t sel_gnt;
  req_t       sel_req;
  logic       sel_needs_trk;
  logic       sel_granted;

  assign sel_slot = class_idx[sel_class];
  assign sel_gnt  = class_gnt[sel_class];

  always_comb begin
    sel_req       = '0;
    sel_needs_trk = 1'b0;
    sel_granted   = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      sel_req       = req_t'(sel_req | (slot_req_q[slot] & {$bits(req_t){sel_gnt[slot]}}));
      sel_needs_trk = sel_needs_trk | (sel_gnt[slot] && slot_needs_trk[slot]);
      sel_granted   = sel_granted | (sel_gnt[slot] && slot_granted[slot]);
    end
  end

  // slot state
  always_comb begin
    slot_valid_d  = slot_valid_q | slot_arrive;
    slot_wait_d   = slot_wait_q;
    slot_bounce_d = slot_bounce_q;
    if (offer_fire && offer_needs_trk_q) begin
      slot_valid_d[offer_slot_q] = 1'b0;
    end else if (offer_fire) begin
      slot_wait_d[offer_slot_q] = 1'b1;
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_evict_done[slot]) begin
        slot_wait_d[slot]   = 1'b0;
        slot_bounce_d[slot] = evict_bounce_i;
        if (!evict_bounce_i) begin
          slot_valid_d[slot] = 1'b0;
        end
      end
    end
    if (retry_fire) begin
      slot_valid_d[retry_slot]  = 1'b0;
      slot_bounce_d[retry_slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_bad_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (slot_arrive[slot]) begin
          slot_bad_q[slot] <= slot_bad[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_wait_q   <= '0;
      slot_bounce_q <= '0;
    end else begin
      slot_valid_q  <= slot_valid_d;
      slot_wait_q   <= slot_wait_d;
      slot_bounce_q <= slot_bounce_d;
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot_store
    always_ff @(posedge clk_i) begin
      if (slot_arrive[slot]) begin
        slot_req_q[slot] <= slot_req[slot];
      end
    end
  end

  // offer: a refused offer stays unless the new choice ranks above it
  assign sel_rank   = {class_promoted[sel_class], sel_class};
  assign offer_rank = {class_promoted[offer_req_q.qos], offer_req_q.qos};
  assign keep_offer = offer_valid_q && !new_ready_i && (!sel_valid || (offer_rank > sel_rank));
  assign load_offer = sel_valid && !keep_offer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q     <= 1'b0;
      offer_slot_q      <= '0;
      offer_req_q       <= '0;
      offer_needs_trk_q <= 1'b0;
      offer_granted_q   <= 1'b0;
    end else if (load_offer) begin
      offer_valid_q     <= 1'b1;
      offer_slot_q      <= sel_slot;
      offer_req_q       <= sel_req;
      offer_needs_trk_q <= sel_needs_trk;
      offer_granted_q   <= sel_granted;
    end else if (!keep_offer) begin
      offer_valid_q <= 1'b0;
    end
  end

  assign new_valid_o     = offer_valid_q;
  assign new_req_o       = offer_req_q;
  assign new_slot_o      = slot_local[offer_slot_q];
  assign new_needs_trk_o = offer_needs_trk_q;

  // aging, and the turn among promoted classes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q         <= '0;
      grant_age_q   <= '0;
      offer_first_q <= '0;
      grant_first_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (!waiting[cls] || (offer_fire && (offer_req_q.qos == class_t'(cls)))) begin
          age_q[cls] <= '0;
        end else if (age_q[cls] != '1) begin
          age_q[cls] <= age_q[cls] + AgeW'(1);
        end
        if (!owed_class[cls] || (grant_fire && (grant_class == class_t'(cls)))) begin
          grant_age_q[cls] <= '0;
        end else if (grant_age_q[cls] != '1) begin
          grant_age_q[cls] <= grant_age_q[cls] + AgeW'(1);
        end
      end
      if (load_offer && class_promoted[sel_class]) begin
        offer_first_q <= sel_class + class_t'(1);
      end
      if (grant_fire && grant_promoted[grant_class]) begin
        grant_first_q <= grant_class + class_t'(1);
      end
    end
  end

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
        free_slots = free_slots + credit_t'(!slot_valid_q[Base+local_slot]);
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

    assign req_busy_o[agent] = (slot_valid_q[Base+:ReqCredits] != '0) || (pending_q[agent] != '0);

    `NHN_ASSERT(a_ingress_no_overpromise, free_slots >= promised)
    `NHN_ASSERT(a_ingress_comp_pending, !evict_comp_sent_i[agent] || (pending_q[agent] != '0))
  end

  credit_t io_free_slots;
  logic    io_credit;

  always_comb begin
    io_free_slots = '0;
    for (int unsigned local_slot = 0; local_slot < IoReqCredits; local_slot++) begin
      io_free_slots = io_free_slots + credit_t'(!slot_valid_q[AgentSlots+local_slot]);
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

  logic unused_arb;

  assign unused_arb = ^{class_gnt_valid, io_req_i.src};

  // checks
  `NHN_ASSERT(a_ingress_offer_live,
              !offer_valid_q || (slot_valid_q[offer_slot_q] && !slot_wait_q[offer_slot_q]))
  `NHN_ASSERT(a_ingress_evict_done_waits, !evict_done_i || ((slot_evict_done & slot_wait_q) != '0))
  `NHN_ASSERT(a_ingress_arrive_free, (slot_arrive & slot_valid_q) == '0)
  `NHN_ASSERT(a_ingress_credit_connected, (req_credit_o & ~$past(connected_i)) == '0)
  `NHN_ASSERT(a_ingress_credit_after_init, !(req_credit_o != '0 || io_req_credit_o) || $past
              (init_done_i))
  `NHN_ASSERT(a_ingress_io_credit, io_free_slots >= io_given_q)
  `NHN_ASSERT(a_ingress_io_source, !io_req_valid_i || (io_req_i.src == src_t'(IoSrc)))
  `NHN_ASSERT_KNOWN(a_ingress_valid_known, new_valid_o)
  `NHN_ASSERT_NEVER(a_ingress_retry_granted, retry_owes && slot_granted[retry_slot])
  `NHN_ASSERT_NEVER(a_ingress_retry_io, retry_fire && (retry_slot >= slot_idx_t'(AgentSlots)))
  `NHN_ASSERT_NEVER(a_ingress_io_grant_twice, io_grant && io_grant_q[grant_class])
  `NHN_ASSERT_NEVER(a_ingress_retry_no_room,
                    retry_fire && !retry_rsp_room_i[agent_t'(slot_req_q[retry_slot].src)])
  `NHN_ASSERT(a_ingress_retry_agent,
              !retry_fire_q || (retry_rsp_o.agent == agent_t'(slot_req_q[retry_slot_q].src)))
  `NHN_ASSERT_NEVER(a_ingress_retry_offered, retry_fire && load_offer && (sel_slot == retry_slot))
  `NHN_ASSERT(a_ingress_err_count, err_valid_o == (err_num_o != '0))

`ifndef SYNTHESIS
  // Every reservation of a class is one grant: issued to an agent and not yet used, held by the
  // I/O port, carried by a request in a slot, or used by an offer in the last cycle, whose
  // reservation drops a cycle late.
  int unsigned grants_held[NumClasses];

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      grants_held[cls] = int'(io_grant_q[cls])
          + int'(u_grant.taken_granted_q && (u_grant.taken_class_q == class_t'(cls)));
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        grants_held[cls] = grants_held[cls] + int'(u_grant.issued_q[agent][cls]);
      end
      for (int unsigned slot = 0; slot < AgentSlots; slot++) begin
        if (slot_valid_q[slot] && !slot_bad_q[slot] && slot_req_q[slot].granted &&
            (slot_req_q[slot].qos == class_t'(cls))) begin
          grants_held[cls] = grants_held[cls] + 1;
        end
      end
    end
  end

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_grant_check
    `NHN_ASSERT(a_ingress_grants_held, grants_held[cls] == int'(u_grant.reserved_q[cls]))
  end
`endif

  `NHN_STATIC_ASSERT(g_class_turn_check, NumClasses == (1 << ClassW),
                     "the promoted-class turn wraps through the class field")

endmodule
