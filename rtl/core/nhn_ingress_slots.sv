`include "nhn_assert.svh"

module nhn_ingress_slots
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
#(
    localparam int unsigned AgentSlots = NumAgents * ReqCredits,
    localparam int unsigned NumSlots   = AgentSlots + IoReqCredits,
    localparam int unsigned SlotIdxW   = $clog2(NumSlots)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // accepted requests
    input  agent_mask_t                       agent_accept_i,
    input  req_t        [ NumAgents-1:0]      agent_req_i,
    input  agent_mask_t                       agent_bad_i,
    input  logic                              io_accept_i,
    input  req_t                              io_req_i,
    // to the pipeline
    output logic                              new_valid_o,
    output req_t                              new_req_o,
    output logic        [  ReqSlotW-1:0]      new_slot_o,
    output logic                              new_needs_trk_o,
    input  logic                              new_ready_i,
    input  logic        [   SfBanks-1:0]      bank_busy_i,
    // outcome of a tracker-less Evict at P4
    input  logic                              evict_done_i,
    input  src_t                              evict_done_src_i,
    input  logic        [  ReqSlotW-1:0]      evict_done_slot_i,
    input  logic                              evict_bounce_i,
    // RetryAck choice
    output logic        [  NumSlots-1:0]      retry_want_o,
    input  logic                              retry_fire_i,
    input  logic        [  SlotIdxW-1:0]      retry_slot_i,
    // admission and grants
    input  logic        [NumClasses-1:0]      class_ok_i,
    input  logic        [NumClasses-1:0]      class_ok_after_grant_i,
    input  logic        [NumClasses-1:0]      others_short_i,
    input  logic                              granted_ok_i,
    input  logic        [NumClasses-1:0]      granted_hold_i,
    input  logic        [NumClasses-1:0]      turn_hold_i,
    input  logic        [NumClasses-1:0]      owed_class_i,
    input  logic        [NumClasses-1:0]      grant_has_i,
    input  logic                              grant_fire_i,
    input  logic                              io_grant_i,
    output class_t                            grant_class_o,
    output logic                              offer_take_o,
    output logic                              offer_granted_o,
    output class_t                            offer_class_o,
    output logic                              offer_fire_o,
    output logic        [NumClasses-1:0]      slot_demand_o,
    output logic        [NumClasses-1:0]      granted_wait_o,
    output logic                              evict_drop_o,
    output class_t                            evict_class_o,
    output logic        [NumClasses-1:0]      io_wait_o,
    output logic        [NumClasses-1:0]      io_held_o,
    output logic                              io_late_o,
    input  logic        [NumClasses-1:0][7:0] aging_threshold_i,
    // slot contents
    output logic        [  NumSlots-1:0]      slot_valid_o,
    output logic        [  NumSlots-1:0]      slot_bad_o,
    output logic        [  NumSlots-1:0]      slot_granted_o,
    output req_t        [  NumSlots-1:0]      slot_req_o
);

  localparam int unsigned AgeW = 8;

  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;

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
  logic                                    offer_take_q;
  slot_mask_t                              offer_gnt_q;
  logic                                    offer_fire;
  logic                                    keep_offer;
  logic                                    load_offer;
  logic       [    ClassW:0]               sel_rank;
  logic       [    ClassW:0]               offer_rank;

  assign offer_fire      = offer_valid_q && new_ready_i;
  assign offer_fire_o    = offer_fire;
  assign offer_take_o    = offer_take_q;
  assign offer_granted_o = offer_granted_q;
  assign offer_class_o   = offer_req_q.qos;

  // trackers granted to the I/O port, one per class
  logic                  offer_io;
  logic [NumClasses-1:0] io_grant_q;
  logic [NumClasses-1:0] io_grant_free;
  logic [NumClasses-1:0] io_refused_q;
  logic                  io_used;

  assign offer_io = offer_slot_q >= SlotIdxW'(AgentSlots);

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
      assign accept = io_accept_i;
    end else begin : g_agent
      assign accept = agent_accept_i[Source];
    end
    assign slot_arrive[slot] = accept && first_free[Local];

    assign slot_local[slot]  = ReqSlotW'(Local);
    if (IsIo) begin : g_io_req
      assign slot_req[slot] = slot_arrive[slot] ? io_req_i : slot_req_q[slot];
    end else begin : g_agent_req
      assign slot_req[slot] = slot_arrive[slot] ? agent_req_i[Source] : slot_req_q[slot];
    end
    if (IsIo) begin : g_io_bad
      assign slot_bad[slot] = 1'b0;
    end else begin : g_agent_bad
      assign slot_bad[slot] = agent_bad_i[Source];
    end
    assign slot_needs_trk[slot] = IsIo || (slot_req_q[slot].opcode != REQ_EVICT);
    if (IsIo) begin : g_io_granted
      assign slot_granted[slot] = io_grant_free[slot_req_q[slot].qos];
    end else begin : g_agent_granted
      assign slot_granted[slot] = slot_req_q[slot].granted;
    end
    assign slot_offered[slot] = offer_gnt_q[slot];
    assign slot_evict_done[slot] = evict_done_i && (evict_done_src_i == src_t'(Source))
        && (evict_done_slot_i == ReqSlotW'(Local));
  end

  always_comb begin
    slot_demand_o  = '0;
    granted_wait_o = '0;
    evict_drop_o   = 1'b0;
    evict_class_o  = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_valid_q[slot] && slot_needs_trk[slot] && !slot_bad_q[slot]) begin
        slot_demand_o[slot_req_q[slot].qos] = 1'b1;
      end
      if ((slot < AgentSlots) && slot_valid_q[slot] && !slot_wait_q[slot] && !slot_bad_q[slot]
          && slot_req_q[slot].granted) begin
        granted_wait_o[slot_req_q[slot].qos] = 1'b1;
      end
      if (slot_evict_done[slot] && !evict_bounce_i && slot_granted[slot]) begin
        evict_drop_o  = 1'b1;
        evict_class_o = slot_req_q[slot].qos;
      end
    end
  end

  // The I/O port asks for a grant only in a class that was refused a tracker in the last
  // cycle, taken from a register to keep the margins off the grant choice. An I/O request
  // offered without its grant still returns the grant when it enters P0. The grant is then
  // hidden from the other I/O slots of the class while that offer is held.
  always_comb begin
    io_wait_o = '0;
    for (int unsigned slot = AgentSlots; slot < NumSlots; slot++) begin
      if (slot_valid_q[slot] && !slot_wait_q[slot] && !slot_offered[slot]) begin
        io_wait_o[slot_req_q[slot].qos] = 1'b1;
      end
    end
    io_wait_o = io_wait_o & io_refused_q & ~io_grant_q;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      io_grant_free[cls] = io_grant_q[cls]
          && !(offer_valid_q && offer_io && (offer_req_q.qos == class_t'(cls)));
    end
  end

  assign io_used   = offer_fire && offer_io && io_grant_q[offer_req_q.qos];
  assign io_late_o = offer_io && io_grant_q[offer_req_q.qos] && !offer_granted_q;
  assign io_held_o = io_grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_grant_q   <= '0;
      io_refused_q <= '0;
    end else begin
      io_refused_q <= ~class_ok_i;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (io_grant_i && (grant_class_o == class_t'(cls))) begin
          io_grant_q[cls] <= 1'b1;
        end else if (io_used && (offer_req_q.qos == class_t'(cls))) begin
          io_grant_q[cls] <= 1'b0;
        end
      end
    end
  end

  // A busy SF bank would hold the offer, and P0 with it, until its write buffer drains, so the
  // choice passes over its slots and an offer waiting on it is replaced whatever its rank. A
  // promoted class waiting on a bank claims it from the next cycle, and the slots of classes
  // not promoted are passed over for it too, so that it drains.
  logic                  offer_bank_busy;
  slot_mask_t            slot_bank_skip;
  slot_mask_t            slot_held;
  slot_mask_t            slot_waiting;
  logic [NumClasses-1:0] class_promoted;

  if (SfBanks > 1) begin : g_bank_skip
    logic [NumSlots-1:0][BankW-1:0] slot_bank;
    logic [   BankW-1:0]            offer_bank;
    logic [ SfBanks-1:0]            bank_claim_q;
    logic [ SfBanks-1:0]            bank_claim;

    assign offer_bank      = set_bank(line_set(addr_line(offer_req_q.addr)));
    assign offer_bank_busy = offer_valid_q && bank_busy_i[offer_bank];

    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      assign slot_bank[slot]      = set_bank(line_set(addr_line(slot_req_q[slot].addr)));
      assign slot_bank_skip[slot] = bank_busy_i[slot_bank[slot]]
          || (bank_claim_q[slot_bank[slot]] && !class_promoted[slot_req_q[slot].qos]);
    end

    always_comb begin
      bank_claim = '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (slot_waiting[slot] && slot_bank_skip[slot]
            && class_promoted[slot_req_q[slot].qos]) begin
          bank_claim[slot_bank[slot]] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_claim_q <= '0;
      end else begin
        bank_claim_q <= bank_claim;
      end
    end
  end else begin : g_one_bank
    logic unused_bank_busy;

    assign offer_bank_busy  = 1'b0;
    assign slot_bank_skip   = '0;
    assign unused_bank_busy = ^bank_busy_i;
  end

  // candidates by class, without and with a grant sent in this cycle
  slot_mask_t [1:0]                 candidate;
  slot_mask_t [1:0][NumClasses-1:0] class_candidate;
  logic       [1:0][NumClasses-1:0] offer_has;
  slot_mask_t                       slot_idle;
  slot_mask_t                       slot_open;
  slot_mask_t [1:0]                 slot_admit;
  logic                             admit;
  logic                             class_fits;

  // A request is offered from the cycle after it arrives, so the REQ inputs reach only the
  // slot registers and never the admission and offer choice. A granted I/O request, unlike a
  // granted agent request, still yields to the shortfall of the other classes, because its
  // grant does not end the shortfall of its own class.
  //
  // The grant of this cycle comes late and only decides which admission rule a class meets.
  // The offer is therefore chosen both ways, and the grant selects one choice at the registers,
  // so that the grant choice and the offer choice run side by side.
  // A slot held for the turn is left out of both choices for the cycle. The hold is formed from
  // registers, so it stays off the admission path.
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_held[slot] = (slot_needs_trk[slot] || slot_bounce_q[slot])
          && (turn_hold_i[slot_req_q[slot].qos]
              || ((slot < AgentSlots) && slot_req_q[slot].granted
                  && granted_hold_i[slot_req_q[slot].qos]));
      slot_idle[slot] = slot_valid_q[slot] && !slot_wait_q[slot] && !slot_offered[slot]
          && !slot_held[slot];
      slot_waiting[slot] = slot_valid_q[slot] && !slot_wait_q[slot] && !slot_held[slot]
          && !slot_bad_q[slot];
    end
  end

  // A slot enters at most once in a round of each class. The round of a class ends once no
  // slot of that class that is admitted is left to enter, so a slot passed over for its bank
  // holds every other slot of its class to one entry. The end is also found without the
  // admission, from registers, for the choice. The registered clear follows a cycle later.
  slot_mask_t [NumClasses-1:0] round_done_q;
  slot_mask_t [NumClasses-1:0] round_done_d;
  slot_mask_t                  round_ready;
  logic       [NumClasses-1:0] round_idle;
  logic       [NumClasses-1:0] round_end;

  always_comb begin
    round_idle = '1;
    round_end  = '1;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_waiting[slot] && !round_done_q[slot_req_q[slot].qos][slot]) begin
        round_idle[slot_req_q[slot].qos] = 1'b0;
        if (slot_admit[0][slot] || slot_admit[1][slot]) begin
          round_end[slot_req_q[slot].qos] = 1'b0;
        end
      end
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      round_ready[slot] = !round_done_q[slot_req_q[slot].qos][slot]
          || round_idle[slot_req_q[slot].qos];
    end
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      round_done_d[cls] = round_end[cls] ? '0 : round_done_q[cls];
    end
    if (offer_fire) begin
      round_done_d[offer_req_q.qos][offer_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_done_q <= '0;
    end else begin
      round_done_q <= round_done_d;
    end
  end

  always_comb begin
    slot_open = slot_idle & ~slot_bank_skip & round_ready;
    for (int unsigned sent = 0; sent < 2; sent++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        class_fits = (sent != 0) ? class_ok_after_grant_i[slot_req_q[slot].qos] :
            class_ok_i[slot_req_q[slot].qos];
        if (slot_bad_q[slot]) begin
          admit = 1'b0;
        end else if (!slot_needs_trk[slot]) begin
          admit = !slot_bounce_q[slot] || (slot_granted[slot] && granted_ok_i);
        end else if (slot_granted[slot] && (slot < AgentSlots)) begin
          admit = granted_ok_i;
        end else if (slot_granted[slot]) begin
          admit = granted_ok_i && (!others_short_i[slot_req_q[slot].qos] || class_fits);
        end else begin
          admit = class_fits;
        end
        slot_admit[sent][slot] = admit;
        candidate[sent][slot]  = slot_open[slot] && admit;
      end
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        for (int unsigned slot = 0; slot < NumSlots; slot++) begin
          class_candidate[sent][cls][slot] = candidate[sent][slot]
              && (slot_req_q[slot].qos == class_t'(cls));
        end
        offer_has[sent][cls] = (class_candidate[sent][cls] != '0);
      end
    end
  end

  // a request refused a tracker, an Evict that bounced, or a bad request, for the RetryAck choice
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_retry_want
    if (slot >= AgentSlots) begin : g_io
      assign retry_want_o[slot] = 1'b0;
    end else begin : g_agent
      logic refused;

      assign refused = !slot_granted[slot] && (slot_bounce_q[slot] ||
          (slot_needs_trk[slot] && !class_ok_i[slot_req_q[slot].qos]));
      assign retry_want_o[slot] = slot_idle[slot] && (slot_bad_q[slot] || refused);
    end
  end

  // class order, the same for offers and grants, each with its own age
  logic   [NumClasses-1:0][AgeW-1:0] age_q;
  logic   [NumClasses-1:0][AgeW-1:0] grant_age_q;
  logic   [NumClasses-1:0]           waiting;
  logic   [NumClasses-1:0]           grant_promoted;
  class_t                            offer_first_q;
  class_t                            grant_first_q;
  logic   [           1:0]           choice_valid;
  class_t [           1:0]           choice_class;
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
      grant_promoted[cls] = owed_class_i[cls] && (grant_age_q[cls] >= aging_threshold_i[cls]);
    end
  end

  always_comb begin
    for (int unsigned sent = 0; sent < 2; sent++) begin
      choice_valid[sent] = (offer_has[sent] != '0);
      choice_class[sent] = pick_class(offer_has[sent], class_promoted, offer_first_q);
    end
  end

  assign sel_valid     = grant_fire_i ? choice_valid[1] : choice_valid[0];
  assign sel_class     = grant_fire_i ? choice_class[1] : choice_class[0];
  assign grant_class_o = pick_class(grant_has_i, grant_promoted, grant_first_q);

  // Round robin inside each class, from above the last offer and then from the bottom. The
  // grant comes from prefix ORs of the candidates, which keep a carry chain off the choice.
  // The class masks follow the offer register a cycle after it loads, which keeps P0 ready and
  // the choice off them, and the new offer is already out of the choice in that cycle.
  slot_mask_t [NumClasses-1:0]                 class_mask_q;
  logic                                        offer_loaded_q;
  slot_mask_t [           1:0][NumClasses-1:0] class_gnt;
  slot_mask_t [           1:0]                 choice_gnt;
  slot_idx_t                                   sel_slot;
  slot_mask_t                                  masked;
  slot_mask_t                                  below_masked;
  slot_mask_t                                  below_any;
  slot_mask_t                                  lower_mask;
  slot_mask_t                                  offer_above;

  always_comb begin
    for (int unsigned sent = 0; sent < 2; sent++) begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        masked = class_candidate[sent][cls] & class_mask_q[cls];
        for (int unsigned bit_idx = 0; bit_idx < NumSlots; bit_idx++) begin
          lower_mask            = (slot_mask_t'(1) << bit_idx) - slot_mask_t'(1);
          below_masked[bit_idx] = |(masked & lower_mask);
          below_any[bit_idx]    = |(class_candidate[sent][cls] & lower_mask);
        end
        if (masked != '0) begin
          class_gnt[sent][cls] = masked & ~below_masked;
        end else begin
          class_gnt[sent][cls] = class_candidate[sent][cls] & ~below_any;
        end
      end
      choice_gnt[sent] = class_gnt[sent][choice_class[sent]];
    end
  end

  // the slots above the offer, or every slot after the last
  always_comb begin
    offer_above = '1;
    for (int unsigned slot = 0; slot < NumSlots - 1; slot++) begin
      if (offer_slot_q == slot_idx_t'(slot)) begin
        offer_above = ~((slot_mask_t'(2) << slot) - slot_mask_t'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_loaded_q <= 1'b0;
      class_mask_q   <= '1;
    end else begin
      offer_loaded_q <= load_offer;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (offer_loaded_q && (offer_req_q.qos == class_t'(cls))) begin
          class_mask_q[cls] <= offer_above;
        end
      end
    end
  end

  // the offer is loaded through the one-hot grant, which is shorter than a decoded index
  slot_mask_t sel_gnt;
  req_t       sel_req;
  logic       sel_needs_trk;
  logic       sel_granted;

  assign sel_gnt = grant_fire_i ? choice_gnt[1] : choice_gnt[0];

  always_comb begin
    sel_req       = '0;
    sel_needs_trk = 1'b0;
    sel_granted   = 1'b0;
    sel_slot      = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      sel_req       = req_t'(sel_req | (slot_req_q[slot] & {$bits(req_t) {sel_gnt[slot]}}));
      sel_slot      = sel_slot | (slot_idx_t'(slot) & {SlotIdxW{sel_gnt[slot]}});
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
    if (retry_fire_i) begin
      slot_valid_d[retry_slot_i]  = 1'b0;
      slot_bounce_d[retry_slot_i] = 1'b0;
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

  assign slot_valid_o   = slot_valid_q;
  assign slot_bad_o     = slot_bad_q;
  assign slot_granted_o = slot_granted;
  assign slot_req_o     = slot_req_q;

  // offer: a refused offer stays unless the new choice ranks above it, and on a busy bank it
  // ranks lowest
  assign sel_rank   = {class_promoted[sel_class], sel_class};
  assign offer_rank = offer_bank_busy ? '0 : {class_promoted[offer_req_q.qos], offer_req_q.qos};
  assign keep_offer = offer_valid_q && !new_ready_i && (!sel_valid || (offer_rank > sel_rank));
  assign load_offer = sel_valid && !keep_offer;

  // The offered slot is also held one-hot, and whether the offer takes a tracker in a flag of
  // its own, because the valid flag and the slot index have too many loads for the choice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q     <= 1'b0;
      offer_slot_q      <= '0;
      offer_gnt_q       <= '0;
      offer_req_q       <= '0;
      offer_needs_trk_q <= 1'b0;
      offer_take_q      <= 1'b0;
      offer_granted_q   <= 1'b0;
    end else if (load_offer) begin
      offer_valid_q     <= 1'b1;
      offer_slot_q      <= sel_slot;
      offer_gnt_q       <= sel_gnt;
      offer_req_q       <= sel_req;
      offer_needs_trk_q <= sel_needs_trk;
      offer_take_q      <= sel_needs_trk;
      offer_granted_q   <= sel_granted;
    end else if (!keep_offer) begin
      offer_valid_q <= 1'b0;
      offer_gnt_q   <= '0;
      offer_take_q  <= 1'b0;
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
        if (!owed_class_i[cls] || (grant_fire_i && (grant_class_o == class_t'(cls)))) begin
          grant_age_q[cls] <= '0;
        end else if (grant_age_q[cls] != '1) begin
          grant_age_q[cls] <= grant_age_q[cls] + AgeW'(1);
        end
      end
      if (load_offer && class_promoted[sel_class]) begin
        offer_first_q <= sel_class + class_t'(1);
      end
      if (grant_fire_i && grant_promoted[grant_class_o]) begin
        grant_first_q <= grant_class_o + class_t'(1);
      end
    end
  end

  // checks
  `NHN_ASSERT(a_ingress_offer_live,
              !offer_valid_q || (slot_valid_q[offer_slot_q] && !slot_wait_q[offer_slot_q]))
  `NHN_ASSERT(a_ingress_evict_done_waits, !evict_done_i || ((slot_evict_done & slot_wait_q) != '0))
  `NHN_ASSERT(a_ingress_arrive_free, (slot_arrive & slot_valid_q) == '0)
  `NHN_ASSERT_KNOWN(a_ingress_valid_known, new_valid_o)
  `NHN_ASSERT(a_ingress_offer_gnt,
              offer_gnt_q == ({NumSlots{offer_valid_q}} & (slot_mask_t'(1) << offer_slot_q)))
  `NHN_ASSERT(a_ingress_offer_take, offer_take_q == (offer_valid_q && offer_needs_trk_q))
  `NHN_ASSERT_NEVER(a_ingress_retry_granted,
                    retry_fire_i && !slot_bad_q[retry_slot_i] && slot_granted[retry_slot_i])
  `NHN_ASSERT_NEVER(a_ingress_retry_offered,
                    retry_fire_i && load_offer && (sel_slot == retry_slot_i))
  `NHN_ASSERT_NEVER(a_ingress_io_grant_twice, io_grant_i && io_grant_q[grant_class_o])

  for (genvar sent = 0; sent < 2; sent++) begin : g_choice_check
    for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
      `NHN_ASSERT_ONEHOT0(a_ingress_class_gnt_onehot, class_gnt[sent][cls])
      `NHN_ASSERT(a_ingress_class_gnt_subset,
                  (class_gnt[sent][cls] & ~class_candidate[sent][cls]) == '0)
      `NHN_ASSERT(a_ingress_class_gnt_any,
                  (class_candidate[sent][cls] == '0) || (class_gnt[sent][cls] != '0))
    end
  end

`ifndef SYNTHESIS
  // entries of a class by other slots while a slot of it stays admitted, which the rounds
  // hold to two of each, simulation only
  logic [NumSlots-1:0][7:0] passed_q;
  slot_mask_t               admitted;

  assign admitted = slot_waiting & (slot_admit[0] | slot_admit[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (!admitted[slot]) begin
          passed_q[slot] <= '0;
        end else if (offer_fire && (offer_slot_q != slot_idx_t'(slot))
                     && (offer_req_q.qos == slot_req_q[slot].qos) && (passed_q[slot] != '1)) begin
          passed_q[slot] <= passed_q[slot] + 8'd1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_order_check
    `NHN_ASSERT(a_ingress_class_order, 32'(passed_q[slot]) <= 2 * (NumSlots - 1))
  end
`endif

  `NHN_STATIC_ASSERT(g_class_turn_check, NumClasses == (1 << ClassW),
                     "the promoted-class turn wraps through the class field")

endmodule
