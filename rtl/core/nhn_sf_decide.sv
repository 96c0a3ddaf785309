`include "nhn_assert.svh"

module nhn_sf_decide
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // the pass in P3
    input  logic          valid_i,
    input  req_t          req_i,
    input  pipe_kind_e    kind_i,
    input  sf_set_words_t words_i,
    input  agent_mask_t   connected_i,
    input  logic          chain_i,
    input  way_mask_t     pinned_i,
    input  logic          evict_trk_ok_i,
    // outcome
    output act_e          act_o,
    output logic          way_valid_o,
    output way_t          way_o,
    output logic          sf_write_o,
    output sf_set_words_t words_o,
    output logic          snp_valid_o,
    output snp_op_e       snp_op_o,
    output agent_mask_t   snp_targets_o,
    output agent_mask_t   snp_fwd_o,
    output logic          mem_read_o,
    output logic          mem_read_if_no_fwd_o,
    output logic          mem_read_deferred_o,
    output logic          need_dbuf_o,
    output cstate_e       grant_o,
    output logic          comp_now_o,
    output logic          wait_ack_o,
    output logic          evict_valid_o,
    output line_t         evict_line_o,
    output sf_state_e     evict_state_o,
    output agent_mask_t   evict_holders_o
);

  localparam int unsigned Levels = $clog2(SfWays);
  localparam int unsigned PairW = 2 * PtrW;

  typedef logic [SharerW-1:0] sharers_t;
  typedef logic [PairW-1:0] pairs_t;

  function automatic agent_mask_t pair_holders(pairs_t pairs);
    agent_mask_t expanded;
    expanded = '0;
    for (int unsigned pair = 0; pair < PairCount; pair++) begin
      expanded[2*pair]   = pairs[pair];
      expanded[2*pair+1] = pairs[pair];
    end
    return expanded;
  endfunction

  function automatic pairs_t agent_pair(agent_t agent);
    return pairs_t'(1) << (32'(agent) >> 1);
  endfunction

  // request
  line_t       line;
  tag_t        tag;
  set_t        set;
  logic        from_agent;
  agent_t      requester;
  agent_mask_t requester_mask;
  logic        active;

  assign line           = req_i.addr[AddrW-1:LineOffW];
  assign tag            = line[SetIdxBits+:TagW];
  assign set            = set_t'(line) & SetMask[SetW-1:0];
  assign from_agent     = (req_i.src < src_t'(NumAgents));
  assign requester      = agent_t'(req_i.src);
  assign requester_mask = from_agent ? agent_onehot(requester) : '0;
  assign active         = valid_i && (kind_i != PIPE_WALK);

  logic unused_fields;

  assign unused_fields = ^{req_i.addr[LineOffW-1:0], req_i.txn_id, req_i.qos, req_i.granted};

  // per-way decode
  sf_set_entries_t entries;
  way_mask_t       way_used;
  way_mask_t       way_hit;
  way_mask_t       way_pointer;
  plru_t           plru_q;

  for (genvar way = 0; way < SfWays; way++) begin : g_way
    assign entries[way]  = words_i[way][EntryW-1:0];
    assign way_used[way] = (entries[way].state != SF_I);
    assign way_hit[way]  = way_used[way] && (entries[way].tag == tag);
  end

  for (genvar node = 0; node < PlruNodes; node++) begin : g_plru_read
    assign plru_q[node] = words_i[node][SfPlruBit];
  end

  // entry of the line
  logic        hit;
  sf_entry_t   current;
  sf_state_e   state;
  agent_mask_t holders;
  agent_mask_t others;
  agent_mask_t reachable;
  logic        owner_known;
  agent_t      owner;
  agent_mask_t owner_mask;
  logic        owner_is_requester;
  logic        listed_exact;

  always_comb begin
    current = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      current = current | (way_hit[way] ? entries[way] : '0);
    end
  end

  assign hit                = (way_hit != '0);
  assign state              = current.state;
  assign others             = holders & ~requester_mask;
  assign reachable          = others & connected_i;
  assign owner_mask         = agent_onehot(owner);
  assign owner_is_requester = from_agent && (owner == requester);

  // victim choice
  way_mask_t free_ways;
  way_mask_t first_free;
  way_mask_t eligible;
  way_mask_t preferred;
  way_mask_t choose;
  way_mask_t victim;
  plru_t     has_left;
  plru_t     has_right;
  plru_t     go_right;

  assign free_ways  = ~way_used;
  assign first_free = free_ways & ~(free_ways - way_mask_t'(1));
  assign eligible   = ~pinned_i;
  assign preferred  = eligible & way_pointer;
  assign choose     = (preferred != '0) ? preferred : eligible;

  // a node steers toward its least recently used side unless that side has nothing to choose
  for (genvar node = 0; node < PlruNodes; node++) begin : g_plru_node
    localparam int unsigned Level = $clog2(node + 2) - 1;
    localparam int unsigned Span = SfWays >> Level;
    localparam int unsigned Base = (node + 1 - (1 << Level)) * Span;
    localparam int unsigned Half = Span / 2;

    assign has_left[node]  = (choose[Base+:Half] != '0);
    assign has_right[node] = (choose[Base+Half+:Half] != '0);
    assign go_right[node]  = plru_q[node] ? has_right[node] : !has_left[node];
  end

  // a way is the victim when every node on its path steers toward it
  for (genvar way = 0; way < SfWays; way++) begin : g_victim
    logic [Levels-1:0] on_path;

    for (genvar level = 0; level < Levels; level++) begin : g_level
      localparam int unsigned Node = (1 << level) - 1 + (way >> (Levels - level));
      localparam bit Right = ((way >> (Levels - 1 - level)) % 2) == 1;

      assign on_path[level] = (go_right[Node] == Right);
    end

    assign victim[way] = choose[way] && (on_path == '1);
  end

  sf_entry_t victim_entry;

  always_comb begin
    victim_entry = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      victim_entry = victim_entry | (victim[way] ? entries[way] : '0);
    end
  end

  // sharer field
  agent_mask_t all_holders;
  agent_mask_t victim_holders;
  logic        owner_named;
  logic        listed;
  sharers_t    sole_sharers;
  sharers_t    added_sharers;
  sf_state_e   removed_state;
  sharers_t    removed_sharers;

  assign holders      = hit ? all_holders : '0;
  assign owner_known  = hit && owner_named;
  assign listed_exact = hit && from_agent && listed;

  if (SfPairVector) begin : g_pointer
    sharer_ptr_t [SfWays-1:0] way_ptrs;
    sharer_ptr_t              ptrs;
    sharer_ptr_t              victim_ptrs;
    sharer_ptr_t              sole;
    sharer_ptr_t              added;
    sharer_ptr_t              kept;

    for (genvar way = 0; way < SfWays; way++) begin : g_way
      assign way_ptrs[way]    = entries[way].sharers;
      assign way_pointer[way] = !way_ptrs[way].vector;
    end

    assign ptrs = current.sharers;
    assign victim_ptrs = victim_entry.sharers;

    assign all_holders = ptrs.vector ? pair_holders(
        {ptrs.ptr1, ptrs.ptr0}
    ) : (agent_onehot(
        ptrs.ptr0
    ) | agent_onehot(
        ptrs.ptr1
    ));
    assign victim_holders = (victim_entry.state == SF_I) ? '0 : (victim_ptrs.vector ? pair_holders(
        {victim_ptrs.ptr1, victim_ptrs.ptr0}
    ) : (agent_onehot(
        victim_ptrs.ptr0
    ) | agent_onehot(
        victim_ptrs.ptr1
    )));
    assign owner = ptrs.ptr0;
    assign owner_named = !ptrs.vector && (state inside {SF_U, SF_O});
    assign listed = !ptrs.vector && ((ptrs.ptr0 == requester) || (ptrs.ptr1 == requester));

    assign sole.vector = 1'b0;
    assign sole.ptr1 = requester;
    assign sole.ptr0 = requester;
    assign sole_sharers = sole;

    // a third holder switches to the pair vector, and ptr0 stays the owner otherwise
    always_comb begin
      added = ptrs;
      if (ptrs.vector) begin
        {added.ptr1, added.ptr0} = {ptrs.ptr1, ptrs.ptr0} | agent_pair(requester);
      end else if (!listed && (ptrs.ptr0 == ptrs.ptr1)) begin
        added.ptr1 = requester;
      end else if (!listed) begin
        added.vector = 1'b1;
        {added.ptr1, added.ptr0} = agent_pair(ptrs.ptr0) | agent_pair(ptrs.ptr1) |
            agent_pair(requester);
      end
    end

    assign added_sharers = added;

    // a pair vector keeps its bits because the partner may still hold the line
    always_comb begin
      kept = ptrs;
      removed_state = state;
      if (!ptrs.vector && (ptrs.ptr0 == requester) && (ptrs.ptr1 == requester)) begin
        removed_state = SF_I;
      end else if (!ptrs.vector && (ptrs.ptr0 == requester)) begin
        // the owner slot empties, so the holder left behind is clean
        kept.ptr0 = ptrs.ptr1;
        removed_state = SF_S;
      end else if (!ptrs.vector && (ptrs.ptr1 == requester)) begin
        kept.ptr1 = ptrs.ptr0;
      end
    end

    assign removed_sharers = kept;
  end else begin : g_exact
    assign way_pointer     = '1;
    assign all_holders     = current.sharers;
    assign victim_holders  = victim_entry.sharers;
    assign owner           = '0;
    assign owner_named     = 1'b0;
    assign listed          = current.sharers[requester];
    assign sole_sharers    = agent_onehot(requester);
    assign added_sharers   = current.sharers | agent_onehot(requester);
    assign removed_sharers = current.sharers & ~agent_onehot(requester);
    assign removed_state   = (removed_sharers == '0) ? SF_I : state;
  end

  // allocation
  logic      alloc_op;
  logic      need_alloc;
  logic      need_victim;
  logic      alloc_ok;
  way_mask_t touched;

  assign alloc_op = from_agent && (req_i.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
                                                        REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE});
  assign need_alloc = alloc_op && !hit;
  assign need_victim = need_alloc && (free_ways == '0);
  assign alloc_ok = !need_victim || ((eligible != '0) && evict_trk_ok_i);
  assign touched = hit ? way_hit : (need_alloc ? (need_victim ? victim : first_free) : '0);

  // decision per request type
  act_e        act;
  logic        snp_valid;
  snp_op_e     snp_op;
  agent_mask_t snp_targets;
  agent_mask_t snp_fwd;
  logic        mem_read;
  logic        mem_read_if_no_fwd;
  logic        mem_read_deferred;
  logic        need_dbuf;
  cstate_e     grant;
  logic        comp_now;
  logic        wait_ack;
  sf_state_e   next_state;
  sharers_t    next_sharers;
  logic        dirty_possible;
  assign dirty_possible = (state inside {SF_U, SF_O});

  always_comb begin
    act                = ACT_EXECUTE;
    snp_op             = SNP_SHARED;
    snp_targets        = '0;
    snp_fwd            = '0;
    mem_read           = 1'b0;
    mem_read_if_no_fwd = 1'b0;
    mem_read_deferred  = 1'b0;
    need_dbuf          = 1'b0;
    grant              = CS_I;
    comp_now           = 1'b0;
    wait_ack           = 1'b0;
    next_state         = current.state;
    next_sharers       = current.sharers;

    unique case (req_i.opcode)
      REQ_READ_SHARED: begin
        wait_ack = 1'b1;
        if (!hit || (dirty_possible && (others == '0))) begin
          // nobody else listed: a clean copy of the requester's own was dropped
          next_state   = SF_U;
          next_sharers = sole_sharers;
          mem_read     = 1'b1;
          grant        = CS_E;
        end else if (state == SF_S) begin
          next_sharers = added_sharers;
          mem_read     = 1'b1;
          grant        = CS_S;
        end else begin
          next_state   = SF_O;
          next_sharers = added_sharers;
          grant        = CS_S;
          if (owner_known) begin
            snp_targets = owner_is_requester ? '0 : (owner_mask & connected_i);
          end else begin
            snp_targets = reachable;
          end
          snp_fwd            = snp_targets;
          mem_read           = (snp_targets == '0);
          mem_read_if_no_fwd = (snp_targets != '0);
        end
      end

      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: begin
        wait_ack     = 1'b1;
        next_state   = SF_U;
        next_sharers = sole_sharers;
        snp_targets  = reachable;
        if (req_i.opcode == REQ_MAKE_UNIQUE) begin
          snp_op   = SNP_MAKE_INVALID;
          grant    = CS_M;
          comp_now = (snp_targets == '0);
        end else if ((req_i.opcode == REQ_CLEAN_UNIQUE) && listed_exact) begin
          snp_op   = SNP_MAKE_INVALID;
          grant    = CS_E;
          comp_now = (snp_targets == '0);
        end else begin
          snp_op = SNP_UNIQUE;
          grant  = CS_E;
          if (dirty_possible) begin
            snp_fwd = (owner_known && !owner_is_requester) ? (owner_mask & connected_i) : reachable;
          end
          // memory data grants E, so it is read only once every SnpUnique has left the home
          mem_read           = (snp_targets == '0);
          mem_read_deferred  = (snp_targets != '0) && (snp_fwd == '0);
          mem_read_if_no_fwd = (snp_fwd != '0);
        end
      end

      REQ_WRITE_BACK_FULL: begin
        need_dbuf = 1'b1;
        if (hit) begin
          next_state   = removed_state;
          next_sharers = removed_sharers;
        end
      end

      REQ_WRITE_CLEAN_FULL: begin
        need_dbuf = 1'b1;
        if (owner_known && owner_is_requester && (state == SF_O)) begin
          next_state = SF_S;
        end
      end

      REQ_EVICT: begin
        act      = ACT_COMPLETE;
        comp_now = 1'b1;
        if (hit) begin
          next_state   = removed_state;
          next_sharers = removed_sharers;
        end
      end

      REQ_CLEAN_SHARED: begin
        snp_op      = SNP_CLEAN_SHARED;
        snp_targets = reachable;
        need_dbuf   = dirty_possible && (snp_targets != '0);
        comp_now    = (snp_targets == '0);
        if ((state == SF_O) || ((state == SF_U) && (others != '0))) begin
          next_state = SF_S;
        end
      end

      REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_IO_WRITE_FULL: begin
        snp_op       = (req_i.opcode == REQ_CLEAN_INVALID) ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
        snp_targets  = reachable;
        need_dbuf    = (req_i.opcode == REQ_CLEAN_INVALID) && dirty_possible && (snp_targets != '0);
        comp_now     = (snp_targets == '0) && (req_i.opcode != REQ_IO_WRITE_FULL);
        next_state   = SF_I;
        next_sharers = '0;
      end

      REQ_ATOMIC_ADD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE, REQ_ATOMIC_SMAX, REQ_ATOMIC_SMIN,
      REQ_ATOMIC_UMAX, REQ_ATOMIC_UMIN, REQ_IO_WRITE_PARTIAL: begin
        // the line is merged in a buffer, so memory is read by the tracker once it holds one
        // and only if no dirty data came home
        snp_op             = SNP_UNIQUE;
        snp_targets        = reachable;
        need_dbuf          = 1'b1;
        mem_read_if_no_fwd = 1'b1;
        next_state         = SF_I;
        next_sharers       = '0;
      end

      REQ_IO_READ: begin
        snp_op = SNP_ONCE;
        if (dirty_possible) begin
          snp_targets = owner_known ? (owner_mask & connected_i) : reachable;
        end
        mem_read           = (snp_targets == '0);
        mem_read_if_no_fwd = (snp_targets != '0);
      end

      default: begin
        comp_now = 1'b1;
      end
    endcase
  end

  assign snp_valid = (snp_targets != '0);

  // new set contents
  sf_entry_t     written;
  plru_t         plru_d;
  sf_set_words_t words;

  assign written.tag     = tag;
  assign written.state   = next_state;
  assign written.sharers = (next_state == SF_I) ? '0 : next_sharers;

  for (genvar node = 0; node < PlruNodes; node++) begin : g_plru_touch
    localparam int unsigned Level = $clog2(node + 2) - 1;
    localparam int unsigned Span = SfWays >> Level;
    localparam int unsigned Base = (node + 1 - (1 << Level)) * Span;
    localparam int unsigned Half = Span / 2;

    logic touch_left;
    logic touch_right;

    assign touch_left   = (touched[Base+:Half] != '0);
    assign touch_right  = (touched[Base+Half+:Half] != '0);
    assign plru_d[node] = touch_left ? 1'b1 : (touch_right ? 1'b0 : plru_q[node]);
  end

  // the last way carries no tree node, so its spare bit is kept as read
  way_mask_t node_bits;

  assign node_bits = {words_i[SfWays-1][SfPlruBit], plru_d};

  for (genvar way = 0; way < SfWays; way++) begin : g_word
    always_comb begin
      words[way] = words_i[way];
      words[way][SfPlruBit] = node_bits[way];
      if (touched[way]) begin
        words[way][EntryW-1:0] = written;
      end
    end
  end

  // outcome, held quiet for a chained or replayed pass
  logic proceed;
  logic way_valid;
  way_t way;

  assign proceed   = active && !chain_i && alloc_ok;
  assign way_valid = (touched != '0);

  always_comb begin
    way = '0;
    for (int unsigned index = 0; index < SfWays; index++) begin
      if (touched[index]) begin
        way = way | way_t'(index);
      end
    end
  end

  always_comb begin
    if (chain_i) begin
      act_o = ACT_CHAIN;
    end else if (!alloc_ok) begin
      act_o = ACT_REPLAY;
    end else begin
      act_o = act;
    end
  end

  assign way_valid_o          = proceed && way_valid;
  assign way_o                = way;
  // every hit or allocation writes the set, because its tree nodes nearly always move and an
  // equality check over the set would sit at the end of the longest path
  assign sf_write_o           = proceed && way_valid;
  assign words_o              = words;
  assign snp_valid_o          = proceed && snp_valid;
  assign snp_op_o             = snp_op;
  assign snp_targets_o        = proceed ? snp_targets : '0;
  assign snp_fwd_o            = proceed ? snp_fwd : '0;
  assign mem_read_o           = proceed && mem_read;
  assign mem_read_if_no_fwd_o = proceed && mem_read_if_no_fwd;
  assign mem_read_deferred_o  = proceed && mem_read_deferred;
  assign need_dbuf_o          = proceed && need_dbuf;
  assign grant_o              = grant;
  assign comp_now_o           = proceed && comp_now;
  assign wait_ack_o           = proceed && wait_ack;
  assign evict_valid_o        = proceed && need_victim;
  assign evict_line_o         = make_line(victim_entry.tag, set);
  assign evict_state_o        = victim_entry.state;
  assign evict_holders_o      = victim_holders & connected_i;

  // checks
  `NHN_ASSERT_ONEHOT0(a_decide_hit_onehot, valid_i ? way_hit : '0)
  `NHN_ASSERT_ONEHOT0(a_decide_victim_onehot, valid_i ? victim : '0)
  `NHN_ASSERT(a_decide_victim_unpinned, !evict_valid_o || ((victim & pinned_i) == '0))
  `NHN_ASSERT(a_decide_victim_found, !evict_valid_o || (victim != '0))
  `NHN_ASSERT(a_decide_victim_used, !evict_valid_o || (victim_entry.state != SF_I))
  `NHN_ASSERT(a_decide_targets_clean, (snp_targets_o & ~(connected_i & ~requester_mask)) == '0)
  `NHN_ASSERT(a_decide_fwd_subset, (snp_fwd_o & ~snp_targets_o) == '0)
  `NHN_ASSERT(a_decide_quiet_chain,
              !(valid_i && chain_i) || (!sf_write_o && !snp_valid_o && !mem_read_o))
  `NHN_ASSERT_ONEHOT0(a_decide_one_read, {mem_read_o, mem_read_if_no_fwd_o, mem_read_deferred_o})
  `NHN_ASSERT(a_decide_exclusive_read_snooped,
              !(mem_read_o && snp_valid_o && (grant_o inside {CS_E, CS_M})))
  `NHN_ASSERT_KNOWN(a_decide_act_known, valid_i ? act_o : ACT_EXECUTE)

endmodule
