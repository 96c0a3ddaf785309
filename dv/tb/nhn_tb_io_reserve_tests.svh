    function bit is_io_reserve_test(string name);
      return name inside {"io_reserve_two_classes", "random_io_reserve"};
    endfunction

    function int unsigned io_reserve_cycle_limit(string name);
      return 300000;
    endfunction

    task run_io_reserve_test(string name, output bit found);
      found = 1;
      case (name)
        "io_reserve_two_classes": test_io_reserve_two_classes(name, 0);
        "random_io_reserve": test_io_reserve_two_classes(name, 1);
        default: found = 0;
      endcase
    endtask

    // I/O bursts of two reserved classes, one line and one burst open per class at a time,
    // reads only or mixed with full-line and partial writes
    class_t reserve_io_class[2];
    bit reserve_mixed;
    nhn_tb_io_burst reserve_open[2];
    line_t reserve_open_line[2];
    nhn_tb_io_burst reserve_done[2][$];
    line_t reserve_done_line[2][$];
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
    // handshake until 6 cycles before its memory AR. An unloaded read reaches its memory AR
    // well inside this time, so a read that is still waiting has been refused a tracker.
    localparam int unsigned IoRefusedAfter = 64;

    function void reserve_io_cycle();
      foreach (reserve_open[k]) begin
        if (reserve_open[k] != null && reserve_open[k].done) begin
          reserve_done[k].push_back(reserve_open[k]);
          reserve_done_line[k].push_back(reserve_open_line[k]);
          reserve_open[k] = null;
        end
        if (!reserve_io_on || reserve_open[k] != null) continue;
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
    // memory AR within J of its class. The specification states J only while at most one
    // class is short with I/O requests as its only demand, so these tests hold the design to
    // J in exactly the case that it leaves open.
    task test_io_reserve_two_classes(string name, bit mixed);
      bit agent_classes[NumClasses] = '{mixed, 0, 0, 1};
      retry_cfg_t cfg = retry_defaults();
      int unsigned need = IoReqCredits;
      int unsigned least_cycles = mixed ? 12000 : 4000;
      int unsigned most_cycles = 120000;
      int unsigned flood_cycles = 0;
      longint unsigned both_online = 0;
      int unsigned grants_while_both = 0;
      int unsigned resends_while_both = 0;
      longint unsigned both_total = 0;
      longint unsigned both_longest = 0;
      bit stuck = 0;
      string ended;
      int unsigned waited;
      int unsigned lat_min = mem_lat_min;
      int unsigned lat_max = mem_lat_max;

      reserve_io_class = '{class_t'(1), class_t'(2)};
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
        end
        foreach (reserve_open[k]) begin
          nhn_tb_io_burst burst = reserve_open[k];
          int unsigned reads = 0;
          foreach (reserve_done[k][n]) if (!reserve_done[k][n].write) reads++;
          if (reads < need) served = 0;
          if (flood_cycles < least_cycles || burst == null || !burst.accepted) continue;
          if (now - burst.accept_cycle > 2 * reserve_io_bound(reserve_io_class[k])) stuck = 1;
        end
        if (resends_while_both < 4) served = 0;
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
          "RESULT %s both classes waiting %0d cycles (%0d seen during the flood), longest %0d, agent CreditGrants %0d and granted resends %0d in those cycles",
          name, both_total, both_online, both_longest, grants_while_both, resends_while_both);
      if (both_total == 0)
        fail($sformatf("%s: case not reached: I/O reads of classes 1 and 2 never waited together",
                       name));
      if (resends_while_both == 0)
        fail($sformatf("%s: case not reached: no granted agent resend while both classes waited",
                       name));

      // each read against J of its class, from its AR handshake, which precedes its refusal
      foreach (reserve_done[k]) begin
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

      retry_stats.check_settled(name);
      mem_fixed = 0;
      mem_lat_min = lat_min;
      mem_lat_max = lat_max;
      io_finish();
      expect_no_report(name);
    endtask
