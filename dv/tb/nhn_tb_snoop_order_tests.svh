    nhn_tb_txn stored_by_line[line_t];

    // A ReadUnique from agent 0, sent alone so that it takes the lowest free tracker. Its data
    // is forwarded by the holder, so it needs no data buffer, of which the small build has six.
    task store_snoop(line_t line);
      nhn_tb_txn txn = issue(0, REQ_READ_UNIQUE, line);
      wait_sent(txn);
      wait_cycles(30);
      stored_by_line[line] = txn;
    endtask

    // the agent sinks exactly one snoop, which returns one SNP credit
    task release_one_snoop(int a);
      @(negedge vif.clk);
      env.agents[a].hold_snp = 0;
      @(negedge vif.clk);
      env.agents[a].hold_snp = 1;
    endtask

    // The freed credit brings the next stored snoop before the freed tracker is taken again, so
    // the new request finds the port without a credit and its snoop is stored too.
    task release_and_refill(int a, line_t line);
      line_t head;
      int unsigned seen = env.agents[a].snp_log.size();
      int unsigned waited = 0;
      if (env.agents[a].snp_q.size() == 0 ||
          !stored_by_line.exists(env.agents[a].snp_q[0].line)) begin
        fail($sformatf("setup: agent %0d holds none of the test's snoops", a));
        finish_report();
      end
      head = env.agents[a].snp_q[0].line;
      release_one_snoop(a);
      wait_done(stored_by_line[head]);
      while (env.agents[a].snp_log.size() == seen) begin
        if (waited++ > 2000) begin
          fail($sformatf("agent %0d received no stored snoop after returning a credit", a));
          finish_report();
        end
        @(posedge vif.clk);
      end
      store_snoop(line);
    endtask

    // stored lines in the order in which agent a received their snoops
    function void arrivals(int a, line_t stored[$], output line_t order[$]);
      order.delete();
      foreach (env.agents[a].snp_log[k]) begin
        line_t line = env.agents[a].snp_log[k].flit.line;
        foreach (stored[i]) if (stored[i] == line) order.push_back(line);
      end
    endfunction

    function trk_t arrival_trk(int a, line_t line);
      foreach (env.agents[a].snp_log[k])
        if (env.agents[a].snp_log[k].flit.line == line) return env.agents[a].snp_log[k].flit.trk;
      return '0;
    endfunction

    // Trackers 0 to 6 keep storing snoops for agent 2 while tracker 7 waits for it. Each time
    // port 2 frees, a stored snoop for agent 3 from a higher tracker has just been picked.
    task test_snp_port_store_order();
      int slow = 2;
      int other = 3;
      int unsigned slots = env.agents[slow].snp_slots;
      int unsigned rounds = 24;
      line_t slow_lines[$];
      line_t other_lines[$];
      line_t slow_stored[$];
      line_t other_stored[$];
      line_t order[$];
      line_t waiting;
      nhn_tb_txn txn;
      int next_slow = 0;
      int next_other = 0;
      int ahead = 0;
      wait_init();

      for (int k = 0; k < int'(slots) + 4 + int'(rounds); k++) begin
        slow_lines.push_back(line_at(200 + k, 5));
        other_lines.push_back(line_at(400 + k, 5));
      end
      foreach (slow_lines[k]) void'(issue(slow, REQ_READ_SHARED, slow_lines[k]));
      foreach (other_lines[k]) void'(issue(other, REQ_READ_SHARED, other_lines[k]));
      wait_quiet(20000);

      // trackers 0 and 1 wait for CompAcks that agent 1 holds back
      env.agents[1].hold_ack = 1;
      for (int k = 0; k < 2; k++) run(1, REQ_READ_SHARED, line_at(600 + k, 5), txn);
      env.agents[slow].hold_snp = 1;
      env.agents[other].hold_snp = 1;

      // trackers 2 to 5 use up the SNP credits of agent 2, and 6 and 7 are stored
      for (int k = 0; k < int'(slots) + 2; k++) begin
        if (k >= int'(slots)) slow_stored.push_back(slow_lines[next_slow]);
        store_snoop(slow_lines[next_slow++]);
      end
      waiting = slow_stored[$];

      // trackers 8 to 11 use up the credits of agent 3, and 12 to 14 are stored
      for (int k = 0; k < int'(slots) + 3; k++) begin
        if (k >= int'(slots)) other_stored.push_back(other_lines[next_other]);
        store_snoop(other_lines[next_other++]);
      end

      // trackers 0 and 1 free and store snoops for agent 2 behind tracker 7
      env.agents[1].hold_ack = 0;
      wait_cycles(100);
      for (int k = 0; k < 2; k++) begin
        slow_stored.push_back(slow_lines[next_slow]);
        store_snoop(slow_lines[next_slow++]);
      end

      for (int unsigned round = 0; round < rounds; round++) begin
        other_stored.push_back(other_lines[next_other]);
        release_and_refill(other, other_lines[next_other++]);
        slow_stored.push_back(slow_lines[next_slow]);
        release_and_refill(slow, slow_lines[next_slow++]);
      end
      finish_traffic();

      // the scenario: every refill stored while the snoop waited used a lower tracker
      foreach (slow_stored[k]) begin
        if (k >= 2 && stored_by_line[slow_stored[k]].send_cycle < first_snoop(slow, waiting, 0) &&
            arrival_trk(slow, slow_stored[k]) >= arrival_trk(slow, waiting))
          fail($sformatf("setup: refill %0d for agent %0d took tracker %0d, not below tracker %0d",
                         k, slow, arrival_trk(slow, slow_stored[k]), arrival_trk(slow, waiting)));
      end
      if (stored_by_line[slow_stored[2]].send_cycle > first_snoop(slow, waiting, 0))
        fail($sformatf("setup: no refill for agent %0d was stored while tracker %0d waited", slow,
                       arrival_trk(slow, waiting)));

      // stored snoops reach each agent in the order they were stored
      arrivals(slow, slow_stored, order);
      foreach (order[k]) begin
        if (order[k] == waiting) break;
        ahead++;
      end
      if (ahead > NumTrackers - 1)
        fail($sformatf("%0d stored snoops reached agent %0d ahead of tracker %0d, at most %0d",
                       ahead, slow, arrival_trk(slow, waiting), NumTrackers - 1));
      foreach (order[k]) begin
        if (order[k] != slow_stored[k]) begin
          fail($sformatf("agent %0d received tracker %0d as stored snoop %0d, expected tracker %0d",
                         slow, arrival_trk(slow, order[k]), k, arrival_trk(slow, slow_stored[k])));
          break;
        end
      end
      arrivals(other, other_stored, order);
      foreach (order[k]) begin
        if (order[k] != other_stored[k]) begin
          fail($sformatf("agent %0d received tracker %0d as stored snoop %0d, expected tracker %0d",
                         other, arrival_trk(other, order[k]), k,
                         arrival_trk(other, other_stored[k])));
          break;
        end
      end
    endtask

    // peeks at the error reports inside the home
    task test_err_not_snooped_reused();
      nhn_tb_txn txn;
      nhn_tb_txn reused;
      nhn_tb_txn fresh;
      line_t snooped_line = line_at(50, 3);
      line_t reused_line = line_at(51, 3);
      line_t fresh_line = line_at(52, 3);
      trk_t snoop_trk;
      wait_init();

      // a tracker snoops agent 0, completes and is taken by a ReadShared miss
      run(0, REQ_READ_SHARED, snooped_line, txn);
      wait_quiet(2000);
      run(1, REQ_READ_UNIQUE, snooped_line, txn);
      wait_quiet(2000);
      snoop_trk = arrival_trk(0, snooped_line);
      mark_errors();
      env.agents[2].hold_ack = 1;
      run(2, REQ_READ_SHARED, reused_line, reused);
      if (reused.trk != snoop_trk)
        fail($sformatf("setup: the ReadShared took tracker %0d, not the snooping tracker %0d",
                       reused.trk, snoop_trk));

      env.agents[3].inject_rspi(rspi(RSPI_SNP_RESP, reused.trk), 0);
      wait_raw_sent(3);
      wait_reports(200);
      expect_report("SnpResp to a reused tracker", ERR_NOT_SNOOPED, 3, ADDR_EXACT,
                    {reused_line, LineOffW'(0)});

      // a tracker that has never snooped
      env.agents[3].hold_ack = 1;
      run(3, REQ_READ_SHARED, fresh_line, fresh);
      foreach (env.agents[a])
        foreach (env.agents[a].snp_log[k])
          if (env.agents[a].snp_log[k].flit.trk == fresh.trk)
            fail($sformatf("setup: tracker %0d has snooped before", fresh.trk));
      env.agents[1].inject_rspi(rspi(RSPI_SNP_RESP, fresh.trk), 0);
      wait_raw_sent(1);
      wait_reports(200);
      expect_report("SnpResp to a tracker that never snooped", ERR_NOT_SNOOPED, 1, ADDR_EXACT,
                    {fresh_line, LineOffW'(0)});

      env.agents[2].hold_ack = 0;
      env.agents[3].hold_ack = 0;
      finish_traffic();
      expect_no_report("traffic after stray SnpResps");
    endtask
