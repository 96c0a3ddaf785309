    function bit is_turn_grant_test(string name);
      return name == "turn_grants_held";
    endfunction

    task run_turn_grant_test(string name, output bit found);
      found = 1;
      case (name)
        "turn_grants_held": test_turn_grants_held(name);
        default: found = 0;
      endcase
    endtask

    // traffic of the short-class turn case
    localparam int unsigned TurnDepth = 24;
    localparam int unsigned TurnPoolLines = 32 * NumAgents;
    localparam int unsigned TurnWaves = 40;
    localparam int unsigned TurnWaveCycles = 400;
    localparam int unsigned TurnDrainLimit = 30000;

    // class 0 unused grants that open the case
    localparam int unsigned TurnHeldGrants = 8;

    line_t turn_pool[$];
    nhn_tb_txn turn_txns[$];
    bit turn_on;

    // CreditGrants seen on RSP_OUT less the granted resends seen on REQ, by class
    int unsigned turn_unused[NumClasses];
    int unsigned turn_unused_max[NumClasses];
    int unsigned turn_total_max;
    int unsigned turn_over_prev;
    longint unsigned turn_total_cycle;

    // the case as seen at the ports, judged against the state of the cycle before
    int unsigned turn_granted_prev[NumClasses];
    bit turn_short_prev[NumClasses];
    bit turn_rich_prev;
    bit turn_marked[NumClasses];
    longint unsigned turn_marked_cycle[NumClasses];
    int unsigned turn_rich_runs;
    int unsigned turn_reached;

    // classes 0 to 3 in the ratio 4:1:1:2
    function class_t turn_class();
      int unsigned roll = $urandom % 8;
      if (roll < 4) return class_t'(0);
      if (roll == 4) return class_t'(1);
      if (roll == 5) return class_t'(2);
      return class_t'(3);
    endfunction

    function void turn_requests();
      if (!turn_on) return;
      foreach (env.agents[a]) begin
        nhn_tb_agent agent = env.agents[a];
        line_t line;
        bit found = 0;
        bit local_only;
        req_op_e op;
        if (agent.outstanding() + agent.commit_q.size() >= int'(TurnDepth)) continue;
        for (int tries = 0; tries < 8 && !found; tries++) begin
          line = turn_pool[$urandom%turn_pool.size()];
          found = !agent.line_busy(line);
          foreach (agent.commit_q[k]) if (agent.commit_q[k].line == line) found = 0;
        end
        if (!found) continue;
        op = random_op(agent.state(line), local_only);
        if (!local_only) turn_txns.push_back(agent.request(op, line, turn_class()));
        else if (op == REQ_READ_SHARED) void'(agent.store(line));
        else void'(agent.drop(line));
      end
    endfunction

    // A request counts toward its class from its first response, which names its tracker,
    // until its end. The holdings are taken from below, so a class is short here at least as
    // often as inside.
    function void turn_holdings(output int unsigned held[NumClasses]);
      foreach (held[c]) held[c] = turn_unused[c];
      for (int k = turn_txns.size() - 1; k >= 0; k--) begin
        nhn_tb_txn txn = turn_txns[k];
        nhn_tb_retry_stats::live_req_t req;
        bit live = retry_stats.live_reqs[txn.agent].exists(int'(txn.id));
        if (live) req = retry_stats.live_reqs[txn.agent][int'(txn.id)];
        if (txn.done && (!live || req.ended != 0)) begin
          turn_txns.delete(k);
          continue;
        end
        if (!txn.sent || !live || req.ended != 0) continue;
        if (req.trk >= 0) held[txn.qos]++;
      end
    endfunction

    // Every grant holds a tracker from its issue until its request takes one, so the grants
    // unused at the agents never outnumber the trackers. An excess is reported as it rises.
    function void turn_watch();
      int unsigned owed[NumClasses];
      int unsigned held[NumClasses];
      int unsigned granted[NumClasses];
      int unsigned total = 0;
      bit rich;
      foreach (owed[c]) begin
        owed[c] = 0;
        granted[c] = 0;
        turn_unused[c] = 0;
      end
      foreach (retry_stats.grants[a, c]) begin
        granted[c] += retry_stats.grants[a][c];
        turn_unused[c] += retry_stats.grants[a][c] - retry_stats.resends[a][c];
        owed[c] += retry_stats.owed_since[a][c].size();
      end
      foreach (turn_unused[c]) begin
        total += turn_unused[c];
        if (turn_unused[c] > turn_unused_max[c]) turn_unused_max[c] = turn_unused[c];
      end
      if (total > turn_total_max) begin
        turn_total_max = total;
        turn_total_cycle = now;
      end
      if (total > NumTrackers && total > turn_over_prev)
        fail($sformatf("%0d CreditGrants unused at the agents in cycle %0d (classes %0d %0d %0d %0d), more than the %0d trackers",
                       total, now, turn_unused[0], turn_unused[1], turn_unused[2],
                       turn_unused[3], NumTrackers));
      turn_over_prev = (total > NumTrackers) ? total : 0;

      // classes 1 to 3 each granted while short and while class 0 held its unused grants
      turn_holdings(held);
      rich = turn_unused[0] >= TurnHeldGrants;
      if (rich && !turn_rich_prev) turn_rich_runs++;
      for (int c = 1; c < NumClasses; c++) begin
        if (granted[c] > turn_granted_prev[c] && turn_short_prev[c] && turn_rich_prev && rich) begin
          turn_marked[c] = 1;
          turn_marked_cycle[c] = now;
        end
      end
      if (turn_marked[1] && turn_marked[2] && turn_marked[3]) begin
        if (turn_reached == 0)
          $display("RESULT turn_grants_held first case: classes 1, 2 and 3 granted while short in cycles %0d, %0d and %0d, class 0 holding %0d unused grants in cycle %0d",
                   turn_marked_cycle[1], turn_marked_cycle[2], turn_marked_cycle[3],
                   turn_unused[0], now);
        turn_reached++;
        foreach (turn_marked[c]) turn_marked[c] = 0;
      end
      if (!rich) foreach (turn_marked[c]) turn_marked[c] = 0;
      foreach (granted[c]) begin
        turn_granted_prev[c] = granted[c];
        turn_short_prev[c] = owed[c] > 0 && held[c] < retry_cfg.reserve[c];
      end
      turn_rich_prev = rich;
    endfunction

    task turn_step();
      turn_requests();
      turn_watch();
      @(posedge vif.clk);
    endtask

    // Every agent keeps TurnDepth requests outstanding on a pool of shared lines, in
    // classes 0 to 3 in the ratio 4:1:1:2, against reservations of 2, 3, 2 and 3 and aging
    // thresholds of 32, 24, 16 and 8, while memory answers with random latency and
    // backpressure. Class 0 collects its unused grants mostly in the first few hundred cycles
    // of traffic into an idle home, so the traffic comes in waves, each drained before the
    // next. The case is reached once classes 1, 2 and 3 have each been granted while short
    // and while class 0 held TurnHeldGrants or more unused grants throughout.
    task test_turn_grants_held(string name);
      retry_cfg_t cfg;
      int unsigned waited;
      int unsigned retried[NumClasses];
      bit pooled[line_t];
      cfg.reserve = '{2, 3, 2, 3};
      cfg.aging = '{32, 24, 16, 8};

      // pool lines, twice the ways of one set in set 7 so that misses there evict
      turn_pool.delete();
      for (int k = 0; k < int'(2 * SfWays); k++) turn_pool.push_back(line_at(7, 300 + k));
      while (turn_pool.size() < TurnPoolLines) begin
        line_t line = line_at(16 + $urandom % (SfSets - 16), 400 + $urandom % 32);
        if (pooled.exists(line)) continue;
        pooled[line] = 1;
        turn_pool.push_back(line);
      end
      turn_txns.delete();
      foreach (turn_unused_max[c]) begin
        turn_unused_max[c] = 0;
        turn_granted_prev[c] = 0;
        turn_short_prev[c] = 0;
        turn_marked[c] = 0;
      end
      turn_total_max = 0;
      turn_over_prev = 0;
      turn_rich_prev = 0;
      turn_rich_runs = 0;
      turn_reached = 0;

      traffic_knobs(0, 0, 60, 30);
      mem_lat_max = 150;
      wait_init();
      program_retry(cfg);
      mark_errors();

      for (int wave = 0; wave < int'(TurnWaves); wave++) begin
        turn_on = 1;
        repeat (TurnWaveCycles) turn_step();
        turn_on = 0;
        waited = 0;
        while (!env.idle()) begin
          if (waited++ > TurnDrainLimit) begin
            fail($sformatf("%s: wave %0d: requests still outstanding %0d cycles after its traffic stopped",
                           name, wave, TurnDrainLimit));
            finish_report();
          end
          turn_step();
        end
      end
      finish_traffic();
      retry_stats.check_settled(name);
      expect_no_report(name);

      foreach (retried[c]) retried[c] = retry_stats.class_retries(class_t'(c));
      $display("RESULT %s grants unused at the agents: most %0d in cycle %0d against %0d trackers, by class %0d %0d %0d %0d",
               name, turn_total_max, turn_total_cycle, NumTrackers, turn_unused_max[0],
               turn_unused_max[1], turn_unused_max[2], turn_unused_max[3]);
      $display("RESULT %s RetryAck by class %0d %0d %0d %0d", name, retried[0], retried[1],
               retried[2], retried[3]);
      $display("RESULT %s class 0 held %0d or more unused grants in %0d runs of cycles, case reached %0d times",
               name, TurnHeldGrants, turn_rich_runs, turn_reached);
      if (turn_reached == 0)
        fail($sformatf("%s: case not reached: classes 1, 2 and 3 were never each granted while short and while class 0 held %0d unused grants",
                       name, TurnHeldGrants));
    endtask
