`include "nhn_assert.svh"

module nhn_ingress_grant
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
#(
    localparam int unsigned CountW = TrkW + 4
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // classes with a request in the slots that needs a tracker, or with a granted one
    input  logic        [NumClasses-1:0]                 slot_demand_i,
    input  logic        [NumClasses-1:0]                 granted_wait_i,
    // offer register toward P0
    input  logic                                         offer_take_i,
    input  logic                                         offer_granted_i,
    input  class_t                                       offer_class_i,
    input  logic                                         offer_fire_i,
    // RetryAcks chosen, and sent on RSP_OUT, each owing a grant
    input  logic                                         retry_push_i,
    input  agent_t                                       retry_push_agent_i,
    input  class_t                                       retry_push_class_i,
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
    output logic        [NumClasses-1:0]                 granted_hold_o,
    output logic        [NumClasses-1:0]                 turn_hold_o,
    output logic        [NumClasses-1:0]                 owed_class_o,
    output logic        [ NumAgents-1:0][NumClasses-1:0] issued_o,
    output agent_mask_t                                  grant_busy_o,
    // tracker accounting
    input  logic        [        TrkW:0]                 trk_free_count_i,
    input  logic        [NumClasses-1:0][        TrkW:0] trk_class_count_i,
    input  logic        [        TrkW:0]                 trk_evict_count_i,
    input  logic        [        TrkW:0]                 trk_drain_count_i,
    input  logic                                         trk_late_take_i,
    input  logic        [NumClasses-1:0][        TrkW:0] class_reserve_i
);

  localparam int unsigned GrantW = TxnW + 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [GrantW-1:0] grant_count_t;

  // grants owed to each agent and class, and grants sent but not yet used
  grant_count_t [ NumAgents-1:0][NumClasses-1:0] owed_q;
  logic         [ NumAgents-1:0][NumClasses-1:0] owed_any_q;
  grant_count_t [ NumAgents-1:0][NumClasses-1:0] issued_q;
  count_t       [NumClasses-1:0]                 reserved_q;
  agent_t                                        grant_agent;

  always_comb begin
    owed_class_o = io_wait_i;
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      grant_busy_o[agent] = 1'b0;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        issued_o[agent][cls] = (issued_q[agent][cls] != '0);
        if (owed_any_q[agent][cls]) begin
          owed_class_o[cls]   = 1'b1;
          grant_busy_o[agent] = 1'b1;
        end
        if (issued_q[agent][cls] != '0) begin
          grant_busy_o[agent] = 1'b1;
        end
      end
    end
  end

  // Admission runs over two cycles so that no adder chain meets the offer choice. The tracker
  // counts arrive as registers from nhn_trackers, the margins of the rule are formed from them
  // and registered per class, and the offer and grant choices correct the margins by the events
  // of the last cycle and the offer now in the register.
  typedef logic signed [CountW:0] margin_t;

  logic   taken_q;
  logic   taken_granted_q;
  class_t taken_class_q;
  logic   grant_fire_q;

  // A granted offer that enters P0 drops its reservation a cycle later, so that P0 ready does
  // not reach the reservation counters. Until then the margins count it as taken, not held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q         <= 1'b0;
      taken_granted_q <= 1'b0;
      taken_class_q   <= '0;
      grant_fire_q    <= 1'b0;
    end else begin
      taken_q         <= offer_fire_i && offer_take_i;
      taken_granted_q <= offer_fire_i && offer_take_i && (offer_granted_i || io_late_i);
      taken_class_q   <= offer_class_i;
      grant_fire_q    <= grant_fire_o;
    end
  end

  // A refused request leaves its slot when its RetryAck is chosen, and its grant is owed only
  // once the RetryAck is sent on RSP_OUT. The RetryAcks in between are counted per agent and
  // class. Their class keeps its demand, so that no other class is given the trackers of its
  // shortfall, and their agent keeps its turn in the grant round robin of the class. Each is
  // taken from the registered choice in the cycle after it is chosen, the cycle in which its
  // slot is first empty, to keep the retry arbiter off the counters and the margins.
  localparam int unsigned PendingW = $clog2(ReqCredits + 2) + 1;

  typedef logic [PendingW-1:0] pending_t;

  pending_t [ NumAgents-1:0][NumClasses-1:0] retry_wait_q;
  logic     [ NumAgents-1:0][NumClasses-1:0] retry_wait;
  logic     [NumClasses-1:0]                 retry_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_wait_q <= '0;
    end else begin
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        for (int unsigned cls = 0; cls < NumClasses; cls++) begin
          retry_wait_q[agent][cls] <= retry_wait_q[agent][cls]
              + pending_t'(retry_push_i && (retry_push_agent_i == agent_t'(agent))
                           && (retry_push_class_i == class_t'(cls)))
              - pending_t'(retry_sent_i[agent] && (retry_sent_class_i[agent] == class_t'(cls)));
        end
      end
    end
  end

  always_comb begin
    retry_pending = '0;
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        retry_wait[agent][cls] = (retry_wait_q[agent][cls] != '0) || (retry_push_i
            && (retry_push_agent_i == agent_t'(agent)) && (retry_push_class_i == class_t'(cls)));
        retry_pending[cls] = retry_pending[cls] | retry_wait[agent][cls];
      end
    end
  end

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_retry_wait
    `NHN_ASSERT_NEVER(a_grant_retry_sent_unchosen,
                      retry_sent_i[agent] && (retry_wait_q[agent][retry_sent_class_i[agent]] == '0))
    `NHN_ASSERT_NEVER(a_grant_retry_wait_overflow,
                      retry_push_i && (retry_push_agent_i == agent_t'(agent))
                      && (retry_wait_q[agent][retry_push_class_i] == '1))
  end

  // margins of the rule
  logic    [NumClasses-1:0] demand;
  count_t                   free_count;
  count_t                   drain_count;
  count_t                   evict_live;
  margin_t [NumClasses-1:0] short_base;
  margin_t [NumClasses-1:0] short_left;
  count_t  [NumClasses-1:0] shortfall;
  count_t  [NumClasses-1:0] others_short;
  count_t                   reserved_sum;
  count_t                   reserved_total;
  margin_t                  free_margin;
  margin_t [NumClasses-1:0] base_offer;
  margin_t [NumClasses-1:0] base_offer_q;
  margin_t                  base_granted_q;
  logic    [           2:0] unbacked_over;
  logic    [           2:0] unbacked_over_q;
  logic    [NumClasses-1:0] others_short_q;

  assign demand = owed_class_o | slot_demand_i | retry_pending;
  assign free_count = count_t'(trk_free_count_i);
  assign drain_count = count_t'(trk_drain_count_i);
  assign evict_live  = (trk_evict_count_i >= (TrkW + 1)'(EvictReserve)) ?
      count_t'(EvictReserve) : count_t'(trk_evict_count_i);

  // a grant holds a tracker from its issue until its request takes one
  always_comb begin
    reserved_sum = '0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      reserved_sum = reserved_sum + reserved_q[cls];
    end
  end

  assign reserved_total = reserved_sum - count_t'(taken_granted_q);

  // Room for a grant. The flag is a register, to keep the sum off the grant choice, so it lags a
  // cycle, and a grant may be issued in each cycle. Stopping at two below the tracker count keeps
  // the grants held within the trackers.
  logic held_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_room_q <= 1'b1;
    end else begin
      held_room_q <= (reserved_total <= count_t'(NumTrackers - 2));
    end
  end

  // A class holds its trackers and its agents' grants. The tracker that P0 took in the last cycle
  // is not in the class counts yet. A grant held by the I/O port does not count, because an I/O
  // request waits in the home and would otherwise end its class's shortfall while the freed
  // trackers go to other classes. Every term but the class count is a register, so the
  // reservation less the registered terms is formed first and the count is taken off last.
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      short_base[cls] = margin_t'(class_reserve_i[cls]) - margin_t'(reserved_q[cls])
          + margin_t'(io_held_i[cls])
          - margin_t'(taken_q && !taken_granted_q && (taken_class_q == class_t'(cls)));
      short_left[cls] = short_base[cls] - margin_t'(trk_class_count_i[cls]);
      shortfall[cls] = '0;
      if (demand[cls] && (short_left[cls] > 0)) begin
        shortfall[cls] = count_t'(short_left[cls]);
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

  // Short classes in turn. The short flags are registered with the margins, and the turn is
  // formed from them in the next cycle and registered again, so that it meets the decision
  // only as a select between two registered margins. The spare trackers are the margin of
  // class 0 less its own shortfall, taken from registers, which keeps another sum of the
  // shortfalls off the margin cycle. A short class takes part only while it can use a tracker
  // at once, so that a class whose agent holds back its RetryAck or CreditGrant does not keep
  // the turn, nor does a class owed only grants while there is no room for a grant.
  logic   [NumClasses-1:0] short_class;
  logic   [NumClasses-1:0] short_ready;
  logic   [NumClasses-1:0] short_q;
  logic   [NumClasses-1:0] short_ready_q;
  count_t                  first_short_q;
  logic                    spare_none;
  logic   [NumClasses-1:0] owed_ready;
  logic   [NumClasses-1:0] turn_part;
  logic                    turn_on;
  class_t                  turn_class;
  class_t                  turn_ptr_q;
  logic   [NumClasses-1:0] turn_short;
  logic   [NumClasses-1:0] turn_short_q;
  logic   [NumClasses-1:0] turn_block;
  logic   [NumClasses-1:0] turn_block_q;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      short_class[cls] = demand[cls] && (short_left[cls] > 0);
      short_ready[cls] = short_class[cls] && (slot_demand_i[cls] || owed_ready[cls]);
    end
  end

  assign spare_none = (base_offer_q[0] <= margin_t'(first_short_q));
  assign turn_part  = short_ready_q | granted_wait_i;

  // first class taking part at or after the turn
  always_comb begin
    turn_class = turn_ptr_q;
    for (int unsigned step = NumClasses; step > 0; step--) begin
      if (turn_part[turn_ptr_q+class_t'(step-1)]) begin
        turn_class = turn_ptr_q + class_t'(step - 1);
      end
    end
    turn_on = 1'b0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned other = cls + 1; other < NumClasses; other++) begin
        turn_on = turn_on | (short_q[cls] && short_q[other]);
      end
    end
    turn_on = turn_on && spare_none && (turn_part != '0);
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      turn_short[cls] = turn_on && (turn_class == class_t'(cls)) && short_ready_q[cls];
      turn_block[cls] = turn_on && (turn_class != class_t'(cls));
    end
  end

  // The turn stays with a short class until it is no longer short, and with a class that takes
  // part for a granted request until one of its granted requests takes a tracker. It moves on
  // while no class has it too, so that the class served last does not hold it again first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_ptr_q   <= '0;
      turn_short_q <= '0;
      turn_block_q <= '0;
    end else begin
      turn_short_q <= turn_short;
      turn_block_q <= turn_block;
      if (turn_part != '0) begin
        if (!short_ready_q[turn_class] && taken_granted_q && (taken_class_q == turn_class)) begin
          turn_ptr_q <= turn_class + class_t'(1);
        end else begin
          turn_ptr_q <= turn_class;
        end
      end
    end
  end

  // The margins are carry-save sums with one carry chain after them. The eviction need is
  // written as the live evictions up to the reserve less the reserve, the registered terms are
  // negated beforehand, and the zero clamp of the held grants that draining trackers do not
  // cover is a select between two sums. The tracker that P0 took in the last cycle is not in the
  // free count yet and is taken off here.
  function automatic margin_t [1:0] compress(margin_t first, margin_t second, margin_t third);
    margin_t [1:0] pair;
    pair[0] = first ^ second ^ third;
    pair[1] = ((first & second) | (first & third) | (second & third)) << 1;
    return pair;
  endfunction

  function automatic margin_t add_three(margin_t first, margin_t second, margin_t third);
    margin_t [1:0] pair;
    pair = compress(first, second, third);
    return pair[0] + pair[1];
  endfunction

  function automatic margin_t add_four(margin_t first, margin_t second, margin_t third,
                                       margin_t fourth);
    margin_t [1:0] pair;
    pair = compress(first, second, third);
    return add_three(pair[0], pair[1], fourth);
  endfunction

  logic                     drain_covers;
  margin_t                  free_debit;
  margin_t [NumClasses-1:0] offer_debit;

  assign drain_covers = (drain_count >= reserved_total);
  assign free_debit   = -(margin_t'(EvictReserve) + margin_t'(taken_q));
  assign free_margin  = add_three(margin_t'(free_count), margin_t'(evict_live), free_debit);

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      offer_debit[cls] = free_debit - margin_t'(others_short[cls]);
      base_offer[cls] = drain_covers ? add_three(
        margin_t'(free_count), margin_t'(evict_live), offer_debit[cls]
      ) : add_four(
        margin_t'(free_count),
        margin_t'(drain_count),
        margin_t'(evict_live),
        offer_debit[cls] - margin_t'(reserved_total)
      );
    end
  end

  // held grants less draining trackers at or above 1, 0 and -1
  assign unbacked_over[0] = reserved_total > drain_count;
  assign unbacked_over[1] = reserved_total >= drain_count;
  assign unbacked_over[2] = (reserved_total + count_t'(1)) >= drain_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_offer_q    <= '0;
      base_granted_q  <= '0;
      unbacked_over_q <= '0;
      others_short_q  <= '0;
      short_q         <= '0;
      short_ready_q   <= '0;
      first_short_q   <= '0;
    end else begin
      base_offer_q    <= base_offer;
      base_granted_q  <= free_margin;
      unbacked_over_q <= unbacked_over;
      short_q         <= short_class;
      short_ready_q   <= short_ready;
      first_short_q   <= shortfall[0];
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

  // Decision. The tracker taken by P0 and the grant sent in the last cycle, a tracker taken at P4
  // in the last cycle, and the offer now in the register are taken off the registered margins,
  // while a tracker freed since is seen a cycle late. A granted offer takes a free tracker, never
  // a draining one, so its grant leaves the backing. Each need is given without and with a grant
  // sent in this cycle.
  //
  // A new request needs a free tracker beyond the margin. A grant needs the margin to stay at
  // zero or above once it is held, so a grant that a draining tracker backs leaves the free
  // trackers to the shortfall of the other classes, and one that no draining tracker backs
  // needs a free tracker as a new request does.
  logic                                                     offer_take_granted;
  margin_t [           1:0][           1:0]                 need_offer;
  logic    [           1:0][           1:0][NumClasses-1:0] offer_fits;
  logic    [           1:0][NumClasses-1:0]                 grant_fits;
  logic    [           1:0][NumClasses-1:0]                 offer_ok;
  logic    [NumClasses-1:0]                                 grant_ok;

  assign offer_take_granted = offer_take_i && offer_granted_i;

  // needs without and with a tracker taken by the offer in the register
  always_comb begin
    for (int unsigned take = 0; take < 2; take++) begin
      for (int unsigned extra = 0; extra < 2; extra++) begin
        need_offer[take][extra] = margin_t'(taken_q) + margin_t'(take) + margin_t'(trk_late_take_i)
            + unbacked_growth(3'(grant_fire_q) + 3'(extra) - 3'((take != 0) && offer_granted_i),
                              unbacked_over_q);
      end
    end
  end

  // The needs run from -1 to 5 trackers, so each margin is compared with every level of need
  // from registers, and a need only picks one comparison. The offer in the register picks
  // between the needs with and without its tracker last.
  localparam int unsigned NeedLevels = 8;
  localparam int NeedFloor = -2;

  typedef logic [NeedLevels-1:0] above_t;
  typedef logic [$clog2(NeedLevels)-1:0] level_t;

  function automatic above_t levels_above(margin_t margin);
    above_t above;
    for (int level = 0; level < NeedLevels; level++) begin
      above[level] = margin > margin_t'(NeedFloor + level);
    end
    return above;
  endfunction

  // a need as one line per level, so that each need bit loads only its own decode
  function automatic above_t need_level(margin_t need);
    return above_t'(1) << level_t'(need - margin_t'(NeedFloor));
  endfunction

  above_t [1:0][1:0] need_hot;

  always_comb begin
    for (int unsigned take = 0; take < 2; take++) begin
      for (int unsigned extra = 0; extra < 2; extra++) begin
        need_hot[take][extra] = need_level(need_offer[take][extra]);
      end
    end
  end

  // The short class whose turn it is meets the eviction reserve alone, so it takes the margin
  // of a granted request. Both margins are registers, and the select stays off the need side.
  margin_t [NumClasses-1:0] base_class;
  above_t  [NumClasses-1:0] class_above;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      base_class[cls]  = turn_short_q[cls] ? base_granted_q : base_offer_q[cls];
      class_above[cls] = levels_above(base_class[cls]);
      for (int unsigned take = 0; take < 2; take++) begin
        for (int unsigned extra = 0; extra < 2; extra++) begin
          offer_fits[take][extra][cls] = (class_above[cls] & need_hot[take][extra]) != '0;
        end
        grant_fits[take][cls] = (class_above[cls] & (need_hot[take][1] >> 1)) != '0;
      end
      for (int unsigned extra = 0; extra < 2; extra++) begin
        offer_ok[extra][cls] = offer_take_i ? offer_fits[1][extra][cls] : offer_fits[0][extra][cls];
      end
      grant_ok[cls] = offer_take_i ? grant_fits[1][cls] : grant_fits[0][cls];
    end
  end

  // That margin counts no held grant, so while a granted offer in the register lowers the held
  // grants the need is one short for it, and its class waits for that cycle. Granted requests
  // of the other classes wait while a class has the turn.
  assign turn_hold_o    = turn_short_q & {NumClasses{offer_take_granted && !grant_fire_q
      && unbacked_over_q[0]}};
  assign granted_hold_o = turn_block_q;

  assign class_ok_o = offer_ok[0];
  assign class_ok_after_grant_o = offer_ok[1];
  assign others_short_o = others_short_q;

  // a granted request needs only a free tracker outside the eviction reserve
  above_t        granted_above;
  margin_t       granted_need;
  logic    [1:0] granted_fits;

  assign granted_above = levels_above(base_granted_q);
  assign granted_need = margin_t'(taken_q) + margin_t'(trk_late_take_i);
  assign granted_fits[0] = (granted_above & need_level(granted_need)) != '0;
  assign granted_fits[1] = (granted_above & (need_level(granted_need) << 1)) != '0;
  assign granted_ok_o = offer_take_i ? granted_fits[1] : granted_fits[0];

  // An agent whose RSP_OUT traffic does not move (no room for a CreditGrant, or a RetryAck
  // chosen and not sent) is not sinking it, so after StallLimit cycles it gives up its turn
  // until its traffic moves again. The queues of an agent that sinks drain well within that
  // time.
  localparam int unsigned StallLimit = 32;
  localparam int unsigned StallW = $clog2(StallLimit + 1);

  logic        [NumAgents-1:0][StallW-1:0] stall_q;
  agent_mask_t                             stalled;
  agent_mask_t                             retry_held;
  agent_mask_t                             rsp_moving;

  always_comb begin
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      retry_held[agent] = 1'b0;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        retry_held[agent] = retry_held[agent] | (retry_wait_q[agent][cls] != '0);
      end
      rsp_moving[agent] = grant_rsp_room_i[agent] && (retry_sent_i[agent] || !retry_held[agent]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else begin
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        if (rsp_moving[agent]) begin
          stall_q[agent] <= '0;
        end else if (stall_q[agent] != StallW'(StallLimit)) begin
          stall_q[agent] <= stall_q[agent] + StallW'(1);
        end
      end
    end
  end

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_stalled
    assign stalled[agent] = (stall_q[agent] == StallW'(StallLimit));
  end

  // Round robin over agents inside a class. An agent takes its turn from the cycle after its
  // RetryAck is pushed, which is no later than the RetryAck is sent, so the retry choice stays
  // off the grant arbiters. While the agent whose turn it is has no grant owed yet or no room
  // in its CreditGrant queue, the class waits rather than passing the turn on. Otherwise the
  // agents behind it could take more than N - 1 grants while it is owed one.
  //
  // The I/O port is never retried, so without a share of the grants it would starve under
  // saturation. A waiting I/O request takes the next grant of its class unless the last one
  // went to the I/O port and an agent is owed one, and the grant stays inside the ingress.
  agent_mask_t [NumClasses-1:0] grant_req;
  agent_mask_t [NumClasses-1:0] grant_owed;
  agent_mask_t [NumClasses-1:0] grant_gnt;
  agent_t      [NumClasses-1:0] grant_idx;
  logic        [NumClasses-1:0] grant_gnt_valid;
  logic        [NumClasses-1:0] agent_ready;
  logic        [NumClasses-1:0] io_first;
  logic        [NumClasses-1:0] io_last_q;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        grant_owed[cls][agent] = owed_any_q[agent][cls];
        grant_req[cls][agent]  = (grant_owed[cls][agent] || (retry_wait_q[agent][cls] != '0))
            && !stalled[agent];
      end
      agent_ready[cls] = held_room_q
          && ((grant_gnt[cls] & grant_owed[cls] & grant_rsp_room_i) != '0);
      owed_ready[cls] = held_room_q && ((grant_owed[cls] & ~stalled) != '0);
      io_first[cls] = held_room_q && io_wait_i[cls] && (!io_last_q[cls] || (grant_owed[cls] == '0));
      grant_has_o[cls] = (agent_ready[cls] || io_first[cls]) && grant_ok[cls];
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
  logic         [NumAgents-1:0][NumClasses-1:0] owed_add;
  logic         [NumAgents-1:0][NumClasses-1:0] owed_sub;
  logic         [NumAgents-1:0][NumClasses-1:0] issued_sub;
  grant_count_t [NumAgents-1:0][NumClasses-1:0] owed_base;
  grant_count_t [NumAgents-1:0][NumClasses-1:0] issued_base;

  // The grant sent is taken from the one-hot grant of its class rather than from the agent
  // index, because the class choice arrives late. The counts are formed from the other terms
  // first, and the grant only selects the count less or more one.
  always_comb begin
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        owed_add[agent][cls] = retry_sent_i[agent] && (retry_sent_class_i[agent] == class_t'(cls));
        owed_sub[agent][cls] = grant_fire_o && (grant_class_i == class_t'(cls)) && !io_first[cls]
            && grant_gnt[cls][agent];
        issued_sub[agent][cls] = used_i[agent] && (used_class_i[agent] == class_t'(cls));
        owed_base[agent][cls] = owed_q[agent][cls] + grant_count_t'(owed_add[agent][cls]);
        issued_base[agent][cls] = issued_q[agent][cls] - grant_count_t'(issued_sub[agent][cls]);
      end
    end
  end

  // The flag of a nonzero owed count is a register of its own, so that the grant round robin
  // does not wait for a zero test of the count. A grant is sent only to an agent that is owed
  // one, so the count of an agent sent a grant is 1 or more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q     <= '0;
      owed_any_q <= '0;
      issued_q   <= '0;
    end else begin
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        for (int unsigned cls = 0; cls < NumClasses; cls++) begin
          owed_q[agent][cls] <= owed_sub[agent][cls] ? owed_base[agent][cls] - grant_count_t'(1)
              : owed_base[agent][cls];
          owed_any_q[agent][cls] <= owed_add[agent][cls] || (owed_q[agent][cls] > grant_count_t'(1))
              || (owed_any_q[agent][cls] && !owed_sub[agent][cls]);
          issued_q[agent][cls] <= owed_sub[agent][cls] ? issued_base[agent][cls] + grant_count_t'(1)
              : issued_base[agent][cls];
        end
      end
    end
  end

  `NHN_ASSERT_NEVER(a_grant_sent_agent, grant_rsp_valid_o && !grant_gnt[grant_class_i][grant_agent])

  // A granted flit refused for its content gives its grant back a cycle late, which keeps the
  // decode of the REQ flits off the reservation counts. The grant is held for that cycle.
  agent_mask_t                 lost_q;
  class_t      [NumAgents-1:0] lost_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q       <= '0;
      lost_class_q <= '0;
    end else begin
      lost_q       <= lost_i;
      lost_class_q <= used_class_i;
    end
  end

  // Trackers held for grants. The grant of this cycle and a granted Evict that completed arrive
  // late, so the count is formed from the other terms first and then moved by one either way.
  count_t [NumClasses-1:0] reserve_drop;
  count_t [NumClasses-1:0] reserve_base;
  logic   [NumClasses-1:0] reserve_up;
  logic   [NumClasses-1:0] reserve_down;

  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      reserve_drop[cls] = count_t'(taken_granted_q && (taken_class_q == class_t'(cls)));
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        if (lost_q[agent] && (lost_class_q[agent] == class_t'(cls))) begin
          reserve_drop[cls] = reserve_drop[cls] + count_t'(1);
        end
      end
      reserve_base[cls] = reserved_q[cls] - reserve_drop[cls];
      reserve_up[cls]   = grant_fire_o && (grant_class_i == class_t'(cls));
      reserve_down[cls] = evict_drop_i && (evict_class_i == class_t'(cls));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (reserve_up[cls] && !reserve_down[cls]) begin
          reserved_q[cls] <= reserve_base[cls] + count_t'(1);
        end else if (reserve_down[cls] && !reserve_up[cls]) begin
          reserved_q[cls] <= reserve_base[cls] - count_t'(1);
        end else begin
          reserved_q[cls] <= reserve_base[cls];
        end
      end
    end
  end

  logic unused_arb;

  assign unused_arb = ^grant_gnt_valid;

  // checks
  `NHN_ASSERT_NEVER(a_grant_no_room, grant_rsp_valid_o && !grant_rsp_room_i[grant_rsp_o.agent])
  `NHN_ASSERT_NEVER(a_grant_class_idle, grant_fire_o && !grant_has_o[grant_class_i])
  `NHN_ASSERT(a_grant_lost_used, (lost_i & ~used_i) == '0)
  `NHN_ASSERT(a_grant_reserve_held, reserved_total <= count_t'(NumTrackers))
  `NHN_ASSERT(a_grant_held_step, !$past(rst_ni) || (reserved_total <= ($past(reserved_total)
              + count_t'(1))))
  `NHN_ASSERT_NEVER(a_grant_without_room, grant_fire_o && !held_room_q)

  `NHN_ASSERT_NEVER(a_grant_taken_unheld, taken_granted_q && (reserved_q[taken_class_q] == '0))

`ifndef SYNTHESIS
  margin_t spare_sum;
  margin_t spare_sum_q;

  always_comb begin
    spare_sum = margin_t'(free_count) + margin_t'(evict_live) + free_debit;
    if (!drain_covers) begin
      spare_sum = spare_sum + margin_t'(drain_count) - margin_t'(reserved_total);
    end
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      spare_sum = spare_sum - margin_t'(shortfall[cls]);
    end
  end

  always_ff @(posedge clk_i) begin
    spare_sum_q <= spare_sum;
  end

  `NHN_ASSERT(a_grant_spare, !$past(rst_ni) || (spare_none == (spare_sum_q <= 0)))
`endif

  // every need within the levels compared
  for (genvar take = 0; take < 2; take++) begin : g_need_check
    for (genvar extra = 0; extra < 2; extra++) begin : g_extra
      `NHN_ASSERT(a_grant_need_levels,
                  (need_offer[take][extra] > margin_t'(NeedFloor))
                  && (need_offer[take][extra] < margin_t'(NeedFloor + NeedLevels)))
    end
  end

  // the turn
  `NHN_ASSERT_ONEHOT0(a_grant_turn_one, turn_short_q)
  `NHN_ASSERT(a_grant_turn_short, (turn_short & ~short_ready_q) == '0)
  `NHN_ASSERT(a_grant_turn_held, (turn_short_q & turn_block_q) == '0)
  `NHN_ASSERT(a_grant_turn_two, (turn_block_q == '0) || !$onehot0($past(short_q)))

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_reserve_check
    `NHN_ASSERT(a_grant_reserve_drop,
                (reserve_drop[cls] + count_t'(reserve_down[cls])) <= reserved_q[cls])
  end

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_used_check
    `NHN_ASSERT_NEVER(a_grant_owed_overflow,
                      retry_sent_i[agent] && (owed_q[agent][retry_sent_class_i[agent]] == '1))
    `NHN_ASSERT_NEVER(a_grant_used_issued,
                      used_i[agent] && (issued_q[agent][used_class_i[agent]] == '0))
    for (genvar cls = 0; cls < NumClasses; cls++) begin : g_owed_check
      `NHN_ASSERT(a_grant_owed_flag, owed_any_q[agent][cls] == (owed_q[agent][cls] != '0))
    end
  end

endmodule
