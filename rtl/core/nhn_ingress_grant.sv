`include "nhn_assert.svh"

module nhn_ingress_grant
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
#(
    localparam int unsigned CountW = TrkW + 4
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // classes with a request in the slots that needs a tracker
    input  logic        [NumClasses-1:0]                 slot_demand_i,
    // offer register toward P0
    input  logic                                         offer_take_i,
    input  logic                                         offer_granted_i,
    input  class_t                                       offer_class_i,
    input  logic                                         offer_fire_i,
    // RetryAcks sent on RSP_OUT, each owing a grant
    input  agent_mask_t                                  retry_sent_i,
    input  class_t      [ NumAgents-1:0]                 retry_sent_class_i,
    // granted flits used or refused, and a granted Evict that completed
    input  agent_mask_t                                  used_i,
    input  agent_mask_t                                  lost_i,
    input  class_t      [ NumAgents-1:0]                 used_class_i,
    input  logic                                         evict_drop_i,
    input  class_t                                       evict_class_i,
    // I/O line operations waiting for a tracker, grants held by the I/O port, and an I/O offer
    // that carries a grant late
    input  logic        [NumClasses-1:0]                 io_wait_i,
    input  logic        [NumClasses-1:0]                 io_held_i,
    output logic                                         io_grant_o,
    input  logic                                         io_late_i,
    // CreditGrant in the class the ingress orders first
    input  class_t                                       grant_class_i,
    output logic        [NumClasses-1:0]                 grant_has_o,
    output logic                                         grant_fire_o,
    output logic                                         grant_rsp_valid_o,
    output rspo_req_t                                    grant_rsp_o,
    input  agent_mask_t                                  grant_rsp_room_i,
    // admission for the ingress
    output logic        [NumClasses-1:0]                 class_ok_o,
    output logic        [NumClasses-1:0]                 class_ok_after_grant_o,
    output logic        [NumClasses-1:0]                 others_short_o,
    output logic                                         granted_ok_o,
    output logic        [NumClasses-1:0]                 owed_class_o,
    output logic        [ NumAgents-1:0][NumClasses-1:0] issued_o,
    output agent_mask_t                                  grant_busy_o,
    // tracker accounting
    input  logic        [        TrkW:0]                 trk_free_count_i,
    input  logic        [NumClasses-1:0][        TrkW:0] trk_class_count_i,
    input  logic        [        TrkW:0]                 trk_evict_count_i,
    input  logic        [        TrkW:0]                 trk_drain_count_i,
    input  logic        [NumClasses-1:0][        TrkW:0] class_reserve_i
);

  localparam int unsigned GrantW = TxnW + 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [GrantW-1:0] grant_count_t;

  // grants owed to each agent and class, and grants sent but not yet used
  grant_count_t [ NumAgents-1:0][NumClasses-1:0] owed_q;
  grant_count_t [ NumAgents-1:0][NumClasses-1:0] issued_q;
  count_t       [NumClasses-1:0]                 reserved_q;
  agent_t                                        grant_agent;

  always_comb begin
    owed_class_o = io_wait_i;
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      grant_busy_o[agent] = 1'b0;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        issued_o[agent][cls] = (issued_q[agent][cls] != '0);
        if (owed_q[agent][cls] != '0) begin
          owed_class_o[cls]   = 1'b1;
          grant_busy_o[agent] = 1'b1;
        end
        if (issued_q[agent][cls] != '0) begin
          grant_busy_o[agent] = 1'b1;
        end
      end
    end
  end

  // Admission runs over two cycles so that no tracker count or adder chain meets the offer
  // choice. The margins of the rule are registered per class, and the offer and grant choices
  // correct them by the events of the last cycle and the offer now in the register. The free,
  // eviction and draining counts enter the margins at once, because a stale one could dip into
  // the eviction reserve. The class counts only set the shortfalls, so they are taken a cycle
  // old to shorten the margin path.
  typedef logic signed [CountW:0] margin_t;

  count_t [NumClasses-1:0] class_count_q;
  logic                    taken_q;
  logic                    taken_granted_q;
  class_t                  taken_class_q;
  logic                    grant_fire_q;

  // A granted offer that enters P0 drops its reservation a cycle later, so that P0 ready does
  // not reach the reservation counters. Until then the margins count it as taken, not held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_count_q   <= '0;
      taken_q         <= 1'b0;
      taken_granted_q <= 1'b0;
      taken_class_q   <= '0;
      grant_fire_q    <= 1'b0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        class_count_q[cls] <= count_t'(trk_class_count_i[cls]);
      end
      taken_q         <= offer_fire_i && offer_take_i;
      taken_granted_q <= offer_fire_i && offer_take_i && (offer_granted_i || io_late_i);
      taken_class_q   <= offer_class_i;
      grant_fire_q    <= grant_fire_o;
    end
  end

  // margins of the rule
  logic    [NumClasses-1:0] demand;
  count_t                   free_count;
  count_t                   drain_count;
  count_t                   evict_need;
  count_t  [NumClasses-1:0] class_held;
  count_t  [NumClasses-1:0] shortfall;
  count_t  [NumClasses-1:0] others_short;
  count_t                   reserved_sum;
  count_t                   reserved_total;
  margin_t                  free_margin;
  margin_t [NumClasses-1:0] base_offer;
  margin_t [NumClasses-1:0] base_grant;
  margin_t [NumClasses-1:0] base_offer_q;
  margin_t [NumClasses-1:0] base_grant_q;
  margin_t                  base_granted_q;
  logic    [           2:0] unbacked_over;
  logic    [           2:0] unbacked_over_q;
  logic    [NumClasses-1:0] others_short_q;

  assign demand = owed_class_o | slot_demand_i;
  assign free_count = count_t'(trk_free_count_i);
  assign drain_count = count_t'(trk_drain_count_i);
  assign evict_need  = (trk_evict_count_i >= (TrkW + 1)'(EvictReserve)) ? '0 :
      count_t'(EvictReserve) - count_t'(trk_evict_count_i);

  // a grant holds a tracker from its issue until its request takes one
  always_comb begin
    reserved_sum = '0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      reserved_sum = reserved_sum + reserved_q[cls];
    end
  end

  assign reserved_total = reserved_sum - count_t'(taken_granted_q);

  // The tracker that P0 took in the last cycle is not in the registered class counts yet. A grant
  // held by the I/O port does not count, because an I/O request waits in the home and would
  // otherwise end its class's shortfall while the freed trackers go to other classes.
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      class_held[cls] = class_count_q[cls] + reserved_q[cls] - count_t'(io_held_i[cls])
          + count_t'(taken_q && !taken_granted_q && (taken_class_q == class_t'(cls)));
      shortfall[cls] = '0;
      if (demand[cls] && (class_held[cls] < count_t'(class_reserve_i[cls]))) begin
        shortfall[cls] = count_t'(class_reserve_i[cls]) - class_held[cls];
      end
    end
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      others_short[cls] = '0;
      for (int unsigned other = 0; other < NumClasses; other++) begin
        if (other != cls) begin
          others_short[cls] = others_short[cls] + shortfall[other];
        end
      end
    end
  end

  // Grants also count trackers that wait only for memory data and CompAck, because a grant
  // held on a free tracker idles it for the whole resend. A new request may take a free
  // tracker only beyond the grants that the draining trackers do not cover.
  assign free_margin = margin_t'(free_count) - margin_t'(evict_need);

  // The tracker counts arrive late through an adder tree, so the offer and grant margins are
  // formed as carry-save sums with one carry chain after them, with the eviction need written
  // as the live evictions up to the reserve less the reserve. The registered terms are negated
  // beforehand, and the zero clamp of the grants that draining trackers do not cover is a
  // select between two sums.
  function automatic margin_t add_three(margin_t first, margin_t second, margin_t third);
    margin_t sum;
    margin_t carry;
    sum   = first ^ second ^ third;
    carry = ((first & second) | (first & third) | (second & third)) << 1;
    return sum + carry;
  endfunction

  function automatic margin_t add_four(margin_t first, margin_t second, margin_t third,
                                       margin_t fourth);
    margin_t sum;
    margin_t carry;
    sum   = first ^ second ^ third;
    carry = ((first & second) | (first & third) | (second & third)) << 1;
    return add_three(sum, carry, fourth);
  endfunction

  count_t                   evict_live;
  logic                     drain_covers;
  margin_t [NumClasses-1:0] offer_debit;
  margin_t [NumClasses-1:0] grant_debit;

  assign evict_live = (trk_evict_count_i >= (TrkW + 1)'(EvictReserve)) ? count_t'(EvictReserve) :
      count_t'(trk_evict_count_i);
  assign drain_covers = (drain_count >= reserved_total);

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      offer_debit[cls] = -(margin_t'(EvictReserve) + margin_t'(others_short[cls]));
      grant_debit[cls] = offer_debit[cls] - margin_t'(reserved_total);
      base_grant[cls] = add_four(margin_t'(free_count), margin_t'(drain_count),
                                 margin_t'(evict_live), grant_debit[cls]);
      base_offer[cls] = drain_covers ?
          add_three(margin_t'(free_count), margin_t'(evict_live), offer_debit[cls]) :
          base_grant[cls];
    end
  end

  // held grants less draining trackers at or above 1, 0 and -1
  assign unbacked_over[0] = reserved_total > drain_count;
  assign unbacked_over[1] = reserved_total >= drain_count;
  assign unbacked_over[2] = (reserved_total + count_t'(1)) >= drain_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_offer_q    <= '0;
      base_grant_q    <= '0;
      base_granted_q  <= '0;
      unbacked_over_q <= '0;
      others_short_q  <= '0;
    end else begin
      base_offer_q    <= base_offer;
      base_grant_q    <= base_grant;
      base_granted_q  <= free_margin;
      unbacked_over_q <= unbacked_over;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        others_short_q[cls] <= (others_short[cls] != '0);
      end
    end
  end

  // Growth of the unbacked grants, max(0, held - draining), when the held grants move by step
  // from the registered count. Steps run from -1 (a granted offer) to 2 (two grants).
  function automatic margin_t unbacked_growth(logic signed [2:0] step, logic [2:0] over);
    margin_t growth;
    growth = '0;
    if (step < 0) begin
      growth = -margin_t'(over[0]);
    end else if (step > 0) begin
      growth = margin_t'(over[1]) + ((step > 1) ? margin_t'(over[2]) : '0);
    end
    return growth;
  endfunction

  // Decision. The tracker taken by P0 and the grant sent in the last cycle, and the offer now
  // in the register, are taken off the registered margins, while a tracker freed since is seen
  // a cycle late. A granted offer takes a free tracker, never a draining one, so its grant
  // leaves the backing. Each need is given without and with a grant sent in this cycle.
  logic                                     offer_take_plain;
  logic                                     offer_take_granted;
  margin_t [           1:0]                 need_offer;
  margin_t                                  need_grant;
  logic    [           1:0][NumClasses-1:0] offer_ok;
  logic    [NumClasses-1:0]                 grant_ok;

  assign offer_take_plain   = offer_take_i && !offer_granted_i;
  assign offer_take_granted = offer_take_i && offer_granted_i;

  always_comb begin
    for (int unsigned extra = 0; extra < 2; extra++) begin
      need_offer[extra] = margin_t'(taken_q) + margin_t'(offer_take_i) +
          unbacked_growth(3'(grant_fire_q) + 3'(extra) - 3'(offer_take_granted), unbacked_over_q);
    end
  end

  assign need_grant = margin_t'(offer_take_plain) + margin_t'(taken_q) + margin_t'(grant_fire_q);

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned extra = 0; extra < 2; extra++) begin
        offer_ok[extra][cls] = base_offer_q[cls] > need_offer[extra];
      end
      grant_ok[cls] = base_grant_q[cls] > need_grant;
    end
  end

  assign class_ok_o             = offer_ok[0];
  assign class_ok_after_grant_o = offer_ok[1];
  assign others_short_o         = others_short_q;

  // a granted request needs only a free tracker outside the eviction reserve
  assign granted_ok_o           = base_granted_q > (margin_t'(offer_take_i) + margin_t'(taken_q));

  // Round robin over agents inside a class. The I/O port is never retried, so without a share
  // of the grants it would starve under saturation. A waiting I/O request takes the next grant
  // of its class unless the last one went to the I/O port and an agent is owed one, and the
  // grant stays inside the ingress.
  agent_mask_t [NumClasses-1:0] grant_req;
  agent_mask_t [NumClasses-1:0] grant_gnt;
  agent_t      [NumClasses-1:0] grant_idx;
  logic        [NumClasses-1:0] grant_gnt_valid;
  logic        [NumClasses-1:0] io_first;
  logic        [NumClasses-1:0] io_last_q;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        grant_req[cls][agent] = (owed_q[agent][cls] != '0) && grant_rsp_room_i[agent];
      end
      io_first[cls] = io_wait_i[cls] && (!io_last_q[cls] || (grant_req[cls] == '0));
      grant_has_o[cls] = ((grant_req[cls] != '0) || io_wait_i[cls]) && grant_ok[cls];
    end
  end

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_grant_arb
    nhn_rr_arb #(
        .Width(NumAgents)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (grant_req[cls]),
        .advance_i(grant_rsp_valid_o && (grant_class_i == class_t'(cls))),
        .gnt_o    (grant_gnt[cls]),
        .idx_o    (grant_idx[cls]),
        .valid_o  (grant_gnt_valid[cls])
    );
  end

  assign grant_fire_o = (grant_has_o != '0);
  assign grant_agent  = grant_idx[grant_class_i];
  assign io_grant_o   = grant_fire_o && io_first[grant_class_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_last_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (grant_fire_o && (grant_class_i == class_t'(cls))) begin
          io_last_q[cls] <= io_grant_o;
        end
      end
    end
  end

  always_comb begin
    grant_rsp_o             = '0;
    grant_rsp_o.agent       = grant_agent;
    grant_rsp_o.flit.opcode = RSPO_CREDIT_GRANT;
    grant_rsp_o.flit.qos    = grant_class_i;
  end

  assign grant_rsp_valid_o = grant_fire_o && !io_grant_o;

  // owed and issued grants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      issued_q <= '0;
    end else begin
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        for (int unsigned cls = 0; cls < NumClasses; cls++) begin
          owed_q[agent][cls] <= owed_q[agent][cls]
              + grant_count_t'(retry_sent_i[agent] && (retry_sent_class_i[agent] == class_t'(cls)))
              - grant_count_t'(grant_rsp_valid_o && (grant_agent == agent_t'(agent))
                               && (grant_class_i == class_t'(cls)));
          issued_q[agent][cls] <= issued_q[agent][cls]
              + grant_count_t'(grant_rsp_valid_o && (grant_agent == agent_t'(agent))
                               && (grant_class_i == class_t'(cls)))
              - grant_count_t'(used_i[agent] && (used_class_i[agent] == class_t'(cls)));
        end
      end
    end
  end

  // trackers held for grants
  count_t [NumClasses-1:0] reserve_drop;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      reserve_drop[cls] = count_t'(taken_granted_q && (taken_class_q == class_t'(cls)));
      reserve_drop[cls] = reserve_drop[cls]
          + count_t'(evict_drop_i && (evict_class_i == class_t'(cls)));
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        if (lost_i[agent] && (used_class_i[agent] == class_t'(cls))) begin
          reserve_drop[cls] = reserve_drop[cls] + count_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        reserved_q[cls] <= reserved_q[cls]
            + count_t'(grant_fire_o && (grant_class_i == class_t'(cls))) - reserve_drop[cls];
      end
    end
  end

  logic unused_arb;

  assign unused_arb = ^{grant_gnt, grant_gnt_valid};

  // checks
  `NHN_ASSERT_NEVER(a_grant_no_room, grant_rsp_valid_o && !grant_rsp_room_i[grant_rsp_o.agent])
  `NHN_ASSERT_NEVER(a_grant_class_idle, grant_fire_o && !grant_has_o[grant_class_i])
  `NHN_ASSERT(a_grant_lost_used, (lost_i & ~used_i) == '0)
  `NHN_ASSERT(a_grant_reserve_held, reserved_total <= count_t'(NumTrackers))

  `NHN_ASSERT_NEVER(a_grant_taken_unheld, taken_granted_q && (reserved_q[taken_class_q] == '0))

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_reserve_check
    `NHN_ASSERT(a_grant_reserve_drop, reserve_drop[cls] <= reserved_q[cls])
  end

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_used_check
    `NHN_ASSERT_NEVER(a_grant_owed_overflow,
                      retry_sent_i[agent] && (owed_q[agent][retry_sent_class_i[agent]] == '1))
    `NHN_ASSERT_NEVER(a_grant_used_issued,
                      used_i[agent] && (issued_q[agent][used_class_i[agent]] == '0))
  end

endmodule
