    function bit is_io_reserve_test(string name);
      return name inside {"io_reserve_two_classes", "random_io_reserve", "io_reserve_one_free"};
    endfunction

    function int unsigned io_reserve_cycle_limit(string name);
      return 300000;
    endfunction

    task run_io_reserve_test(string name, output bit found);
      found = 1;
      case (name)
        "io_reserve_two_classes": test_io_reserve_two_classes(name, 0);
        "random_io_reserve": test_io_reserve_two_classes(name, 1);
        "io_reserve_one_free": test_io_reserve_one_free(name);
        default: found = 0;
      endcase
    endtask

    // I/O bursts of the first reserve_io_used of these reserved classes, one line and one
    // burst open per class at a time, reads only or mixed with full-line and partial writes
    class_t reserve_io_class[3];
    int unsigned reserve_io_used;
    bit reserve_mixed;
    nhn_tb_io_burst reserve_open[3];
    line_t reserve_open_line[3];
    nhn_tb_io_burst reserve_done[3][$];
    line_t reserve_done_line[3][$];
    int unsigned reserve_fresh;
    bit reserve_io_on;

    function nhn_tb_io_burst reserve_burst(int k, line_t line);
      logic [3:0] qos = 4'(NumClasses * reserve_io_class[k] + $urandom % NumClasses);
      io_id_t id = io_id_t'(reserve_io_class[k]);
      nhn_tb_io_burst burst;
      int unsigned pick = reserve_mixed ? $urandom % 4 : 0;
      if (pick < 2) return io_send(0, id, line_addr(line), 4, 4, BurstIncr, qos);
      burst = dma.make(1, id, line_addr(line), 4, 4, BurstIncr, qos);
      if (pick == 3) begin
        foreach (burst.wstrb[n]) begin
          do burst.wstrb[n] = io_strb_t'({$urandom, $urandom}); while (burst.wstrb[n] == '1);
        end
        burst.plan();
      end
      dma.send(burst);
      return burst;
    endfunction

    // An I/O read counts as waiting without a tracker from this many cycles after its AR
    // handshake until 6 cycles before its memory AR. By then its line operation waits in a
    // request slot, which gives its class demand, or has been refused. With the
    // served-in-turn rule a short class waits only until the next tracker frees, so a longer
    // allowance would miss most of its waits.
    localparam int unsigned IoRefusedAfter = 16;

    // whether an agent holds a granted request in its slot that has not taken a tracker
    function bit reserve_granted_held();
      foreach (flood_txns[k]) begin
        nhn_tb_txn txn = flood_txns[k];
        if (txn.granted && txn.sent && !txn.done && ar_cycle(txn.line) == 0) return 1;
      end
      return 0;
    endfunction

    function void reserve_io_cycle();
      foreach (reserve_open[k]) begin
        if (reserve_open[k] != null && reserve_open[k].done) begin
          reserve_done[k].push_back(reserve_open[k]);
          reserve_done_line[k].push_back(reserve_open_line[k]);
          reserve_open[k] = null;
        end
        if (!reserve_io_on || k >= int'(reserve_io_used) || reserve_open[k] != null) continue;
        reserve_open_line[k] = line_at(reserve_fresh % SfSets, 3600 + reserve_fresh / SfSets);
        reserve_fresh++;
        reserve_open[k] = reserve_burst(k, reserve_open_line[k]);
      end
    endfunction

    function bit reserve_io_waiting(int k);
      nhn_tb_io_burst burst = reserve_open[k];
      if (burst == null || burst.write || !burst.accepted) return 0;
      if (now < burst.accept_cycle + IoRefusedAfter) return 0;
      return ar_cycle(reserve_open_line[k]) == 0;
    endfunction

    // H and S of the run, with H taken over the agents' reads and the I/O reads, each hold
    // observed from 6 cycles before its memory AR. I/O writes are left out because no port
    // shows when they take their tracker. Each agent read is looked up once, because the
    // CompAck search runs over the agent's whole response log.
    longint unsigned reserve_agent_hold;
    bit reserve_hold_seen[int];

    function void reserve_measure();
      longint unsigned io_hold = 0;
      foreach (flood_txns[n]) begin
        nhn_tb_txn txn = flood_txns[n];
        longint unsigned ack;
        longint unsigned taken;
        if (!txn.done || reserve_hold_seen.exists(n)) continue;
        ack = ack_cycle(txn);
        taken = ar_cycle(txn.line);
        if (ack == 0 || taken == 0) continue;
        reserve_hold_seen[n] = 1;
        if (ack - (taken - 6) > reserve_agent_hold) reserve_agent_hold = ack - (taken - 6);
      end
      foreach (reserve_done[k, n]) begin
        longint unsigned taken = ar_cycle(reserve_done_line[k][n]);
        if (reserve_done[k][n].write || taken == 0) continue;
        if (reserve_done[k][n].done_cycle - (taken - 6) > io_hold)
          io_hold = reserve_done[k][n].done_cycle - (taken - 6);
      end
      hold_max = (io_hold > reserve_agent_hold) ? io_hold : reserve_agent_hold;
      bound_hs = hold_max + retry_stats.resend_max;
    endfunction

    // J of the specification for class c, plus the 6 cycles from the tracker to the memory AR
    function longint unsigned reserve_io_bound(int c);
      longint unsigned grant_wait = 2 * class_bound(c);
      return IoReqCredits * (grant_wait + hold_max + 2 * (NumClasses - 1) * bound_hs) + 6;
    endfunction

    function int unsigned agent_resend_total(bit classes[NumClasses]);
      int unsigned total = 0;
      foreach (retry_stats.resends[a, c]) if (classes[c]) total += retry_stats.resends[a][c];
      return total;
    endfunction

    // Agents flood classes that the I/O port does not use, deep enough that every tracker
    // stays busy and their RetryAcks are granted and resent, while the I/O port keeps one burst
    // open in each of classes 1 and 2, which hold a reservation and carry no agent traffic.
    // io_reserve_two_classes floods class 3 against I/O reads with the reset reservations and
    // a fixed memory latency. random_io_reserve floods classes 0 and 3 against reads mixed
    // with full-line and partial writes, with random reservations, aging thresholds and memory
    // latency and with the agents' RSP_OUT busy 30% of cycles. Each I/O read must reach its
    // memory AR within J of its class, also while reads of both classes wait and agents hold
    // granted requests, the case in which granted resends could take every tracker that frees.
    // The case counts as reached once both classes have waited while an agent held a granted
    // request in its slot.
    task test_io_reserve_two_classes(string name, bit mixed);
      bit agent_classes[NumClasses] = '{mixed, 0, 0, 1};
      retry_cfg_t cfg = retry_defaults();
      int unsigned need = IoReqCredits;
      int unsigned least_cycles = mixed ? 12000 : 4000;
      int unsigned most_cycles = 40000;
      int unsigned flood_cycles = 0;
      longint unsigned both_online = 0;
      int unsigned grants_while_both = 0;
      int unsigned resends_while_both = 0;
      int unsigned held_while_both = 0;
      longint unsigned both_total = 0;
      longint unsigned both_longest = 0;
      bit stuck = 0;
      string ended;
      int unsigned waited;
      int unsigned lat_min = mem_lat_min;
      int unsigned lat_max = mem_lat_max;

      reserve_io_class = '{class_t'(1), class_t'(2), class_t'(0)};
      reserve_io_used = 2;
      reserve_mixed = mixed;
      retry_setup(name);
      if (mixed) begin
        foreach (cfg.reserve[c]) begin
          cfg.reserve[c] = agent_classes[c] ? $urandom % 4 : 1 + $urandom % 2;
          cfg.aging[c] = 16 + $urandom % 185;
        end
        program_retry(cfg);
        mem_fixed = 0;
        mem_lat_min = 60;
        mem_lat_max = 180;
        foreach (env.agents[a]) env.agents[a].rspo_busy_pct = 30;
      end
      $display("RESULT %s CLASS_RESERVE %0d %0d %0d %0d AGING_THRESHOLD %0d %0d %0d %0d", name,
               retry_cfg.reserve[0], retry_cfg.reserve[1], retry_cfg.reserve[2],
               retry_cfg.reserve[3], retry_cfg.aging[0], retry_cfg.aging[1], retry_cfg.aging[2],
               retry_cfg.aging[3]);
      mark_errors();
      foreach (reserve_open[k]) begin
        reserve_open[k] = null;
        reserve_done[k].delete();
        reserve_done_line[k].delete();
      end
      reserve_fresh = 0;
      reserve_agent_hold = 0;
      reserve_hold_seen.delete();

      // agents fill the trackers first
      flood_mixed = 0;
      foreach (flood_on[a]) begin
        flood_on[a] = 1;
        flood_class_of[a] = (mixed && a % 2 == 0) ? 0 : 3;
      end
      flood(1000);
      if (retry_stats.class_retries(class_t'(3)) == 0)
        fail("setup: no class 3 RetryAck after 1000 cycles of flood");

      // The flood runs until each class has had its reads served and the agents have resent
      // granted requests while both classes waited, or until a read has waited twice the
      // bound of the H and S seen so far.
      reserve_io_on = 1;
      reserve_measure();
      while (flood_cycles < most_cycles) begin
        int unsigned grants_before = class_grants(agent_classes);
        int unsigned resends_before = agent_resend_total(agent_classes);
        bit served = flood_cycles >= least_cycles;
        flood_cycle();
        reserve_io_cycle();
        @(posedge vif.clk);
        flood_cycles++;
        if (flood_cycles % 500 == 0) reserve_measure();
        if (reserve_io_waiting(0) && reserve_io_waiting(1)) begin
          both_online++;
          grants_while_both += class_grants(agent_classes) - grants_before;
          resends_while_both += agent_resend_total(agent_classes) - resends_before;
          if (reserve_granted_held()) held_while_both++;
        end
        foreach (reserve_open[k]) begin
          nhn_tb_io_burst burst = reserve_open[k];
          int unsigned reads = 0;
          if (k >= int'(reserve_io_used)) continue;
          foreach (reserve_done[k][n]) if (!reserve_done[k][n].write) reads++;
          if (reads < need) served = 0;
          if (flood_cycles < least_cycles || burst == null || !burst.accepted) continue;
          if (now - burst.accept_cycle > 2 * reserve_io_bound(reserve_io_class[k])) stuck = 1;
        end
        if (held_while_both < 4) served = 0;
        if (served || stuck) break;
      end
      if (stuck) ended = "an I/O burst waited twice the bound";
      else if (flood_cycles >= most_cycles) ended = "at its cycle limit";
      else ended = "every class served";
      $display("RESULT %s flood of %0d cycles ended in cycle %0d, %s", name, flood_cycles, now,
               ended);

      // the agents stop, and the open bursts must still complete
      reserve_io_on = 0;
      foreach (flood_on[a]) flood_on[a] = 0;
      foreach (env.agents[a]) env.agents[a].rspo_busy_pct = 0;
      waited = 0;
      while (!env.idle() || reserve_open[0] != null || reserve_open[1] != null) begin
        if (waited++ > 60000) begin
          fail($sformatf("%s: I/O bursts or agent requests still open 60000 cycles after the flood stopped",
                         name));
          finish_report();
        end
        reserve_io_cycle();
        @(posedge vif.clk);
      end
      wait_cycles(20);
      reserve_measure();
      $display("RESULT %s H %0d S %0d", name, hold_max, retry_stats.resend_max);

      // cycles in which both classes had a read waiting, refused and without a tracker
      foreach (reserve_done[0][i]) begin
        longint unsigned from0 = reserve_done[0][i].accept_cycle + IoRefusedAfter;
        longint unsigned to0 = ar_cycle(reserve_done_line[0][i]) - 6;
        if (reserve_done[0][i].write) continue;
        foreach (reserve_done[1][j]) begin
          longint unsigned from1 = reserve_done[1][j].accept_cycle + IoRefusedAfter;
          longint unsigned to1 = ar_cycle(reserve_done_line[1][j]) - 6;
          longint unsigned from = (from0 > from1) ? from0 : from1;
          longint unsigned to = (to0 < to1) ? to0 : to1;
          if (reserve_done[1][j].write || to <= from) continue;
          both_total += to - from;
          if (to - from > both_longest) both_longest = to - from;
        end
      end
      $display(
          "RESULT %s both classes waiting %0d cycles (%0d seen during the flood), longest %0d, agent CreditGrants %0d, granted resends %0d and cycles with a granted request held %0d in those cycles",
          name, both_total, both_online, both_longest, grants_while_both, resends_while_both,
          held_while_both);
      if (both_total == 0)
        fail($sformatf("%s: case not reached: I/O reads of classes 1 and 2 never waited together",
                       name));
      if (held_while_both == 0)
        fail($sformatf("%s: case not reached: no agent held a granted request while both classes waited",
                       name));

      // each read against J of its class, from its AR handshake, which precedes its refusal
      for (int k = 0; k < int'(reserve_io_used); k++) begin
        int c = int'(reserve_io_class[k]);
        longint unsigned bound = reserve_io_bound(c);
        longint unsigned worst = 0;
        longint unsigned worst_accepted = 0;
        longint unsigned worst_taken = 0;
        int unsigned reads = 0;
        int unsigned writes = 0;
        foreach (reserve_done[k][n]) begin
          longint unsigned taken = ar_cycle(reserve_done_line[k][n]);
          longint unsigned accepted = reserve_done[k][n].accept_cycle;
          if (reserve_done[k][n].write) begin
            writes++;
            continue;
          end
          reads++;
          if (taken == 0 || taken < accepted) begin
            fail($sformatf("%s: class %0d I/O read of line %h has no memory AR after its AR handshake",
                           name, c, reserve_done_line[k][n]));
            continue;
          end
          if (taken - accepted > worst) begin
            worst = taken - accepted;
            worst_accepted = accepted;
            worst_taken = taken;
          end
          if (taken - accepted > bound)
            fail($sformatf("%s: class %0d I/O read accepted in cycle %0d reached memory in cycle %0d, %0d cycles, bound J + 6 = %0d",
                           name, c, accepted, taken, taken - accepted, bound));
        end
        $display(
            "RESULT %s class %0d I/O reads %0d writes %0d, read wait max %0d (AR handshake %0d, memory AR %0d) bound %0d",
            name, c, reads, writes, worst, worst_accepted, worst_taken, bound);
        if (reads == 0) fail($sformatf("%s: no class %0d I/O read", name, c));
        if (mixed && writes == 0) fail($sformatf("%s: no class %0d I/O write", name, c));
      end

      // No port shows when an I/O write takes its tracker, so H is known only with reads.
      if (!mixed) begin
        nhn_tb_txn granted[$] = flood_txns.find(txn) with (txn.retried && txn.done);
        reserve_expect_done(name, granted);
      end

      retry_stats.check_settled(name);
      mem_fixed = 0;
      mem_lat_min = lat_min;
      mem_lat_max = lat_max;
      io_finish();
      expect_no_report(name);
    endtask

    // snoops sent to the agents since reset, none of which the reserve tests expect
    function int unsigned reserve_snoops();
      int unsigned total = 0;
      foreach (env.agents[a]) total += env.agents[a].snp_log.size();
      return total;
    endfunction

    // cycles for which the turn is decided from older tracker counts and demand
    localparam int unsigned TurnLag = 3;

    // whether an I/O read of a class other than c waited without a tracker at some point
    // between from and to, from its AR handshake until 6 cycles before its memory AR
    function bit reserve_other_waited(int c, longint unsigned from, longint unsigned to);
      foreach (reserve_done[k, n]) begin
        longint unsigned taken = ar_cycle(reserve_done_line[k][n]);
        if (int'(reserve_io_class[k]) == c || reserve_done[k][n].write) continue;
        if (reserve_done[k][n].accept_cycle <= to && (taken == 0 || taken - 6 >= from)) return 1;
      end
      return 0;
    endfunction

    // A granted request completes within S + 2H of its CreditGrant, or S + 2H + 2 (K - 1) (H + S)
    // while another short class has the turn. Any cycle in which an I/O read of another class
    // waits without a tracker is taken as such a cycle. H is observed from 6 cycles before each
    // memory AR, so it leaves out the time a request waits in its slot, and it is complete only
    // while every tracker is held by a read that misses, so snoops must not occur.
    function void reserve_expect_done(string name, nhn_tb_txn granted[$]);
      longint unsigned plain = retry_stats.resend_max + 2 * hold_max;
      longint unsigned turn = plain + 2 * (NumClasses - 1) * bound_hs;
      longint unsigned plain_worst = 0;
      longint unsigned turn_worst = 0;
      int unsigned plain_count = 0;
      int unsigned turn_count = 0;
      if (reserve_snoops() != 0)
        fail($sformatf("%s: %0d snoops, so trackers were held by more than the reads that H covers",
                       name, reserve_snoops()));
      foreach (granted[k]) begin
        nhn_tb_txn txn = granted[k];
        longint unsigned given;
        longint unsigned ack;
        longint unsigned took;
        bit under_turn;
        if (!txn.done || !retry_stats.grant_of_resend.exists(txn.agent) ||
            !retry_stats.grant_of_resend[txn.agent].exists(txn.send_cycle)) begin
          fail($sformatf("%s: agent %0d txn %0d line %h: resend without a matching CreditGrant",
                         name, txn.agent, txn.id, txn.line));
          continue;
        end
        given = retry_stats.grant_of_resend[txn.agent][txn.send_cycle];
        ack = ack_cycle(txn);
        if (ack == 0) begin
          fail($sformatf("%s: agent %0d txn %0d line %h: no CompAck", name, txn.agent, txn.id,
                         txn.line));
          continue;
        end
        took = ack - given;
        under_turn = reserve_other_waited(int'(txn.qos), given - TurnLag, ack);
        if (under_turn) begin
          turn_count++;
          if (took > turn_worst) turn_worst = took;
        end else begin
          plain_count++;
          if (took > plain_worst) plain_worst = took;
        end
        if (took > (under_turn ? turn : plain))
          fail($sformatf("%s: agent %0d class %0d read of line %h granted in cycle %0d completed in cycle %0d, %0d cycles, bound %0d%s",
                         name, txn.agent, txn.qos, txn.line, given, ack, took,
                         under_turn ? turn : plain,
                         under_turn ? " while another class waited" : ""));
      end
      $display(
          "RESULT %s granted completion: %0d alone, longest %0d bound S + 2H = %0d; %0d while another class waited, longest %0d bound S + 2H + 2(K-1)(H+S) = %0d",
          name, plain_count, plain_worst, plain, turn_count, turn_worst, turn);
      if (turn_count == 0)
        fail($sformatf("%s: case not reached: no granted request was open while an I/O read of another class waited",
                       name));
    endfunction

    // Port view of class k of the I/O classes at cycle t: short while one of its reads has
    // waited long enough to have been refused and none of its reads holds a tracker.
    function bit reserve_short_at(int k, longint unsigned t);
      bit waiting = 0;
      foreach (reserve_done[k][n]) begin
        longint unsigned taken = ar_cycle(reserve_done_line[k][n]);
        if (reserve_done[k][n].write) continue;
        if (taken != 0 && taken - 6 <= t && reserve_done[k][n].done_cycle >= t) return 0;
        if (reserve_done[k][n].accept_cycle + IoRefusedAfter <= t && (taken == 0 || taken - 6 > t))
          waiting = 1;
      end
      return waiting;
    endfunction

    function int unsigned reserve_short_throughout(longint unsigned from, longint unsigned to);
      int unsigned total = 0;
      for (int k = 0; k < int'(reserve_io_used); k++) begin
        bit short_all = 1;
        for (longint unsigned t = from; t <= to; t++) begin
          if (!reserve_short_at(k, t)) begin
            short_all = 0;
            break;
          end
        end
        if (short_all) total++;
      end
      return total;
    endfunction

    // one take of the circulating tracker, seen at the memory AR of the request that took it
    typedef struct {
      longint unsigned cycle;
      longint unsigned ended;
      int qos;
      string who;
    } reserve_take_t;

    // cycles before a free in which the turn must already have been decided, which covers
    // TurnLag and the steps from a CompAck or last R beat to the free inside the home
    localparam int unsigned TurnMargin = 16;
    localparam int unsigned OneFreeReads = 3;
    localparam int unsigned StallLimit = 5000;

    // Every tracker outside the eviction reserve is held by a class 3 read whose CompAck waits,
    // and the other agents hold granted class 3 resends in their REQ slots. I/O reads of
    // classes 0, 1 and 2, which reserve one tracker each, are then refused, each class keeping
    // one read waiting until it has had OneFreeReads. One held tracker is freed, and from then
    // on that tracker is the only one that frees, each time its holder ends. With three I/O
    // classes two stay short while the third holds the tracker, so every free after the first
    // falls in a turn and the takers must follow the class order. The agents' CompAcks are not
    // held, so the run's H stays that of the pins.
    task test_io_reserve_one_free(string name);
      int pinner = 0;
      int unsigned tag = 37;
      class_t agent_class = class_t'(3);
      nhn_tb_txn pins[$];
      nhn_tb_txn resends[$];
      int unsigned waited;
      bit ready;
      longint unsigned released;
      longint unsigned stalled = 0;
      longint unsigned progress;
      int unsigned ar_seen;
      int unsigned checked = 0;
      int unsigned stable = 0;
      int unsigned wrong = 0;
      string order = "";
      reserve_take_t takes[$];

      reserve_io_class = '{class_t'(0), class_t'(1), class_t'(2)};
      reserve_io_used = 3;
      retry_setup(name);
      mark_errors();
      foreach (reserve_done[k]) begin
        reserve_open[k] = null;
        reserve_done[k].delete();
        reserve_done_line[k].delete();
      end
      reserve_agent_hold = 0;
      reserve_hold_seen.delete();
      flood_txns.delete();

      // every tracker outside the eviction reserve held by its CompAck
      env.agents[pinner].hold_ack = 1;
      for (int k = 0; k < int'(NumTrackers - EvictReserve); k++)
        pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(1500 + k, tag), agent_class));
      foreach (pins[k]) wait_done(pins[k]);
      retry_stats.mark_free();
      wait_cycles(20);
      if (retry_stats.free_min != EvictReserve)
        fail($sformatf("setup: %0d trackers free, expected the eviction reserve %0d",
                       retry_stats.free_min, EvictReserve));
      foreach (pins[k]) if (pins[k].retried) fail($sformatf("setup: pin %0d was retried", k));

      // the other agents refused, granted and resent in every REQ slot
      for (int a = 0; a < NumAgents; a++) begin
        if (a == pinner) continue;
        for (int j = 0; j < int'(ReqCredits); j++)
          resends.push_back(issue(a, REQ_READ_SHARED, line_at(1600 + ReqCredits * a + j, tag),
                                  agent_class));
      end
      waited = 0;
      forever begin
        ready = 1;
        foreach (resends[k]) if (!(resends[k].granted && resends[k].sent)) ready = 0;
        if (ready) break;
        if (waited++ > 4000) begin
          fail("setup: the class 3 reads were not all refused, granted and resent within 4000 cycles");
          finish_report();
        end
        @(posedge vif.clk);
      end
      wait_cycles(50);
      foreach (resends[k]) begin
        if (resends[k].done || ar_cycle(resends[k].line) != 0)
          fail($sformatf("setup: agent %0d granted read of line %h took a tracker while none was free",
                         resends[k].agent, resends[k].line));
      end

      // one I/O read of each class, refused
      for (int k = 0; k < int'(reserve_io_used); k++) one_free_read(k);
      waited = 0;
      forever begin
        ready = 1;
        foreach (reserve_done[k, j]) if (!reserve_done[k][j].accepted) ready = 0;
        if (ready) break;
        if (waited++ > 2000) begin
          fail("setup: the I/O reads were not all taken by the port within 2000 cycles");
          finish_report();
        end
        @(posedge vif.clk);
      end
      wait_cycles(IoRefusedAfter + 100);
      foreach (reserve_done[k, j]) begin
        if (ar_cycle(reserve_done_line[k][j]) != 0)
          fail($sformatf("setup: class %0d I/O read of line %h took a tracker while none was free",
                         reserve_io_class[k], reserve_done_line[k][j]));
      end

      // One held tracker is freed. A class whose waiting read has taken the tracker gets its
      // next read at once, so that it is refused and waiting by the time the tracker frees. If
      // nothing takes a tracker for StallLimit cycles, the other held trackers are freed too so
      // that the run ends, and only the takes before that count for the turn.
      released = now + 1;
      env.agents[pinner].ack_release[pins[0].trk] = released;
      waited = 0;
      progress = now;
      ar_seen = mem_ar_count;
      forever begin
        ready = 1;
        for (int k = 0; k < int'(reserve_io_used); k++) begin
          bit open = 0;
          foreach (reserve_done[k][j]) begin
            if (ar_cycle(reserve_done_line[k][j]) == 0) open = 1;
            if (!reserve_done[k][j].done) ready = 0;
          end
          if (!open && reserve_done[k].size() < OneFreeReads) begin
            one_free_read(k);
            ready = 0;
          end
        end
        foreach (resends[k]) if (!resends[k].done) ready = 0;
        if (ready) break;
        if (mem_ar_count != ar_seen) begin
          ar_seen = mem_ar_count;
          progress = now;
        end
        if (stalled == 0 && now - progress > StallLimit) begin
          stalled = now;
          fail($sformatf("%s: no request took the freed tracker for %0d cycles from cycle %0d while I/O reads or granted reads waited",
                         name, StallLimit, progress));
          env.agents[pinner].hold_ack = 0;
        end
        if (waited++ > 60000) begin
          fail("the I/O reads and granted reads were not all complete 60000 cycles after one tracker was freed");
          finish_report();
        end
        @(posedge vif.clk);
      end
      env.agents[pinner].hold_ack = 0;
      wait_quiet(20000);
      env.agents[pinner].ack_release.delete();
      wait_cycles(20);

      // every take of the freed tracker, in order of memory AR
      foreach (reserve_done[k, j])
        takes.push_back('{ar_cycle(reserve_done_line[k][j]), reserve_done[k][j].done_cycle,
                          int'(reserve_io_class[k]),
                          $sformatf("class %0d I/O read %0d", reserve_io_class[k], j)});
      foreach (resends[k])
        takes.push_back('{ar_cycle(resends[k].line), ack_cycle(resends[k]), int'(agent_class),
                          $sformatf("agent %0d class %0d read", resends[k].agent, agent_class)});
      takes.sort(take) with (take.cycle);
      if (stalled != 0) takes = takes.find(take) with (take.cycle < stalled);
      foreach (takes[n]) begin
        if (takes[n].cycle == 0 || takes[n].ended == 0) begin
          fail($sformatf("%s: the %s has no memory AR or no end", name, takes[n].who));
          finish_report();
        end
        if (n < 16)
          order = {order, (n == 0) ? "" : ", ", $sformatf("%0d:%0d", takes[n].qos, takes[n].cycle)};
      end
      $display("RESULT %s tracker freed in cycle %0d, then taken by class:memory AR %s", name,
               released, order);

      // The tracker circulates alone, so each take follows the end of the one before.
      for (int n = 1; n < takes.size(); n++) begin
        if (takes[n].cycle + TurnMargin < takes[n-1].ended)
          fail($sformatf("%s: the %s took a tracker in cycle %0d while the %s still held the freed one until cycle %0d",
                         name, takes[n].who, takes[n].cycle, takes[n-1].who, takes[n-1].ended));
      end

      // A take is decided in a turn when two I/O classes were short from before the tracker
      // freed until it was taken. After a take in a turn the turn passes to the next class in
      // class order that takes part, and that class takes the next tracker if it too is
      // decided in a turn.
      for (int n = 0; n < takes.size(); n++) begin
        longint unsigned freed = (n == 0) ? released : takes[n-1].ended;
        longint unsigned from;
        if (freed > takes[n].cycle - 6) freed = takes[n].cycle - 6;
        from = freed - TurnMargin;
        if (reserve_short_throughout(from, takes[n].cycle - 7) < 2) continue;
        stable++;
        if (n == 0 || !one_free_in_turn(takes, n - 1, released)) continue;
        begin
          int expected = one_free_next(takes[n-1].qos, takes[n-1].cycle, resends);
          checked++;
          if (takes[n].qos != expected && wrong++ < 4)
            fail($sformatf("%s: the tracker freed in cycle %0d went to the %s (memory AR in cycle %0d), but class %0d had the turn after the %s took a tracker in cycle %0d",
                           name, freed, takes[n].who, takes[n].cycle, expected, takes[n-1].who,
                           takes[n-1].cycle));
        end
      end
      $display("RESULT %s takes %0d, decided in a turn %0d, checked against the turn order %0d, out of turn %0d",
               name, takes.size(), stable, checked, wrong);
      if (wrong > 4)
        fail($sformatf("%s: %0d takes out of turn in all", name, wrong));
      if (wrong == 0 && checked < 2 * NumClasses)
        fail($sformatf("%s: case not reached: only %0d takes in a turn followed a take in a turn",
                       name, checked));

      // H and S of the run, then the I/O and granted bounds
      foreach (pins[k]) flood_txns.push_back(pins[k]);
      foreach (resends[k]) flood_txns.push_back(resends[k]);
      reserve_measure();
      $display("RESULT %s H %0d S %0d", name, hold_max, retry_stats.resend_max);
      for (int k = 0; k < int'(reserve_io_used); k++) begin
        int c = int'(reserve_io_class[k]);
        longint unsigned bound = reserve_io_bound(c);
        longint unsigned worst = 0;
        foreach (reserve_done[k][j]) begin
          longint unsigned taken = ar_cycle(reserve_done_line[k][j]);
          longint unsigned accepted = reserve_done[k][j].accept_cycle;
          if (taken - accepted > worst) worst = taken - accepted;
          if (taken - accepted > bound)
            fail($sformatf("%s: class %0d I/O read accepted in cycle %0d reached memory in cycle %0d, %0d cycles, bound J + 6 = %0d",
                           name, c, accepted, taken, taken - accepted, bound));
        end
        $display("RESULT %s class %0d I/O reads %0d, longest from AR handshake to memory AR %0d, bound J + 6 = %0d",
                 name, c, reserve_done[k].size(), worst, bound);
      end
      reserve_expect_done(name, resends);

      retry_stats.check_settled(name);
      io_finish();
      expect_no_report(name);
    endtask

    // the next one-line read of I/O class k, on a fresh line and ID
    function void one_free_read(int k);
      int c = int'(reserve_io_class[k]);
      int j = reserve_done[k].size();
      line_t line = line_at(1700 + NumClasses * j + c, 37);
      reserve_done[k].push_back(io_send(0, io_id_t'(NumClasses * j + c), line_addr(line), 4, 4,
                                        BurstIncr, 4'(NumClasses * c)));
      reserve_done_line[k].push_back(line);
    endfunction

    // whether take n was itself decided in a turn
    function bit one_free_in_turn(reserve_take_t takes[$], int n, longint unsigned released);
      longint unsigned freed = (n == 0) ? released : takes[n-1].ended;
      if (freed > takes[n].cycle - 6) freed = takes[n].cycle - 6;
      return reserve_short_throughout(freed - TurnMargin, takes[n].cycle - 7) >= 2;
    endfunction

    // The class that has the turn once class c has taken a tracker in its turn in cycle t: the
    // next class in class order that is short or has a granted request waiting in its slots.
    function int one_free_next(int c, longint unsigned t, nhn_tb_txn resends[$]);
      for (int step = 1; step < int'(NumClasses); step++) begin
        int next = (c + step) % NumClasses;
        for (int k = 0; k < int'(reserve_io_used); k++)
          if (int'(reserve_io_class[k]) == next && reserve_short_at(k, t)) return next;
        foreach (resends[n]) begin
          if (int'(resends[n].qos) == next && resends[n].send_cycle <= t &&
              ar_cycle(resends[n].line) > t)
            return next;
        end
      end
      return c;
    endfunction
