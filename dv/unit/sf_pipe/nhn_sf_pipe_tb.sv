`timescale 1ns / 1ps

module nhn_sf_pipe_tb;
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_sf_model_pkg::*;

  localparam int unsigned InitCycles = 2048;
  localparam int unsigned PipeDepth = 4;
  localparam int unsigned SetSpacing = 5;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned StallLimit = 4000;

  // pass entering P0, as seen at the ports
  typedef struct {
    longint     cycle;
    pipe_kind_e kind;
    req_t       req;
    bit         has_trk;
    trk_t       trk;
    bit         needs_trk;
    int         slot;
  } pass_t;

  typedef struct {
    req_t req;
    int   slot;
    bit   needs_trk;
  } offer_t;

  typedef struct {
    trk_t       trk;
    pipe_kind_e kind;
    req_t       req;
  } reent_t;

  typedef struct {
    bit     busy;
    bit     releasing;
    bit     evict;
    bit     executed;
    req_t   req;
    line_t  line;
    bit     way_valid;
    way_t   way;
    bit     has_succ;
    int     succ;
    bit     replay_wait;
    longint free_at;
    int     slot;
  } trk_rec_t;

  logic                          clk;
  logic                          rst_n;

  // stimulus driven on the falling edge
  logic                          new_valid;
  req_t                          new_req;
  logic        [   ReqSlotW-1:0] new_slot;
  logic                          new_needs_trk;
  logic                          reent_valid;
  trk_t                          reent_trk;
  pipe_kind_e                    reent_kind;
  req_t                          reent_req;
  agent_mask_t                   connected;
  logic                          walk_valid;
  set_t                          walk_set;
  agent_mask_t                   walk_remove;
  agent_mask_t                   walk_absent;
  trk_mask_t                     trk_busy;
  trk_mask_t                     trk_entry_busy;
  trk_mask_t                     trk_evict;
  line_t       [NumTrackers-1:0] trk_line;
  trk_mask_t                     trk_way_valid;
  way_t        [NumTrackers-1:0] trk_way;
  trk_mask_t                     trk_has_succ;
  trk_mask_t                     trk_free;
  logic                          dbuf_avail;
  dbuf_t                         dbuf_next;

  logic                          init_done;
  logic                          new_ready;
  logic        [    SfBanks-1:0] sf_bank_busy;
  logic                          walk_ready;
  logic                          reent_ready;
  logic                          alloc_valid;
  trk_t                          alloc_trk;
  req_t                          alloc_req;
  logic                          dbuf_alloc;
  logic                          act_valid;
  pipe_act_t                     act;
  logic                          ar_valid;
  trk_t                          ar_trk;
  logic                          snp_valid;
  snp_req_t                      snp;
  logic                          evict_comp_valid;
  rspo_req_t                     evict_comp;
  logic                          evict_done;
  src_t                          evict_done_src;
  logic        [   ReqSlotW-1:0] evict_done_slot;
  logic                          evict_bounce;
  logic                          pass;
  logic                          refuse;
  agent_mask_t                   evict_comp_sent;
  src_t                          refuse_src;
  addr_t                         refuse_addr;

  nhn_req_pipe u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_o       (init_done),
      .connected_i       (connected),
      .walk_valid_i      (walk_valid),
      .walk_set_i        (walk_set),
      .walk_remove_i     (walk_remove),
      .walk_absent_i     (walk_absent),
      .walk_ready_o      (walk_ready),
      .new_valid_i       (new_valid),
      .new_req_i         (new_req),
      .new_slot_i        (new_slot),
      .new_needs_trk_i   (new_needs_trk),
      .new_ready_o       (new_ready),
      .sf_bank_busy_o    (sf_bank_busy),
      .reent_valid_i     (reent_valid),
      .reent_trk_i       (reent_trk),
      .reent_kind_i      (reent_kind),
      .reent_req_i       (reent_req),
      .reent_ready_o     (reent_ready),
      .trk_busy_i        (trk_busy),
      .trk_entry_busy_i  (trk_entry_busy),
      .trk_evict_i       (trk_evict),
      .alloc_valid_o     (alloc_valid),
      .alloc_trk_o       (alloc_trk),
      .alloc_req_o       (alloc_req),
      .trk_line_i        (trk_line),
      .trk_way_valid_i   (trk_way_valid),
      .trk_way_i         (trk_way),
      .trk_has_succ_i    (trk_has_succ),
      .trk_free_i        (trk_free),
      // the modelled trackers hold no agent's request open, so no pass is refused here
      .trk_src_i         ('0),
      .trk_open_i        ('0),
      .trk_ack_wait_i    ('0),
      .ack_held_i        ('0),
      .evict_comp_sent_i (evict_comp_sent),
      .dbuf_avail_i      (dbuf_avail),
      .dbuf_next_i       (dbuf_next),
      .dbuf_alloc_o      (dbuf_alloc),
      .act_valid_o       (act_valid),
      .act_o             (act),
      .ar_valid_o        (ar_valid),
      .ar_trk_o          (ar_trk),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .evict_comp_valid_o(evict_comp_valid),
      .evict_comp_o      (evict_comp),
      .evict_done_o      (evict_done),
      .evict_done_src_o  (evict_done_src),
      .evict_done_slot_o (evict_done_slot),
      .evict_bounce_o    (evict_bounce),
      .refuse_o          (refuse),
      .refuse_src_o      (refuse_src),
      .refuse_addr_o     (refuse_addr),
      .pass_o            (pass)
  );

  // every Evict Comp leaves RSP_OUT in the cycle after it is pushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_comp_sent <= '0;
    end else begin
      evict_comp_sent <= evict_comp_valid ? agent_onehot(evict_comp.agent) : '0;
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // testbench state
  string        test_name;
  int unsigned  seed;
  int           errors;
  int           checked_passes;
  longint       cycle;
  longint       reset_cycle;
  longint       init_done_cycle;
  bit           in_reset;
  bit           hold_trackers;
  bit           alloc_due;
  int           alloc_due_trk;
  req_t         alloc_due_req;
  int           free_delay_min;
  int           free_delay_max;
  int           trk_margin;

  // loop bounds are variables to keep Verilator from unrolling the table scans
  int           num_trk = NumTrackers;
  int           num_ways = SfWays;
  trk_rec_t     trk_tab               [NumTrackers];
  longint       p3_claim_cycle        [NumTrackers];
  trk_mask_t    busy_history          [          8];
  pass_t        inflight              [          $];
  offer_t       offers                [          $];
  reent_t       reents                [          $];
  int           forced_free           [          $];
  longint       forced_free_at        [          $];
  longint       last_p0               [      set_t];
  longint       last_progress;
  int           stream_p0_count;
  longint       stream_first_p0;
  longint       stream_last_p0;
  int           reent_wins;
  bit           trace;

  model_entry_t sf_model              [      set_t] [SfWays];
  int           last_alloc_way        [      set_t];
  bit           hit_since_alloc       [      set_t];
  bit           outstanding           [string];
  dbuf_t        dbuf_counter;
  txn_t         txn_counter;

  // coverage of the cases the bench must reach
  int           cov_chain;
  int           cov_wake;
  int           cov_replay;
  int           cov_victim;
  int           cov_victim_pinned;
  int           cov_freed_in_flight;
  int           cov_bounce;
  int           cov_complete;
  int           cov_pair;
  int           cov_same_set_b2b;
  int           cov_bank_busy;
  int           cov_swept;
  int           cov_pair_cleared;
  int           cov_pair_kept;

  // disconnect sweep driven through the pipeline
  bit           sweep_on;
  int           sweep_next;
  longint       walk_p0_cycle         [          $];
  set_t         walk_p0_set           [          $];
  agent_mask_t  traffic_agents;

  function automatic void error(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "TEST %s FAILED: too many errors", test_name);
    end
  endfunction

  function automatic string out_key(src_t src, line_t line);
    return $sformatf("%0d:%h", src, line);
  endfunction

  function automatic model_entry_t model_get(set_t set, int way);
    if (!sf_model.exists(set)) begin
      for (int index = 0; index < num_ways; index++) begin
        sf_model[set][index] = empty_entry();
      end
      last_alloc_way[set]  = -1;
      hit_since_alloc[set] = 1'b0;
    end
    return sf_model[set][way];
  endfunction

  function automatic bit model_lookup(line_t line, output int way, output model_entry_t entry);
    set_t set;
    set   = line_set(line);
    way   = -1;
    entry = empty_entry();
    for (int index = 0; index < num_ways; index++) begin
      model_entry_t candidate;
      candidate = model_get(set, index);
      if (candidate.state != SF_I && candidate.tag == line_tag(line)) begin
        way   = index;
        entry = candidate;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic agent_mask_t all_agents();
    return '1;
  endfunction

  function automatic int free_trackers();
    int count;
    count = 0;
    for (int index = 0; index < num_trk; index++) begin
      if (!trk_tab[index].busy) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int lowest_free();
    for (int index = 0; index < num_trk; index++) begin
      if (!trk_tab[index].busy) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int highest_free(trk_mask_t busy);
    for (int index = num_trk - 1; index >= 0; index--) begin
      if (!busy[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  // trackers the pipeline itself took at P3 reach trk_busy_i two cycles later
  function automatic trk_mask_t busy_at_p3();
    trk_mask_t busy;
    busy = busy_history[(cycle-1)%8];
    for (int index = 0; index < num_trk; index++) begin
      if (p3_claim_cycle[index] >= cycle - 1) begin
        busy[index] = 1'b1;
      end
    end
    return busy;
  endfunction

  function automatic bit set_in_flight(set_t set, int first, int last);
    foreach (inflight[index]) begin
      longint age;
      age = cycle - inflight[index].cycle;
      if (line_set(addr_line(inflight[index].req.addr)) == set && age >= first && age <= last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic req_t make_req(int agent, req_op_e op, line_t line, int qos = 0);
    req_t req;
    req.opcode = op;
    req.addr = {line, LineOffW'(0)};
    req.src = src_t'(agent);
    req.txn_id = txn_counter;
    req.qos = class_t'(qos);
    req.granted = 1'b0;
    txn_counter++;
    return req;
  endfunction

  // the ingress side of the bench
  function automatic void offer(int agent, req_op_e op, line_t line, int qos = 0);
    offer_t item;
    item.req = make_req(agent, op, line, qos);
    item.slot = $urandom_range(ReqCredits - 1);
    item.needs_trk = (op != REQ_EVICT);
    outstanding[out_key(item.req.src, line)] = 1'b1;
    offers.push_back(item);
  endfunction

  function automatic void tb_clear();
    alloc_due = 1'b0;
    for (int index = 0; index < num_trk; index++) begin
      p3_claim_cycle[index] = -10;
      trk_tab[index] = '{default: '0};
      trk_tab[index].succ = -1;
    end
    inflight.delete();
    offers.delete();
    reents.delete();
    forced_free.delete();
    forced_free_at.delete();
    last_p0.delete();
    sf_model.delete();
    last_alloc_way.delete();
    hit_since_alloc.delete();
    outstanding.delete();
    dbuf_counter = '0;
  endfunction

  // tracker release, the wake of a successor and the replay of waiters
  function automatic void release_tracker(int index);
    trk_rec_t rec;
    set_t set;
    rec = trk_tab[index];
    if (!rec.busy || rec.releasing) begin
      return;
    end
    set = line_set(rec.line);
    trk_free[index] = 1'b1;
    if (trace) begin
      $display("%0d free %0d line %h succ %0d/%0d", cycle, index, rec.line, rec.has_succ, rec.succ);
    end
    if (rec.has_succ) begin
      reent_t wake;
      wake.trk = trk_t'(rec.succ);
      wake.kind = PIPE_WAKE;
      wake.req = trk_tab[rec.succ].req;
      trk_tab[rec.succ].way_valid = rec.way_valid;
      trk_tab[rec.succ].way = rec.way;
      reents.push_back(wake);
      cov_wake++;
    end
    for (int waiter = 0; waiter < num_trk; waiter++) begin
      if (trk_tab[waiter].busy && trk_tab[waiter].replay_wait && (rec.evict || line_set(
              trk_tab[waiter].line
          ) == set)) begin
        reent_t replay;
        replay.trk = trk_t'(waiter);
        replay.kind = PIPE_REPLAY;
        replay.req = trk_tab[waiter].req;
        trk_tab[waiter].replay_wait = 1'b0;
        reents.push_back(replay);
      end
    end
    if (!rec.evict) begin
      outstanding.delete(out_key(rec.req.src, rec.line));
    end
    trk_tab[index].releasing = 1'b1;
    trk_tab[index].executed = 1'b0;
    trk_tab[index].has_succ = 1'b0;
    trk_tab[index].replay_wait = 1'b0;
  endfunction

  // a released tracker reads busy in its free cycle and is gone from the next one
  function automatic void retire_released();
    for (int index = 0; index < num_trk; index++) begin
      if (trk_tab[index].releasing) begin
        trk_tab[index] = '{default: '0};
        trk_tab[index].succ = -1;
      end
    end
  endfunction

  function automatic void free_soon(int index);
    forced_free.push_back(index);
    forced_free_at.push_back(cycle);
  endfunction

  function automatic void drive_trackers();
    for (int index = 0; index < num_trk; index++) begin
      trk_busy[index] = trk_tab[index].busy;
      // the tracker written at P1 is not busy in its entry yet
      trk_entry_busy[index] = trk_tab[index].busy && !(alloc_due && (alloc_due_trk == index));
      trk_evict[index] = trk_tab[index].busy && trk_tab[index].evict;
      trk_line[index] = trk_tab[index].line;
      trk_way_valid[index] = trk_tab[index].busy && trk_tab[index].way_valid;
      trk_way[index] = trk_tab[index].way;
      trk_has_succ[index] = trk_tab[index].busy && trk_tab[index].has_succ;
    end
  endfunction

  // falling edge: present this cycle's inputs
  task automatic drive_cycle();
    trk_free = '0;
    if (!in_reset) begin
      while (forced_free.size() > 0 && forced_free_at[0] <= cycle) begin
        int index;
        index = forced_free.pop_front();
        void'(forced_free_at.pop_front());
        if (set_in_flight(line_set(trk_tab[index].line), 1, PipeDepth)) begin
          cov_freed_in_flight++;
        end
        release_tracker(index);
      end
      if (!hold_trackers) begin
        for (int index = 0; index < num_trk; index++) begin
          if (trk_tab[index].busy && trk_tab[index].executed && trk_tab[index].free_at <= cycle &&
              !set_in_flight(
                  line_set(trk_tab[index].line), 1, PipeDepth
              )) begin
            release_tracker(index);
          end
        end
      end
    end
    busy_history[cycle%8] = trk_busy;

    reent_valid = !in_reset && (reents.size() > 0);
    if (reent_valid) begin
      reent_trk  = reents[0].trk;
      reent_kind = reents[0].kind;
      reent_req  = reents[0].req;
    end
    new_valid = 1'b0;
    if (!in_reset && offers.size() > 0 &&
        (!offers[0].needs_trk || free_trackers() >= trk_margin)) begin
      new_valid = 1'b1;
      new_req = offers[0].req;
      new_slot = ReqSlotW'(offers[0].slot);
      new_needs_trk = offers[0].needs_trk;
    end
    dbuf_next  = dbuf_counter;
    walk_valid = !in_reset && sweep_on;
    walk_set   = set_t'(sweep_next);
  endtask

  // the sweep of one set, as the specification states it
  function automatic void model_sweep(set_t set);
    for (int way = 0; way < num_ways; way++) begin
      model_entry_t entry;
      model_entry_t original;
      entry = model_get(set, way);
      original = entry;
      if (entry.state == SF_I) begin
        continue;
      end
      if (entry.pair) begin
        for (int agent = 0; agent + 1 < NumAgents; agent += 2) begin
          if (!entry.holders[agent]) begin
            continue;
          end
          if (walk_absent[agent] && walk_absent[agent+1]) begin
            entry.holders[agent]   = 1'b0;
            entry.holders[agent+1] = 1'b0;
            cov_pair_cleared++;
          end else if (walk_remove[agent] || walk_remove[agent+1]) begin
            cov_pair_kept++;
          end
        end
        if (entry.holders == '0) begin
          entry = empty_entry();
        end
      end else begin
        for (int agent = 0; agent < NumAgents; agent++) begin
          if (walk_remove[agent] && entry.holders[agent]) begin
            entry = remove_holder(entry, agent);
          end
        end
      end
      if (entry != original) begin
        cov_swept++;
      end
      sf_model[set][way] = entry;
    end
  endfunction

  task automatic sample_walk();
    if (walk_valid && walk_ready) begin
      walk_p0_cycle.push_back(cycle);
      walk_p0_set.push_back(walk_set);
      sweep_next++;
      if (sweep_next == SfSets) begin
        sweep_next = 0;
        sweep_on   = 1'b0;
      end
    end
    while (walk_p0_cycle.size() > 0 && cycle - walk_p0_cycle[0] >= PipeDepth) begin
      if (cycle - walk_p0_cycle[0] != PipeDepth) begin
        error("sweep pass not applied at its P4");
      end
      model_sweep(walk_p0_set[0]);
      void'(walk_p0_cycle.pop_front());
      void'(walk_p0_set.pop_front());
    end
  endtask

  // late in the cycle: handshakes at P0 and the decision at P4
  task automatic sample_cycle();
    if (in_reset) begin
      return;
    end
    if (!init_done) begin
      if (new_valid && new_ready) begin
        error("request accepted before init_done_o");
      end
      if (reent_valid && reent_ready) begin
        error("re-entry accepted before init_done_o");
      end
      if (act_valid && act.kind != PIPE_WALK) begin
        error("decision presented before init_done_o");
      end
      return;
    end
    if (init_done_cycle < 0) begin
      init_done_cycle = cycle;
    end

    sample_walk();
    if (act_valid && act.kind == PIPE_WALK) begin
      error("a sweep pass presented a decision");
    end
    if (act_valid && act.kind != PIPE_WALK) begin
      check_act();
    end else if (evict_done) begin
      check_evict_only();
    end else if (act_valid && act.kind == PIPE_WALK) begin
      error("walk pass presented after init_done_o");
    end else begin
      if (ar_valid) error("ar_valid_o without a decision");
      if (snp_valid) error("snp_valid_o without a decision");
      if (evict_comp_valid) error("evict_comp_valid_o without a decision");
    end
    if (dbuf_alloc) begin
      if (!act_valid) error("dbuf_alloc_o without a decision");
      dbuf_counter++;
    end

    // a bank shown busy to the ingress must also refuse P0
    if (new_valid && sf_bank_busy[set_bank(line_set(addr_line(new_req.addr)))]) begin
      cov_bank_busy++;
      if (new_ready) error("a request entered P0 for a bank shown busy");
    end
    check_p0();
  endtask

  task automatic check_p0();
    pass_t entering;
    bit taken;
    taken = 1'b0;
    // the tracker picked at P0 is written one cycle later
    if (alloc_due) begin
      if (!alloc_valid) begin
        error("no tracker allocated in the cycle after a request that needs one");
      end else if (int'(alloc_trk) != alloc_due_trk) begin
        error($sformatf("allocated tracker %0d, lowest free was %0d", alloc_trk, alloc_due_trk));
      end else if (alloc_req != alloc_due_req) begin
        error("alloc_req_o differs from the accepted request");
      end
    end else if (alloc_valid) begin
      error("alloc_valid_o without a request accepted in the cycle before");
    end
    alloc_due = 1'b0;
    if (reent_valid && reent_ready) begin
      entering.cycle = cycle;
      entering.kind = reent_kind;
      entering.req = reent_req;
      entering.has_trk = 1'b1;
      entering.trk = reent_trk;
      entering.needs_trk = 1'b1;
      entering.slot = 0;
      void'(reents.pop_front());
      taken = 1'b1;
      if (new_valid) begin
        reent_wins++;
      end
    end
    if (new_valid && new_ready) begin
      if (taken) begin
        error("re-entry and new request both accepted in one cycle");
      end
      entering.cycle = cycle;
      entering.kind = PIPE_NEW;
      entering.req = new_req;
      entering.needs_trk = new_needs_trk;
      entering.slot = new_slot;
      entering.has_trk = 1'b0;
      if (new_needs_trk) begin
        int expected;
        expected = lowest_free();
        if (expected < 0) begin
          error("request that needs a tracker accepted with none free");
          expected = 0;
        end
        alloc_due = 1'b1;
        alloc_due_trk = expected;
        alloc_due_req = new_req;
        entering.has_trk = 1'b1;
        entering.trk = trk_t'(expected);
        trk_tab[expected].busy = 1'b1;
        trk_tab[expected].req = new_req;
        trk_tab[expected].line = addr_line(new_req.addr);
        trk_tab[expected].slot = new_slot;
      end
      void'(offers.pop_front());
      taken = 1'b1;
      if (stream_first_p0 < 0) begin
        stream_first_p0 = cycle;
      end
      stream_last_p0 = cycle;
      stream_p0_count++;
    end
    if (taken) begin
      set_t set;
      set = line_set(addr_line(entering.req.addr));
      if (last_p0.exists(set)) begin
        if (cycle - last_p0[set] < SetSpacing) begin
          error($sformatf(
                "set %h entered P0 %0d cycles after an older pass", set, cycle - last_p0[set]));
        end
        if (cycle - last_p0[set] == SetSpacing) begin
          cov_same_set_b2b++;
        end
      end
      last_p0[set] = cycle;
      if (trace) begin
        $display("%0d P0 %s %s src %0d line %h trk %0d/%0d", cycle, entering.kind.name(),
                 entering.req.opcode.name(), entering.req.src, addr_line(entering.req.addr),
                 entering.has_trk, entering.trk);
      end
      inflight.push_back(entering);
      last_progress = cycle;
    end
  endtask

  task automatic check_act();
    pass_t expected_pass;
    line_t line;
    set_t set;
    int agent;
    int tail;
    bit hit;
    int hit_way;
    model_entry_t entry;
    expect_t exp;
    way_mask_t pinned;
    way_mask_t free_ways;
    way_mask_t eligible;
    way_mask_t pointer_ways;
    trk_mask_t behind;

    if (inflight.size() == 0) begin
      error("decision without a pass in flight");
      return;
    end
    expected_pass = inflight.pop_front();
    checked_passes++;
    if (trace) begin
      $display("%0d P4 %s %s trk %0d/%0d way %0d/%0d pred %0d evict %0d/%0d", cycle,
               act.act.name(), act.req.opcode.name(), act.has_trk, act.trk, act.way_valid, act.way,
               act.pred, act.evict_valid, act.evict_trk);
    end
    last_progress = cycle;
    line = addr_line(expected_pass.req.addr);
    set = line_set(line);
    agent = int'(expected_pass.req.src);

    if (cycle - expected_pass.cycle != PipeDepth) begin
      error($sformatf(
            "decision %0d cycles after P0, expected %0d", cycle - expected_pass.cycle, PipeDepth));
    end
    if (act.kind != expected_pass.kind || act.req != expected_pass.req) begin
      error($sformatf(
            "decision for %s %s, expected %s %s",
            act.kind.name(),
            act.req.opcode.name(),
            expected_pass.kind.name(),
            expected_pass.req.opcode.name()
            ));
      return;
    end
    if (expected_pass.has_trk && (!act.has_trk || act.trk != expected_pass.trk)) begin
      error($sformatf("decision names tracker %0d, pass holds %0d", act.trk, expected_pass.trk));
    end

    // chain tail among live trackers ahead of this pass; its own successors are behind it
    behind = '0;
    if (expected_pass.has_trk) begin
      int follower;
      follower = int'(expected_pass.trk);
      while (follower >= 0 && !behind[follower]) begin
        behind[follower] = 1'b1;
        follower = trk_tab[follower].has_succ ? trk_tab[follower].succ : -1;
      end
    end
    tail = -1;
    for (int index = 0; index < num_trk; index++) begin
      if (trk_tab[index].busy && !trk_tab[index].releasing && trk_tab[index].line == line &&
          !trk_tab[index].has_succ && !behind[index]) begin
        tail = index;
      end
    end
    if (tail >= 0) begin
      check_chain(expected_pass, tail);
      return;
    end

    hit = model_lookup(line, hit_way, entry);
    exp = decide(expected_pass.req.opcode, agent, line_tag(line), hit, hit_way, entry, connected);

    // ways a victim may come from
    // A woken pass still holds the pin it took over from its predecessor, which names a way
    // its line has left by now if the pass misses, so only the pins of other trackers count.
    pinned = '0;
    free_ways = '0;
    pointer_ways = '0;
    for (int index = 0; index < num_trk; index++) begin
      if (expected_pass.has_trk && index == int'(expected_pass.trk)) continue;
      if (trk_tab[index].busy && !trk_tab[index].releasing && trk_tab[index].way_valid && line_set(
              trk_tab[index].line
          ) == set) begin
        pinned[trk_tab[index].way] = 1'b1;
      end
    end
    for (int way = 0; way < num_ways; way++) begin
      model_entry_t candidate;
      candidate = model_get(set, way);
      free_ways[way] = (candidate.state == SF_I);
      pointer_ways[way] = (candidate.state != SF_I) && !candidate.pair;
    end
    eligible = ~pinned & ~free_ways;

    if (exp.alloc && free_ways == '0 && eligible == '0) begin
      exp.act = ACT_REPLAY;
    end
    if (exp.alloc && free_ways == '0 && highest_free(busy_at_p3()) < 0) begin
      exp.act = ACT_REPLAY;
    end
    if (exp.act == ACT_COMPLETE && expected_pass.has_trk && act.act == ACT_EXECUTE) begin
      exp.act = ACT_EXECUTE;
    end

    if (act.act != exp.act) begin
      error($sformatf(
            "%s from %0d line %h: act %s, expected %s (entry %s)",
            expected_pass.req.opcode.name(),
            agent,
            line,
            act.act.name(),
            exp.act.name(),
            entry_str(
                entry
            )
            ));
      return;
    end
    if (exp.act == ACT_REPLAY) begin
      if (act.snp_valid || ar_valid || snp_valid || act.evict_valid) begin
        error("replayed pass issued work");
      end
      trk_tab[act.trk].replay_wait = 1'b1;
      cov_replay++;
      return;
    end

    // way
    if (exp.alloc) begin
      int way;
      way = int'(act.way);
      if (!act.way_valid) begin
        error("allocating miss without a way");
        return;
      end
      if (free_ways != '0) begin
        if (!free_ways[way]) error($sformatf("miss took way %0d while a free way exists", way));
        if (act.evict_valid) error("eviction although a free way exists");
      end else begin
        check_victim(set, way, pinned, eligible, pointer_ways);
      end
      last_alloc_way[set]  = way;
      hit_since_alloc[set] = 1'b0;
    end else if (hit) begin
      if (!act.way_valid || int'(act.way) != hit_way) begin
        error($sformatf(
              "hit in way %0d reported as way %0d valid %0d", hit_way, act.way, act.way_valid));
      end
      hit_since_alloc[set] = 1'b1;
      if (act.evict_valid) error("eviction on a hit");
    end else begin
      if (act.way_valid) error("way reported for a miss that allocates nothing");
      if (act.evict_valid) error("eviction on a miss that allocates nothing");
    end

    check_outputs(expected_pass, exp, line, entry);
    if (entry.pair || exp.after.pair) begin
      cov_pair++;
    end

    // model update
    if (exp.alloc || (hit && exp.write)) begin
      sf_model[set][int'(act.way)] = exp.after;
    end

    // tracker table update
    if (act.has_trk) begin
      trk_tab[act.trk].executed = 1'b1;
      trk_tab[act.trk].way_valid = act.way_valid;
      trk_tab[act.trk].way = act.way;
      trk_tab[act.trk].free_at = cycle + longint'($urandom_range(free_delay_max, free_delay_min));
    end else begin
      outstanding.delete(out_key(expected_pass.req.src, line));
      cov_complete++;
    end
  endtask

  task automatic check_evict_only();
    pass_t expected_pass;
    line_t line;
    bit hit;
    int hit_way;
    model_entry_t entry;
    expect_t exp;
    bit busy_line;
    if (inflight.size() == 0) begin
      error("evict_done_o without a pass in flight");
      return;
    end
    expected_pass = inflight.pop_front();
    checked_passes++;
    last_progress = cycle;
    line = addr_line(expected_pass.req.addr);
    if (trace) begin
      $display("%0d P4 evict_done bounce %0d", cycle, evict_bounce);
    end
    if (cycle - expected_pass.cycle != PipeDepth) begin
      error($sformatf("Evict outcome %0d cycles after P0", cycle - expected_pass.cycle));
    end
    if (expected_pass.has_trk || expected_pass.req.opcode != REQ_EVICT) begin
      error($sformatf("evict_done_o for %s", expected_pass.req.opcode.name()));
      return;
    end
    if (evict_done_src != expected_pass.req.src || int'(evict_done_slot) != expected_pass.slot) begin
      error("evict_done_o names the wrong agent or slot");
    end
    busy_line = 1'b0;
    for (int index = 0; index < num_trk; index++) begin
      if (trk_tab[index].busy && !trk_tab[index].releasing && trk_tab[index].line == line) begin
        busy_line = 1'b1;
      end
    end
    if (evict_bounce) begin
      if (!busy_line) error("Evict bounced on an idle line");
      offers.push_back('{req: expected_pass.req, slot: expected_pass.slot, needs_trk: 1'b0});
      cov_bounce++;
      return;
    end
    if (busy_line) begin
      error("tracker-less Evict completed on a line with a live tracker");
    end
    if (!evict_comp_valid || evict_comp.agent != agent_t'(expected_pass.req.src) ||
        evict_comp.flit.opcode != RSPO_COMP || evict_comp.flit.txn_id != expected_pass.req.txn_id) begin
      error("no Comp for the tracker-less Evict");
    end
    if (ar_valid || snp_valid) error("tracker-less Evict issued work");
    hit = model_lookup(line, hit_way, entry);
    exp = decide(REQ_EVICT, int'(expected_pass.req.src), line_tag(line), hit, hit_way, entry,
                 connected);
    if (hit && exp.write) begin
      sf_model[line_set(line)][hit_way] = exp.after;
      hit_since_alloc[line_set(line)]   = 1'b1;
    end
    outstanding.delete(out_key(expected_pass.req.src, line));
    cov_complete++;
  endtask

  task automatic check_chain(pass_t expected_pass, int tail);
    if (!expected_pass.has_trk) begin
      if (act.act == ACT_BOUNCE) begin
        if (!evict_done || !evict_bounce)
          error("bounced Evict without evict_done_o and evict_bounce_o");
        offers.push_back('{req: expected_pass.req, slot: expected_pass.slot, needs_trk: 1'b0});
        cov_bounce++;
        return;
      end
      if (act.act != ACT_CHAIN || !act.has_trk) begin
        error($sformatf("Evict on a busy line: act %s has_trk %0d", act.act.name(), act.has_trk));
        return;
      end
      if (busy_at_p3() [act.trk] || trk_tab[act.trk].busy) begin
        error($sformatf("chained Evict took busy tracker %0d", act.trk));
      end
      p3_claim_cycle[act.trk] = cycle;
      trk_tab[act.trk].busy = 1'b1;
      trk_tab[act.trk].req = expected_pass.req;
      trk_tab[act.trk].line = addr_line(expected_pass.req.addr);
    end else if (act.act != ACT_CHAIN) begin
      error($sformatf(
            "%s on a line held by tracker %0d: act %s, expected CHAIN",
            expected_pass.req.opcode.name(),
            tail,
            act.act.name()
            ));
      return;
    end
    if (int'(act.pred) != tail) begin
      error($sformatf("chained behind %0d, tail is %0d", act.pred, tail));
    end
    if (ar_valid || snp_valid || act.evict_valid) begin
      error("chained pass issued work");
    end
    trk_tab[tail].has_succ = 1'b1;
    trk_tab[tail].succ = act.trk;
    trk_tab[act.trk].way_valid = 1'b0;
    cov_chain++;
  endtask

  task automatic check_victim(set_t set, int way, way_mask_t pinned, way_mask_t eligible,
                              way_mask_t pointer_ways);
    model_entry_t victim;
    victim = model_get(set, way);
    cov_victim++;
    if (pinned != '0) begin
      cov_victim_pinned++;
    end
    if (!eligible[way]) begin
      error($sformatf("victim way %0d is pinned or free (pinned %b)", way, pinned));
    end
    if (PointerBuild && (eligible & pointer_ways) != '0 && !pointer_ways[way]) begin
      error($sformatf(
            "victim way %0d is a pair vector while pointer ways %b are eligible",
            way,
            eligible & pointer_ways
            ));
    end
    if (last_alloc_way[set] >= 0 && !hit_since_alloc[set] && $countones(
            eligible
        ) > 1 && eligible[last_alloc_way[set]] && way == last_alloc_way[set] &&
            (!PointerBuild || $countones(
            eligible & pointer_ways
        ) > 1 || !pointer_ways[way])) begin
      error($sformatf("victim way %0d is the most recently allocated way", way));
    end
    if (!act.evict_valid) begin
      error("victim taken without an eviction");
      return;
    end
    if (act.evict_line != make_line(victim.tag, set)) begin
      error($sformatf("evict line %h, expected %h", act.evict_line, make_line(victim.tag, set)));
    end
    if (act.evict_state != victim.state) begin
      error($sformatf("evict state %s, expected %s", act.evict_state.name(), victim.state.name()));
    end
    if (act.evict_holders != victim.holders && act.evict_holders != (victim.holders & connected)) begin
      error($sformatf(
            "evict holders %b, expected %b (line %h, %s)",
            act.evict_holders,
            victim.holders,
            act.evict_line,
            entry_str(
                victim
            )
            ));
    end
    if (act.evict_trk != trk_t'(highest_free(busy_at_p3()))) begin
      error($sformatf(
            "eviction tracker %0d, highest free at P3 is %0d",
            act.evict_trk,
            highest_free(
                busy_at_p3()
            )
            ));
    end
    if (trk_tab[act.evict_trk].busy) begin
      error($sformatf("eviction tracker %0d is busy", act.evict_trk));
      return;
    end
    p3_claim_cycle[act.evict_trk] = cycle;
    trk_tab[act.evict_trk].busy = 1'b1;
    trk_tab[act.evict_trk].evict = 1'b1;
    trk_tab[act.evict_trk].executed = 1'b1;
    trk_tab[act.evict_trk].line = act.evict_line;
    trk_tab[act.evict_trk].free_at = cycle +
        longint'($urandom_range(free_delay_max, free_delay_min));
  endtask

  task automatic check_outputs(pass_t expected_pass, expect_t exp, line_t line,
                               model_entry_t entry);
    string what;
    what = $sformatf(
        "%s from %0d line %h (%s)",
        expected_pass.req.opcode.name(),
        expected_pass.req.src,
        line,
        exp.hit ? entry_str(
            entry
        ) : "miss"
    );
    if (act.snp_valid != exp.snp_valid) begin
      error($sformatf("%s: snp_valid %0d, expected %0d", what, act.snp_valid, exp.snp_valid));
    end else if (exp.snp_valid) begin
      if (act.snp_op != exp.snp_op)
        error($sformatf("%s: snoop %s, expected %s", what, act.snp_op.name(), exp.snp_op.name()));
      if (act.snp_targets != exp.targets)
        error($sformatf("%s: snoop targets %b, expected %b", what, act.snp_targets, exp.targets));
      if (act.snp_fwd != exp.fwd)
        error($sformatf("%s: forward set %b, expected %b", what, act.snp_fwd, exp.fwd));
    end
    if (snp_valid && !act.snp_valid && act.evict_valid) begin
      if (snp.trk != act.evict_trk || snp.op != SNP_CLEAN_INVALID || snp.line != act.evict_line ||
          snp.targets != (act.evict_holders & connected) || snp.fwd != '0) begin
        error($sformatf("%s: eviction snoop fields differ from the victim", what));
      end
    end else if (snp_valid != act.snp_valid) begin
      error($sformatf("%s: snp_valid_o %0d, decision says %0d", what, snp_valid, act.snp_valid));
    end else if (snp_valid) begin
      if (snp.trk != act.trk || snp.op != act.snp_op || snp.line != line ||
          snp.targets != act.snp_targets || snp.fwd != act.snp_fwd ||
          snp.fwd_agent != agent_t'(expected_pass.req.src) ||
          snp.fwd_txn_id != expected_pass.req.txn_id) begin
        error($sformatf("%s: snoop request fields differ from the decision", what));
      end
    end
    if (act.mem_read_deferred != exp.mem_read_deferred) begin
      error($sformatf("%s: mem_read_deferred %0d, expected %0d", what, act.mem_read_deferred,
                      exp.mem_read_deferred));
    end
    if (exp.mem_either) begin
      if (!(act.mem_read || act.mem_read_if_no_fwd)) error($sformatf("%s: no memory read", what));
    end else begin
      if (act.mem_read != exp.mem_read)
        error($sformatf("%s: mem_read %0d, expected %0d", what, act.mem_read, exp.mem_read));
      if (act.mem_read_if_no_fwd != exp.mem_read_if_no_fwd) begin
        error($sformatf(
              "%s: mem_read_if_no_fwd %0d, expected %0d",
              what,
              act.mem_read_if_no_fwd,
              exp.mem_read_if_no_fwd
              ));
      end
    end
    if (ar_valid != (act.mem_read && act.has_trk)) begin
      error($sformatf("%s: ar_valid_o %0d with mem_read %0d", what, ar_valid, act.mem_read));
    end else if (ar_valid && ar_trk != act.trk) begin
      error($sformatf("%s: AR names tracker %0d, pass holds %0d", what, ar_trk, act.trk));
    end
    if (exp.check_grant && act.grant != exp.grant) begin
      error($sformatf("%s: grant %s, expected %s", what, act.grant.name(), exp.grant.name()));
    end
    if (act.wait_ack != exp.wait_ack) begin
      error($sformatf("%s: wait_ack %0d, expected %0d", what, act.wait_ack, exp.wait_ack));
    end
    if (exp.need_dbuf && !act.need_dbuf) error($sformatf("%s: no data buffer requested", what));
    if (act.dbuf_valid && act.dbuf != dbuf_counter) begin
      error($sformatf("%s: data buffer %0d, next free is %0d", what, act.dbuf, dbuf_counter));
    end

    // tracker-less Evict
    if (exp.act == ACT_COMPLETE && !expected_pass.has_trk) begin
      if (!evict_comp_valid || evict_comp.agent != agent_t'(expected_pass.req.src) ||
          evict_comp.flit.opcode != RSPO_COMP ||
          evict_comp.flit.txn_id != expected_pass.req.txn_id) begin
        error($sformatf("%s: no Comp for the tracker-less Evict", what));
      end
      if (!evict_done || evict_bounce || evict_done_src != expected_pass.req.src ||
          int'(evict_done_slot) != expected_pass.slot) begin
        error($sformatf("%s: evict_done_o outcome wrong", what));
      end
    end else if (evict_comp_valid && expected_pass.req.opcode != REQ_EVICT) begin
      error($sformatf("%s: evict_comp_valid_o on a pass that is no Evict", what));
    end
  endtask

  // clock-edge processes
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
    forever begin
      @(negedge clk);
      drive_trackers();
      drive_cycle();
      drive_trackers();
      #3;
      sample_cycle();
      retire_released();
      if (!in_reset && init_done && cycle - last_progress > StallLimit &&
          (offers.size() > 0 || reents.size() > 0 || inflight.size() > 0)) begin
        $fatal(1, "TEST %s FAILED: no pass for %0d cycles with work waiting", test_name,
               StallLimit);
      end
      if (cycle > WatchdogCycles) begin
        $fatal(1, "TEST %s FAILED: cycle watchdog", test_name);
      end
    end
  end

  // sequencing helpers
  task automatic apply_reset(int cycles);
    in_reset = 1'b1;
    rst_n = 1'b0;
    new_valid = 1'b0;
    reent_valid = 1'b0;
    tb_clear();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    init_done_cycle = -1;
    in_reset = 1'b0;
  endtask

  task automatic wait_init();
    while (!init_done) begin
      @(posedge clk);
      if (cycle - reset_cycle > InitCycles + 64) begin
        $fatal(1, "TEST %s FAILED: init_done_o not asserted after the initialization walk",
               test_name);
      end
    end
    #1;
    if (init_done_cycle - reset_cycle < InitCycles) begin
      error($sformatf(
            "init_done_o after %0d cycles, the walk covers %0d",
            init_done_cycle - reset_cycle,
            InitCycles
            ));
    end
  endtask

  function automatic bit idle();
    return offers.size() == 0 && reents.size() == 0 && inflight.size() == 0;
  endfunction

  task automatic wait_idle(bit trackers_too = 1'b1);
    do begin
      @(posedge clk);
    end while (!idle() || (trackers_too && free_trackers() != NumTrackers));
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_passes(int count);
    int target;
    target = checked_passes + count;
    while (checked_passes < target) begin
      @(posedge clk);
    end
  endtask

  function automatic line_t line_of(int tag, int set);
    return make_line(tag_t'(tag), set_t'(set));
  endfunction

  function automatic int busy_trk_of(line_t line);
    for (int index = 0; index < num_trk; index++) begin
      if (trk_tab[index].busy && !trk_tab[index].evict && trk_tab[index].line == line) begin
        return index;
      end
    end
    return -1;
  endfunction

  // random traffic that keeps the agent rules the decisions rely on
  task automatic random_traffic(int count, int sets[$], int tags);
    for (int issued = 0; issued < count;) begin
      int agent;
      line_t line;
      int way;
      model_entry_t entry;
      bit hit;
      int pick;
      req_op_e op;
      agent = $urandom_range(NumAgents - 1);
      if (!traffic_agents[agent]) begin
        continue;
      end
      line = line_of($urandom_range(tags - 1) + 1, sets[$urandom_range(sets.size()-1)]);
      if (outstanding.exists(out_key(src_t'(agent), line))) begin
        @(posedge clk);
        continue;
      end
      hit  = model_lookup(line, way, entry);
      pick = $urandom_range(99);
      if (pick < 32) op = REQ_READ_SHARED;
      else if (pick < 47) op = REQ_READ_UNIQUE;
      else if (pick < 54) op = REQ_CLEAN_UNIQUE;
      else if (pick < 58) op = REQ_MAKE_UNIQUE;
      else if (pick < 68) op = REQ_WRITE_BACK_FULL;
      else if (pick < 72) op = REQ_WRITE_CLEAN_FULL;
      else if (pick < 88) op = REQ_EVICT;
      else if (pick < 92) op = REQ_CLEAN_SHARED;
      else if (pick < 96) op = REQ_CLEAN_INVALID;
      else op = REQ_MAKE_INVALID;
      if (op == REQ_READ_SHARED && hit && listed_exact(entry, agent)) begin
        continue;
      end
      if (op inside {REQ_CLEAN_INVALID, REQ_MAKE_INVALID} && hit && entry.holders[agent]) begin
        continue;
      end
      offer(agent, op, line, $urandom_range(NumClasses - 1));
      issued++;
      while (offers.size() > 4) begin
        @(posedge clk);
      end
      if ($urandom_range(3) == 0) begin
        @(posedge clk);
      end
    end
  endtask

  // directed cases
  task automatic test_init();
    line_t line;
    int sets[$];
    line = line_of(7, 3);
    offer(0, REQ_READ_SHARED, line);
    wait_init();
    wait_idle();
    offer(1, REQ_READ_SHARED, line);
    offer(2, REQ_READ_UNIQUE, line_of(9, 3));
    wait_idle();

    // reset in mid-traffic, then a request in the first cycle after the walk
    sets = '{5, 6};
    fork
      random_traffic(40, sets, 20);
    join_none
    repeat (60) @(posedge clk);
    disable fork;
    apply_reset(3);
    offer(3 % NumAgents, REQ_READ_SHARED, line);
    wait_init();
    wait_idle();
    if (checked_passes < 5) error("too few passes after the resets");
  endtask

  task automatic test_interlock();
    // same set, back to back: the second must see the first one's write
    for (int round = 0; round < 8; round++) begin
      offer(0, REQ_READ_SHARED, line_of(round + 1, 9));
      offer(1, REQ_READ_SHARED, line_of(round + 1, 9));
      offer(2, REQ_READ_UNIQUE, line_of(round + 1, 9));
      offer(3, REQ_READ_SHARED, line_of(round + 1, 9));
    end
    wait_idle();
    // different lines of one set alternating with another set
    for (int round = 0; round < 16; round++) begin
      offer(round % NumAgents, REQ_READ_SHARED, line_of(round + 20, 10));
      offer(round % NumAgents, REQ_READ_SHARED, line_of(round + 20, 11));
    end
    wait_idle();
    for (int round = 0; round < 16; round++) begin
      offer((round + 1) % NumAgents, REQ_READ_SHARED, line_of(round + 20, 10));
      offer((round + 2) % NumAgents, REQ_EVICT, line_of(round + 20, 11));
    end
    wait_idle();
    if (cov_same_set_b2b == 0) error("no same-set pass followed at the interlock distance");
  endtask

  task automatic test_banks();
    int stream;
    longint span;
    free_delay_min = 4;
    free_delay_max = 8;
    stream = 48;

    // sequential sets: the posted writes must not stall reads
    wait_idle();
    stream_first_p0 = -1;
    stream_p0_count = 0;
    for (int index = 0; index < stream; index++) begin
      offer(index % NumAgents, REQ_READ_SHARED, line_of(1, 100 + index));
    end
    wait_idle(1'b0);
    span = stream_last_p0 - stream_first_p0 + 1;
    $display("sequential stream: %0d passes in %0d cycles", stream_p0_count, span);
    if (SfBanks > 1 && span != stream) begin
      error($sformatf("sequential stream stalled: %0d passes took %0d cycles", stream, span));
    end
    if (SfBanks == 1 && span > 2 * stream + 2) begin
      error($sformatf("single-bank stream below one pass per two cycles: %0d in %0d", stream, span
            ));
    end

    // one bank only: reads and posted writes compete for the port
    wait_idle();
    stream_first_p0 = -1;
    stream_p0_count = 0;
    for (int index = 0; index < stream; index++) begin
      offer(index % NumAgents, REQ_READ_SHARED, line_of(2, 200 + SfBanks * index));
    end
    wait_idle(1'b0);
    $display("one-bank stream: %0d passes in %0d cycles", stream_p0_count,
             stream_last_p0 - stream_first_p0 + 1);
    if (cov_bank_busy == 0) error("no request met a bank shown busy");

    // read back what the streams wrote
    for (int index = 0; index < stream; index++) begin
      offer((index + 1) % NumAgents, REQ_READ_SHARED, line_of(1, 100 + index));
      offer((index + 1) % NumAgents, REQ_READ_UNIQUE, line_of(2, 200 + SfBanks * index));
    end
    wait_idle();
  endtask

  task automatic test_victim();
    int set;
    set = 40;
    hold_trackers = 1'b1;

    // fill the set, then pin every way but two with live trackers
    for (int tag = 1; tag <= SfWays; tag++) begin
      offer(tag % NumAgents, REQ_READ_SHARED, line_of(tag, set));
    end
    wait_idle(1'b0);
    for (int index = 0; index < num_trk; index++) begin
      if (trk_tab[index].busy && index % 4 == 3) begin
        free_soon(index);
      end
    end
    offer(0, REQ_READ_SHARED, line_of(100, set));
    wait_idle(1'b0);

    // every way pinned: the miss replays until a tracker of the set frees
    for (int index = 0; index < num_trk; index++) begin
      if (trk_tab[index].busy && trk_tab[index].evict) begin
        free_soon(index);
      end
    end
    for (int tag = 200; tag < 202 + SfWays / 4; tag++) begin
      line_t line;
      int way;
      model_entry_t entry;
      line = line_of(tag, set);
      offer(tag % NumAgents, REQ_READ_SHARED, line);
      wait_idle(1'b0);
      for (int index = 0; index < num_trk; index++) begin
        if (trk_tab[index].busy && trk_tab[index].evict) begin
          free_soon(index);
        end
      end
    end
    repeat (20) @(posedge clk);
    if (cov_replay == 0) error("no miss replayed with every way pinned");
    hold_trackers = 1'b0;
    wait_idle();
    if (cov_victim_pinned == 0) error("no victim chosen with pinned ways");
  endtask

  task automatic test_chain();
    line_t line;
    int holder;
    hold_trackers = 1'b1;
    line = line_of(5, 60);

    // requests on a live line chain in order and wake one by one
    offer(0, REQ_READ_UNIQUE, line);
    wait_idle(1'b0);
    offer(1, REQ_READ_SHARED, line);
    offer(2, REQ_READ_SHARED, line);
    offer(3, REQ_EVICT, line);
    wait_idle(1'b0);
    for (int round = 0; round < 6; round++) begin
      holder = busy_trk_of(line);
      for (int index = 0; index < num_trk; index++) begin
        if (trk_tab[index].busy && trk_tab[index].line == line && trk_tab[index].executed) begin
          free_soon(index);
        end
      end
      wait_idle(1'b0);
      repeat (3) @(posedge clk);
    end

    // the holder frees while the next pass to the line is in flight
    offer(4 % NumAgents, REQ_READ_UNIQUE, line_of(6, 61));
    wait_idle(1'b0);
    holder = busy_trk_of(line_of(6, 61));
    offer(5 % NumAgents, REQ_READ_SHARED, line_of(6, 61));
    while (offers.size() > 0) begin
      @(posedge clk);
    end
    #1;
    forced_free.push_back(holder);
    forced_free_at.push_back(cycle + 1);
    hold_trackers = 1'b0;
    wait_idle();
    if (cov_freed_in_flight == 0) error("holder was not freed while a pass was in flight");
    if (cov_chain < 2 || cov_wake < 2) error("chaining was not exercised");
  endtask

  task automatic test_priority();
    line_t line;
    hold_trackers = 1'b1;
    line = line_of(3, 80);
    offer(0, REQ_READ_UNIQUE, line);
    wait_idle(1'b0);
    offer(1, REQ_READ_SHARED, line);
    wait_idle(1'b0);

    // wake the successor in the cycle a new request is offered
    @(negedge clk);
    #1;
    offer(2, REQ_READ_SHARED, line_of(4, 81));
    free_soon(busy_trk_of(line));
    hold_trackers = 1'b0;
    wait_idle();
    if (reent_wins == 0) error("no cycle offered a re-entry and a new request together");
  endtask

  task automatic test_random();
    int sets[$];
    sets = '{12, 13, 16, 17};
    free_delay_min = 4;
    free_delay_max = 60;
    fork
      begin
        repeat (20) begin
          repeat ($urandom_range(400, 100)) @(posedge clk);
          connected = all_agents();
          connected[$urandom_range(NumAgents-1)] = 1'b0;
          repeat ($urandom_range(100, 20)) @(posedge clk);
          connected = all_agents();
        end
      end
    join_none
    random_traffic(3000, sets, SfWays + SfWays / 2);
    wait_idle();
    disable fork;
    connected = all_agents();
    $display("coverage: chain %0d wake %0d replay %0d victim %0d pinned-victim %0d pair %0d",
             cov_chain, cov_wake, cov_replay, cov_victim, cov_victim_pinned, cov_pair);
    $display("coverage: bounce %0d complete %0d", cov_bounce, cov_complete);
    if (cov_chain == 0 || cov_victim == 0 || cov_complete == 0) begin
      error("random traffic missed chaining, eviction or tracker-less Evict");
    end
    if (PointerBuild && cov_pair == 0) error("random traffic never reached the pair vector");
  endtask

  // disconnect sweep between other passes, checked by the decisions that follow
  task automatic test_sweep();
    int sets[$];
    agent_mask_t removed;
    sets = '{12, 13, 16, 17, 20};
    removed = PointerBuild ? agent_mask_t'(32'h2C) : agent_mask_t'(32'h6);
    free_delay_min = 4;
    free_delay_max = 40;
    random_traffic(1500, sets, SfWays + SfWays / 2);
    wait_idle();
    traffic_agents = ~removed;
    walk_remove = removed;
    walk_absent = removed;
    sweep_on = 1'b1;
    random_traffic(1500, sets, SfWays + SfWays / 2);
    while (sweep_on) begin
      @(posedge clk);
    end
    wait_idle();
    $display("coverage: swept entries %0d pair bits cleared %0d pair bits kept %0d", cov_swept,
             cov_pair_cleared, cov_pair_kept);
    if (cov_swept == 0) error("the sweep changed no entry");
    if (PointerBuild && (cov_pair_cleared == 0 || cov_pair_kept == 0)) begin
      error("the sweep met no pair vector to clear and none to keep");
    end
    random_traffic(1500, sets, SfWays + SfWays / 2);
    wait_idle();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sf_pipe/random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    errors = 0;
    checked_passes = 0;
    hold_trackers = 1'b0;
    free_delay_min = 5;
    free_delay_max = 30;
    trk_margin = EvictReserve + 2;
    connected = all_agents();
    traffic_agents = all_agents();
    sweep_on = 1'b0;
    sweep_next = 0;
    walk_valid = 1'b0;
    walk_set = '0;
    walk_remove = '0;
    walk_absent = '0;
    {cov_swept, cov_pair_cleared, cov_pair_kept} = '0;
    dbuf_avail = 1'b1;
    txn_counter = '0;
    stream_first_p0 = -1;
    reent_wins = 0;
    {cov_chain, cov_wake, cov_replay, cov_victim, cov_victim_pinned, cov_freed_in_flight} = '0;
    {cov_bounce, cov_complete, cov_pair, cov_same_set_b2b, cov_bank_busy} = '0;
    new_req = '0;
    reent_req = '0;
    new_slot = '0;
    new_needs_trk = 1'b0;
    reent_trk = '0;
    reent_kind = PIPE_NEW;
    trk_free = '0;
    last_progress = 0;

    apply_reset(5);
    if (test_name != "sf_pipe/init") begin
      wait_init();
    end

    case (test_name)
      "sf_pipe/init": test_init();
      "sf_pipe/interlock": test_interlock();
      "sf_pipe/banks": test_banks();
      "sf_pipe/victim": test_victim();
      "sf_pipe/chain": test_chain();
      "sf_pipe/priority": test_priority();
      "sf_pipe/random": test_random();
      "sf_pipe/sweep": test_sweep();
      default: error($sformatf("unknown test %s", test_name));
    endcase

    $display("%0d passes checked, %0d errors", checked_passes, errors);
    if (errors == 0 && checked_passes > 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST %s FAILED", test_name);
    end
  end

endmodule
