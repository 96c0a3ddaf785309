`include "nhn_assert.svh"

module nhn_req_pipe
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_trk_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          init_done_o,
    input  agent_mask_t                   connected_i,
    // new requests from the ingress
    input  logic                          new_valid_i,
    input  req_t                          new_req_i,
    input  logic        [   ReqSlotW-1:0] new_slot_i,
    input  logic                          new_needs_trk_i,
    output logic                          new_ready_o,
    output logic        [    SfBanks-1:0] sf_bank_busy_o,
    // sweep passes from the control unit
    input  logic                          walk_valid_i,
    input  set_t                          walk_set_i,
    input  agent_mask_t                   walk_remove_i,
    input  agent_mask_t                   walk_absent_i,
    output logic                          walk_ready_o,
    // tracker re-entries
    input  logic                          reent_valid_i,
    input  trk_t                          reent_trk_i,
    input  pipe_kind_e                    reent_kind_i,
    input  req_t                          reent_req_i,
    output logic                          reent_ready_o,
    // tracker allocation at P0
    input  trk_mask_t                     trk_busy_i,
    input  trk_mask_t                     trk_entry_busy_i,
    input  trk_mask_t                     trk_evict_i,
    output logic                          alloc_valid_o,
    output trk_t                          alloc_trk_o,
    output req_t                          alloc_req_o,
    // live trackers for the hazard check
    input  line_t       [NumTrackers-1:0] trk_line_i,
    input  trk_mask_t                     trk_way_valid_i,
    input  way_t        [NumTrackers-1:0] trk_way_i,
    input  trk_mask_t                     trk_has_succ_i,
    input  trk_mask_t                     trk_free_i,
    input  src_t        [NumTrackers-1:0] trk_src_i,
    input  trk_mask_t                     trk_open_i,
    input  trk_mask_t                     trk_ack_wait_i,
    input  agent_mask_t                   ack_held_i,
    input  agent_mask_t                   evict_comp_sent_i,
    // data buffer taken at P4
    input  logic                          dbuf_avail_i,
    input  dbuf_t                         dbuf_next_i,
    output logic                          dbuf_alloc_o,
    // decision at P4
    output logic                          act_valid_o,
    output pipe_act_t                     act_o,
    // memory read issued at P4, and the same read as decided at P3
    output logic                          ar_valid_o,
    output trk_t                          ar_trk_o,
    output logic                          p3_ar_valid_o,
    output trk_t                          p3_ar_trk_o,
    output line_t                         p3_ar_line_o,
    // snoop issued at P4
    output logic                          snp_valid_o,
    output snp_req_t                      snp_o,
    // tracker-less Evict: completion to the agent and outcome to the ingress
    output logic                          evict_comp_valid_o,
    output rspo_req_t                     evict_comp_o,
    output logic                          evict_done_o,
    output src_t                          evict_done_src_o,
    output logic        [   ReqSlotW-1:0] evict_done_slot_o,
    output logic                          evict_bounce_o,
    // second request to a line from one agent, refused at P4
    output logic                          refuse_o,
    output src_t                          refuse_src_o,
    output addr_t                         refuse_addr_o,
    // utilisation for the throughput report
    output logic                          pass_o
);


  localparam int unsigned Stages = 4;
  localparam int unsigned WbufDepth = 2;

  // The claims reach at most Stages + 1 and two trackers come off the counts after the adder
  // trees, so four-bit trees that saturate at 15 are wide enough.
  localparam int unsigned SpareW = $clog2(Stages + 5);

  typedef logic [SpareW-1:0] spare_t;

  // pass registers, P1 to P4
  logic          [Stages:1]               stage_valid_q;
  pipe_kind_e    [Stages:1]               stage_kind_q;
  req_t          [Stages:1]               stage_req_q;
  logic          [Stages:1]               stage_has_trk_q;
  trk_t          [Stages:1]               stage_trk_q;
  logic          [Stages:1][ReqSlotW-1:0] stage_slot_q;
  set_t          [Stages:1]               stage_set;

  // P0
  set_t                                   reent_set;
  set_t                                   new_set;
  set_t          [     2:0]               probe_set;
  logic          [     2:0]               probe_busy;
  logic                                   walk_block;
  logic                                   walk_turn;
  logic                                   walk_go;
  logic          [     1:0]               walk_wait_q;
  req_t                                   walk_req;
  logic                                   reent_block;
  logic                                   new_block;
  logic                                   reent_go;
  logic                                   new_go;
  trk_mask_t                              free_trk;
  trk_mask_t                              free_low;
  trk_mask_t                              free_high;
  logic                                   free_any;
  logic                                   free_many;
  logic                                   evict_room;
  logic                                   p3_evict_pass;
  logic                                   alloc_ok;
  trk_t                                   free_low_idx;
  trk_t                                   free_high_idx;
  trk_mask_t                              p4_take_mask;
  trk_mask_t                              replay_wait_q;
  spare_t                                 spare_count;
  spare_t                                 claim_count;

  // P2 and P3
  sf_set_words_t                          p2_words;
  sf_set_words_t                          p3_words_q;
  logic                                   p3_chain;
  logic                                   p3_second;
  logic                                   p3_quiet;
  trk_t                                   p3_pred;
  way_mask_t                              p3_pinned;
  logic                                   p3_trackerless;
  logic                                   p3_take;
  act_e                                   p3_act;
  logic                                   p3_sf_write;
  logic                                   p3_walk;
  sf_set_words_t                          sweep_words;
  pipe_act_t                              p3_decision;

  act_e                                   decide_act;
  logic                                   decide_way_valid;
  way_t                                   decide_way;
  logic                                   decide_sf_write;
  sf_set_words_t                          decide_words;
  logic                                   decide_snp_valid;
  snp_op_e                                decide_snp_op;
  agent_mask_t                            decide_snp_targets;
  agent_mask_t                            decide_snp_fwd;
  logic                                   decide_mem_read;
  logic                                   decide_mem_read_if_no_fwd;
  logic                                   decide_mem_read_deferred;
  logic                                   decide_need_dbuf;
  cstate_e                                decide_grant;
  logic                                   decide_comp_now;
  logic                                   decide_wait_ack;
  logic                                   decide_evict_valid;
  line_t                                  decide_evict_line;
  sf_state_e                              decide_evict_state;
  agent_mask_t                            decide_evict_holders;

  // P4
  pipe_act_t                              p4_act_q;
  logic                                   p4_sf_write_q;
  sf_set_words_t                          p4_words_q;
  logic                                   p4_take_q;
  trk_t                                   p4_take_trk_q;
  logic                                   p4_execute;
  logic                                   p4_trackerless;
  logic                                   op_dbuf_take;
  logic                                   evict_dbuf_need;
  logic                                   evict_dbuf_take;
  logic                                   op_snp_issue;
  logic                                   evict_snp_issue;

  function automatic logic may_allocate(req_op_e op);
    return op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
  endfunction

  function automatic logic may_take(logic valid, pipe_kind_e kind, logic has_trk, req_op_e op);
    return valid && (kind != PIPE_WALK) && (!has_trk || may_allocate(op));
  endfunction

  function automatic spare_t count_spare(trk_mask_t mask);
    spare_t            node[2*NumTrackers];
    logic   [SpareW:0] sum;
    for (int unsigned leaf = 0; leaf < NumTrackers; leaf++) begin
      node[NumTrackers+leaf] = spare_t'(mask[leaf]);
    end
    for (int unsigned inner = NumTrackers - 1; inner >= 1; inner--) begin
      sum = {1'b0, node[2*inner]} + {1'b0, node[2*inner+1]};
      node[inner] = sum[SpareW] ? '1 : sum[SpareW-1:0];
    end
    return node[1];
  endfunction

  for (genvar stage = 1; stage <= Stages; stage++) begin : g_stage_set
    assign stage_set[stage] = line_set(addr_line(stage_req_q[stage].addr));
  end

  // same-set interlock against P1..P4 and the bank write buffers
  function automatic logic set_in_flight(set_t set, logic [Stages:1] valid, set_t [Stages:1] sets);
    logic hit;
    hit = 1'b0;
    for (int stage = 1; stage <= Stages; stage++) begin
      if (valid[stage] && (sets[stage] == set)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  assign reent_set = line_set(addr_line(reent_req_i.addr));
  assign new_set = line_set(addr_line(new_req_i.addr));
  assign probe_set[0] = reent_set;
  assign probe_set[1] = new_set;
  assign probe_set[2] = walk_set_i;

  assign reent_block = probe_busy[0] || set_in_flight(reent_set, stage_valid_q, stage_set);
  assign new_block = probe_busy[1] || set_in_flight(new_set, stage_valid_q, stage_set);
  assign walk_block = probe_busy[2] || set_in_flight(walk_set_i, stage_valid_q, stage_set);

  // tracker choice: P0 takes the lowest free index and P3 the highest
  assign p4_take_mask = (stage_valid_q[Stages] && p4_take_q) ? trk_mask_t'(1) << p4_take_trk_q : '0;
  assign free_trk = ~trk_busy_i & ~p4_take_mask;
  assign free_low = free_trk & (~free_trk + trk_mask_t'(1));

  always_comb begin
    free_high = '0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (free_trk[trk]) begin
        free_high = trk_mask_t'(1) << trk;
      end
    end
  end

  always_comb begin
    free_low_idx  = '0;
    free_high_idx = '0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      free_low_idx  = free_low_idx | (free_low[trk] ? trk_t'(trk) : '0);
      free_high_idx = free_high_idx | (free_high[trk] ? trk_t'(trk) : '0);
    end
  end

  // parked replays
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_wait_q <= '0;
    end else begin
      for (int trk = 0; trk < NumTrackers; trk++) begin
        if (reent_go && (reent_kind_i == PIPE_REPLAY) && (reent_trk_i == trk_t'(trk))) begin
          replay_wait_q[trk] <= 1'b0;
        end else if (act_valid_o && (p4_act_q.act == ACT_REPLAY) &&
                     (p4_act_q.trk == trk_t'(trk))) begin
          replay_wait_q[trk] <= 1'b1;
        end
      end
    end
  end

  // A new pass is held at P0 unless the free trackers, with the live eviction trackers, cover its
  // own eviction, every older pass up to P3 and one parked replay. Otherwise newer passes keep
  // taking the eviction tracker that a replay was woken for, and the replay parks again. Only one
  // replay is counted, because misses parked on a pinned set would otherwise hold every request.
  always_comb begin
    claim_count = spare_t'(replay_wait_q != '0) + spare_t'(may_allocate(new_req_i.opcode));
    for (int stage = 1; stage < Stages; stage++) begin
      if (may_take(
              stage_valid_q[stage],
              stage_kind_q[stage],
              stage_has_trk_q[stage],
              stage_req_q[stage].opcode
          )) begin
        claim_count = claim_count + spare_t'(1);
      end
    end
  end
  // The trees count the entries' own busy flags, and the trackers written at P1 and taken for
  // P4 come off after them, so the P4 take decode stays off the trees. An eviction tracker
  // taken at P4 counts as live at once, because the trackers show it only from the next cycle.
  logic   p4_take_now;
  logic   p4_take_spare;
  spare_t idle_count;
  spare_t idle_taken;
  spare_t spare_base;
  spare_t spare_taken;

  assign p4_take_now   = stage_valid_q[Stages] && p4_take_q;
  assign p4_take_spare = p4_take_now && !p4_act_q.evict_valid;
  assign idle_count    = count_spare(~trk_entry_busy_i);
  assign idle_taken    = spare_t'(alloc_valid_o) + spare_t'(p4_take_now);
  assign spare_base    = count_spare(~trk_entry_busy_i | trk_evict_i);
  assign spare_taken   = spare_t'(alloc_valid_o) + spare_t'(p4_take_spare);
  assign spare_count   = spare_base - spare_taken;
  assign free_any      = (idle_count > idle_taken);
  assign free_many     = (idle_count > (idle_taken + spare_t'(1)));

  // A chained Evict takes a tracker at P3 only outside the eviction reserve. While one sits in
  // P3, P0 allocates only if both fit, because the ingress admitted the new pass without it.
  assign evict_room = free_any && (spare_count > spare_t'(EvictReserve));
  assign p3_evict_pass = stage_valid_q[3] && (stage_kind_q[3] == PIPE_NEW) && !stage_has_trk_q[3];

  // the last free tracker stays with a P3 pass that may need it
  assign alloc_ok = free_any && (spare_count > claim_count) && (free_many || !may_take(
      stage_valid_q[3], stage_kind_q[3], stage_has_trk_q[3], stage_req_q[3].opcode
  )) && (!p3_evict_pass || (spare_count > spare_t'(EvictReserve + 1)));

  // A sweep pass takes P0 when nothing else asks for it, and otherwise after it has waited
  // three cycles, so a sweep ends under any traffic and costs traffic at most a quarter of P0.
  assign walk_turn = (walk_wait_q == '1) || !(reent_valid_i || new_valid_i);
  assign walk_ready_o = !walk_block && walk_turn;
  assign walk_go = walk_valid_i && walk_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= '0;
    end else if (walk_go || !walk_valid_i) begin
      walk_wait_q <= '0;
    end else if (walk_wait_q != '1) begin
      walk_wait_q <= walk_wait_q + 2'd1;
    end
  end

  always_comb begin
    walk_req        = '0;
    walk_req.opcode = REQ_EVICT;
    walk_req.addr   = addr_t'(walk_set_i) << LineOffW;
  end

  // P0 arbitration
  assign reent_ready_o = !reent_block && !walk_go;
  assign reent_go = reent_valid_i && reent_ready_o;
  assign new_ready_o = !new_block && !reent_go && !walk_go && (!new_needs_trk_i || alloc_ok);
  assign new_go = new_valid_i && new_ready_o;

  // The entry is written from the P1 registers, which keeps the admission compare off its
  // inputs. The trackers show the tracker as busy from P1, as if written at P0.
  assign alloc_valid_o = stage_valid_q[1] && (stage_kind_q[1] == PIPE_NEW) && stage_has_trk_q[1];
  assign alloc_trk_o = stage_trk_q[1];
  assign alloc_req_o = stage_req_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= '0;
      stage_kind_q    <= {Stages{PIPE_NEW}};
      stage_req_q     <= '0;
      stage_has_trk_q <= '0;
      stage_trk_q     <= '0;
      stage_slot_q    <= '0;
    end else begin
      stage_valid_q[1] <= walk_go || reent_go || new_go;
      if (walk_go) begin
        stage_kind_q[1]    <= PIPE_WALK;
        stage_req_q[1]     <= walk_req;
        stage_has_trk_q[1] <= 1'b0;
        stage_trk_q[1]     <= '0;
        stage_slot_q[1]    <= '0;
      end else if (reent_go) begin
        stage_kind_q[1]    <= reent_kind_i;
        stage_req_q[1]     <= reent_req_i;
        stage_has_trk_q[1] <= 1'b1;
        stage_trk_q[1]     <= reent_trk_i;
        stage_slot_q[1]    <= '0;
      end else begin
        stage_kind_q[1]    <= PIPE_NEW;
        stage_req_q[1]     <= new_req_i;
        stage_has_trk_q[1] <= new_needs_trk_i;
        stage_trk_q[1]     <= new_needs_trk_i ? free_low_idx : '0;
        stage_slot_q[1]    <= new_slot_i;
      end
      for (int stage = 2; stage <= Stages; stage++) begin
        stage_valid_q[stage]   <= stage_valid_q[stage-1];
        stage_kind_q[stage]    <= stage_kind_q[stage-1];
        stage_req_q[stage]     <= stage_req_q[stage-1];
        stage_has_trk_q[stage] <= stage_has_trk_q[stage-1];
        stage_trk_q[stage]     <= stage_trk_q[stage-1];
        stage_slot_q[stage]    <= stage_slot_q[stage-1];
      end
    end
  end

  // snoop filter array
  nhn_sf_array #(
      .NumProbes(3),
      .WbufDepth(WbufDepth)
  ) u_sf_array (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (init_done_o),
      .rd_valid_i  (stage_valid_q[1]),
      .rd_set_i    (stage_set[1]),
      .rd_words_o  (p2_words),
      .wr_valid_i  (stage_valid_q[Stages] && p4_sf_write_q),
      .wr_set_i    (stage_set[Stages]),
      .wr_words_i  (p4_words_q),
      .p3_valid_i  (stage_valid_q[3]),
      .p3_set_i    (stage_set[3]),
      .probe_set_i (probe_set),
      .probe_busy_o(probe_busy),
      .bank_busy_o (sf_bank_busy_o)
  );

  // P1 hazard compare, P3 result
  nhn_pipe_hazard u_hazard (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .p1_valid_i        (stage_valid_q[1]),
      .p1_line_i         (addr_line(stage_req_q[1].addr)),
      .p1_has_trk_i      (stage_has_trk_q[1]),
      .p1_trk_i          (stage_trk_q[1]),
      .p1_may_chain_i    (stage_kind_q[1] == PIPE_NEW),
      .p1_from_agent_i   (stage_req_q[1].src < src_t'(NumAgents)),
      .p1_src_i          (stage_req_q[1].src),
      .trk_busy_i        (trk_busy_i),
      .trk_line_i        (trk_line_i),
      .trk_way_valid_i   (trk_way_valid_i),
      .trk_way_i         (trk_way_i),
      .trk_has_succ_i    (trk_has_succ_i),
      .trk_free_i        (trk_free_i),
      .trk_src_i         (trk_src_i),
      .trk_open_i        (trk_open_i),
      .trk_ack_wait_i    (trk_ack_wait_i),
      .ack_held_i        (ack_held_i),
      .evict_comp_i      (evict_comp_valid_o),
      .evict_comp_agent_i(evict_comp_o.agent),
      .evict_comp_line_i (addr_line(p4_act_q.req.addr)),
      .evict_comp_sent_i (evict_comp_sent_i),
      .p3_chain_o        (p3_chain),
      .p3_pred_o         (p3_pred),
      .p3_pinned_o       (p3_pinned),
      .p3_second_o       (p3_second)
  );

  // a refused pass is held quiet like a chained one
  assign p3_quiet = p3_chain || p3_second;

  // P2 macro output register
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[2]) begin
      p3_words_q <= p2_words;
    end
  end

  // P3 decision
  nhn_sf_decide u_decide (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .valid_i             (stage_valid_q[3]),
      .req_i               (stage_req_q[3]),
      .kind_i              (stage_kind_q[3]),
      .words_i             (p3_words_q),
      .connected_i         (connected_i),
      .chain_i             (p3_quiet),
      .pinned_i            (p3_pinned),
      .evict_trk_ok_i      (free_any),
      .act_o               (decide_act),
      .way_valid_o         (decide_way_valid),
      .way_o               (decide_way),
      .sf_write_o          (decide_sf_write),
      .words_o             (decide_words),
      .snp_valid_o         (decide_snp_valid),
      .snp_op_o            (decide_snp_op),
      .snp_targets_o       (decide_snp_targets),
      .snp_fwd_o           (decide_snp_fwd),
      .mem_read_o          (decide_mem_read),
      .mem_read_if_no_fwd_o(decide_mem_read_if_no_fwd),
      .mem_read_deferred_o (decide_mem_read_deferred),
      .need_dbuf_o         (decide_need_dbuf),
      .grant_o             (decide_grant),
      .comp_now_o          (decide_comp_now),
      .wait_ack_o          (decide_wait_ack),
      .evict_valid_o       (decide_evict_valid),
      .evict_line_o        (decide_evict_line),
      .evict_state_o       (decide_evict_state),
      .evict_holders_o     (decide_evict_holders)
  );

  // a tracker-less Evict that must chain takes a tracker here or bounces
  assign p3_trackerless = !stage_has_trk_q[3];

  always_comb begin
    p3_act = decide_act;
    if (p3_second) begin
      p3_act = ACT_REFUSE;
    end else if (p3_chain) begin
      p3_act = (p3_trackerless && !evict_room) ? ACT_BOUNCE : ACT_CHAIN;
    end
  end

  assign p3_take = stage_valid_q[3] && free_any && !p3_second &&
      (p3_chain ? (p3_trackerless && evict_room) : (decide_evict_valid && (decide_act == ACT_EXECUTE)));
  assign p3_sf_write = !p3_quiet && decide_sf_write;

  // sweep pass: the set is written back with the batch removed
  assign p3_walk = (stage_kind_q[3] == PIPE_WALK);

  nhn_sf_sweep u_sweep (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (stage_valid_q[3] && p3_walk),
      .words_i (p3_words_q),
      .remove_i(walk_remove_i),
      .absent_i(walk_absent_i),
      .words_o (sweep_words)
  );

  always_comb begin
    p3_decision         = '0;
    p3_decision.kind    = stage_kind_q[3];
    p3_decision.act     = p3_act;
    p3_decision.has_trk = stage_has_trk_q[3] || (p3_chain && p3_take);
    p3_decision.trk     = stage_has_trk_q[3] ? stage_trk_q[3] : free_high_idx;
    p3_decision.req     = stage_req_q[3];
    p3_decision.pred    = p3_pred;
    if (!p3_quiet) begin
      p3_decision.way                = decide_way;
      p3_decision.way_valid          = decide_way_valid;
      p3_decision.snp_valid          = decide_snp_valid;
      p3_decision.snp_op             = decide_snp_op;
      p3_decision.snp_targets        = decide_snp_targets;
      p3_decision.snp_fwd            = decide_snp_fwd;
      p3_decision.mem_read           = decide_mem_read;
      p3_decision.mem_read_if_no_fwd = decide_mem_read_if_no_fwd;
      p3_decision.mem_read_deferred  = decide_mem_read_deferred;
      p3_decision.need_dbuf          = decide_need_dbuf;
      p3_decision.grant              = decide_grant;
      p3_decision.comp_now           = decide_comp_now;
      p3_decision.wait_ack           = decide_wait_ack;
      p3_decision.evict_valid        = decide_evict_valid && (decide_act == ACT_EXECUTE);
      p3_decision.evict_trk          = free_high_idx;
      p3_decision.evict_line         = decide_evict_line;
      p3_decision.evict_state        = decide_evict_state;
      p3_decision.evict_holders      = decide_evict_holders;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_act_q      <= '0;
      p4_sf_write_q <= 1'b0;
      p4_take_q     <= 1'b0;
      p4_take_trk_q <= '0;
    end else begin
      p4_act_q      <= p3_decision;
      p4_sf_write_q <= stage_valid_q[3] && (p3_walk || p3_sf_write);
      p4_take_q     <= p3_take;
      p4_take_trk_q <= free_high_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[3]) begin
      p4_words_q <= p3_walk ? sweep_words : decide_words;
    end
  end

  // P4 data buffer: the pass itself first, then the victim
  assign p4_execute = stage_valid_q[Stages] && (p4_act_q.act == ACT_EXECUTE);
  assign p4_trackerless = stage_valid_q[Stages] && !stage_has_trk_q[Stages] &&
      (stage_kind_q[Stages] != PIPE_WALK);

  assign op_dbuf_take = p4_execute && p4_act_q.need_dbuf && dbuf_avail_i;
  assign evict_dbuf_need = p4_execute && p4_act_q.evict_valid &&
      (p4_act_q.evict_state inside {SF_U, SF_O});
  assign evict_dbuf_take = evict_dbuf_need && !(p4_act_q.need_dbuf) && dbuf_avail_i;
  assign dbuf_alloc_o = op_dbuf_take || evict_dbuf_take;

  // P4 decision to the trackers
  assign act_valid_o = stage_valid_q[Stages] && p4_act_q.has_trk;

  always_comb begin
    act_o                  = p4_act_q;
    act_o.dbuf_valid       = op_dbuf_take;
    act_o.dbuf             = op_dbuf_take ? dbuf_next_i : '0;
    act_o.evict_dbuf_valid = evict_dbuf_take;
    act_o.evict_dbuf       = evict_dbuf_take ? dbuf_next_i : '0;
  end

  // P4 memory read
  assign ar_valid_o = p4_execute && p4_act_q.has_trk && p4_act_q.mem_read;
  assign ar_trk_o = p4_act_q.trk;

  // the memory port loads its AR register from P3, so AR leaves in the P4 cycle
  assign p3_ar_valid_o = stage_valid_q[3] && (p3_act == ACT_EXECUTE) && stage_has_trk_q[3] &&
      !p3_quiet && decide_mem_read;
  assign p3_ar_trk_o = stage_trk_q[3];
  assign p3_ar_line_o = addr_line(stage_req_q[3].addr);

  // P4 snoop: the pass's own, else the victim's once it needs no buffer
  assign op_snp_issue = p4_execute && p4_act_q.snp_valid && (!p4_act_q.need_dbuf || op_dbuf_take);
  assign evict_snp_issue = p4_execute && p4_act_q.evict_valid && !p4_act_q.snp_valid &&
      (!evict_dbuf_need || evict_dbuf_take);
  assign snp_valid_o = op_snp_issue || evict_snp_issue;

  always_comb begin
    snp_o = '0;
    if (evict_snp_issue) begin
      snp_o.trk     = p4_act_q.evict_trk;
      snp_o.op      = SNP_CLEAN_INVALID;
      snp_o.line    = p4_act_q.evict_line;
      snp_o.targets = p4_act_q.evict_holders & connected_i;
    end else begin
      snp_o.trk        = p4_act_q.trk;
      snp_o.op         = p4_act_q.snp_op;
      snp_o.line       = addr_line(p4_act_q.req.addr);
      snp_o.targets    = p4_act_q.snp_targets;
      snp_o.fwd        = p4_act_q.snp_fwd;
      snp_o.fwd_agent  = agent_t'(p4_act_q.req.src);
      snp_o.fwd_txn_id = p4_act_q.req.txn_id;
    end
  end

  // P4 tracker-less Evict
  assign evict_comp_valid_o = p4_trackerless && (p4_act_q.act inside {ACT_COMPLETE, ACT_REFUSE});

  always_comb begin
    evict_comp_o             = '0;
    evict_comp_o.agent       = agent_t'(p4_act_q.req.src);
    evict_comp_o.flit.opcode = RSPO_COMP;
    evict_comp_o.flit.txn_id = p4_act_q.req.txn_id;
    evict_comp_o.flit.grant  = CS_I;
    evict_comp_o.flit.qos    = p4_act_q.req.qos;
    evict_comp_o.flit.err    = (p4_act_q.act == ACT_REFUSE);
  end

  assign evict_done_o = p4_trackerless;
  assign evict_done_src_o = p4_act_q.req.src;
  assign evict_done_slot_o = stage_slot_q[Stages];
  assign evict_bounce_o = p4_trackerless && (p4_act_q.act == ACT_BOUNCE);

  assign refuse_o = stage_valid_q[Stages] && (p4_act_q.act == ACT_REFUSE);
  assign refuse_src_o = p4_act_q.req.src;
  assign refuse_addr_o = p4_act_q.req.addr;

  assign pass_o = stage_valid_q[Stages];

  // checks
  `NHN_ASSERT_NEVER(a_pipe_two_entries, (reent_go && new_go) || (walk_go && (reent_go || new_go)))
  `NHN_ASSERT_NEVER(a_pipe_alloc_busy, new_go && new_needs_trk_i && trk_busy_i[free_low_idx])
  `NHN_ASSERT_NEVER(a_pipe_alloc_taken, new_go && new_needs_trk_i && p4_take_mask[free_low_idx])
  `NHN_ASSERT_NEVER(a_pipe_take_busy, p3_take && trk_busy_i[free_high_idx])
  `NHN_ASSERT_NEVER(a_pipe_take_alloc, p3_take && alloc_valid_o && (alloc_trk_o == free_high_idx))
  `NHN_ASSERT_NEVER(a_pipe_take_pick,
                    p3_take && new_go && new_needs_trk_i && (free_low_idx == free_high_idx))
  `NHN_ASSERT_NEVER(a_pipe_act_idle, act_valid_o && !stage_valid_q[Stages])
  `NHN_ASSERT_NEVER(a_pipe_write_idle, p4_sf_write_q && !stage_valid_q[Stages])
  `NHN_ASSERT_NEVER(a_pipe_enter_blocked, (reent_go && reent_block) || (new_go && new_block))
  `NHN_ASSERT_NEVER(a_pipe_enter_in_init, (walk_go || reent_go || new_go) && !init_done_o)
  `NHN_ASSERT_NEVER(
      a_pipe_walk_acts,
      stage_valid_q[3] && p3_walk && (p3_take || p3_chain || decide_snp_valid || decide_mem_read))
  `NHN_ASSERT_NEVER(a_pipe_trackerless_op,
                    new_go && !new_needs_trk_i && (new_req_i.opcode != REQ_EVICT))
  `NHN_ASSERT_NEVER(a_pipe_trackerless_act,
                    stage_valid_q[3] && p3_trackerless && !p3_quiet && (decide_act != ACT_COMPLETE))
  `NHN_ASSERT_NEVER(
      a_pipe_evict_without_trk,
      stage_valid_q[3] && !p3_quiet && decide_evict_valid && (decide_act == ACT_EXECUTE) && !free_any)
  `NHN_ASSERT_NEVER(a_pipe_replay_untracked,
                    reent_go && (reent_kind_i == PIPE_REPLAY) && !replay_wait_q[reent_trk_i])
  `NHN_ASSERT_NEVER(a_pipe_reent_kind,
                    reent_valid_i && !(reent_kind_i inside {PIPE_WAKE, PIPE_REPLAY}))

`ifndef SYNTHESIS
  // the counts against the tracker masks they stand for, simulation only
  int counted_spare;

  assign counted_spare = $countones(free_trk | trk_evict_i
      | (p4_act_q.evict_valid ? p4_take_mask : '0));

  `NHN_ASSERT(a_pipe_free_any, free_any == (free_trk != '0))
  `NHN_ASSERT(a_pipe_free_many, free_many == ($countones(free_trk) >= 2))
  `NHN_ASSERT(a_pipe_spare_count, (counted_spare >= (1 << SpareW) - 3) ?
              (int'(spare_count) >= (1 << SpareW) - 3) : (int'(spare_count) == counted_spare))
`endif

  // a forwarding snoop at P4 leaves the read to its tracker, which waits for CompAck
  `NHN_INVARIANT(i_p4_fwd, !p4_execute || (p4_act_q.snp_fwd == '0) ||
                 (p4_act_q.has_trk && p4_act_q.snp_valid && p4_act_q.mem_read_if_no_fwd &&
                  !p4_act_q.mem_read && p4_act_q.wait_ack && !p4_act_q.need_dbuf &&
                  ((p4_act_q.snp_fwd & ~p4_act_q.snp_targets) == '0)))

  for (genvar older = 2; older <= Stages; older++) begin : g_interlock
    for (genvar younger = 1; younger < older; younger++) begin : g_pair
      `NHN_INVARIANT(a_pipe_same_set,
                     !(stage_valid_q[older] && stage_valid_q[younger] &&
                       (stage_set[older] == stage_set[younger])))
    end
  end

endmodule
