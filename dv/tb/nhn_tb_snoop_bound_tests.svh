    // snoops to the agent that left after the decision and before the snoop itself
    function int unsigned snoops_ahead(int a, longint unsigned decided, longint unsigned sent);
      int unsigned count = 0;
      foreach (env.agents[a].snp_log[k]) begin
        longint unsigned cycle = env.agents[a].snp_log[k].cycle;
        if (cycle >= decided && cycle < sent) count++;
      end
      return count;
    endfunction

    // Two agents offer one SNP slot each and return it slowly, the second about three times
    // as often as the first, while MakeUnique requests from the other agents keep most
    // trackers waiting for them. Every line is also held by a prompt agent, whose copy of the
    // snoop leaves no earlier than the home decides it.
    task test_stored_snoop_starvation();
      int prompt = 0;
      int slow[2] = '{1, 2};
      int unsigned busy_pct[2] = '{97, 90};
      int unsigned quota[2];
      int unsigned count[2];
      int requesters[$];
      line_t lines[2][$];
      nhn_tb_txn txns[2][$];
      nhn_tb_txn setup[$];
      longint unsigned decided[2][$];
      longint unsigned sent[2][$];
      int unsigned worst[2] = '{0, 0};
      longint unsigned longest[2] = '{0, 0};
      int next_line[2] = '{0, 0};
      int next_requester = 0;
      int unsigned stored = 0;
      int unsigned crowd = 0;
      int unsigned waited = 0;
      longint unsigned start;

      quota[0] = (NumTrackers - EvictReserve) * 2 / 3;
      quota[1] = NumTrackers - EvictReserve - 1 - quota[0];
      count[0] = (NumAgents > 4) ? 160 : 120;
      count[1] = 4 * count[0];
      // An agent offers its slots only after a reset, so the home is reset again.
      foreach (slow[i]) env.agents[slow[i]].snp_slots = 1;
      reset_home(10);
      wait_init();
      mark_errors();
      for (int a = 0; a < NumAgents; a++)
        if (a != prompt && a != slow[0] && a != slow[1]) requesters.push_back(a);

      // each line held in S by one slow agent and the prompt agent
      foreach (slow[i]) begin
        for (int k = 0; k < int'(count[i]); k++) begin
          lines[i].push_back(line_at(300 + k + i * count[0], 71));
          setup.push_back(issue(slow[i], REQ_READ_SHARED, lines[i][k]));
        end
      end
      foreach (setup[k]) wait_done(setup[k], 20000);
      setup.delete();
      foreach (lines[i, k]) setup.push_back(issue(prompt, REQ_READ_SHARED, lines[i][k]));
      foreach (setup[k]) wait_done(setup[k], 20000);
      foreach (lines[i, k]) begin
        expect_state(slow[i], lines[i][k], CS_S, "setup");
        expect_state(prompt, lines[i][k], CS_S, "setup");
      end

      // each slow agent keeps its quota of MakeUnique requests open
      foreach (slow[i]) env.agents[slow[i]].snp_busy_pct = busy_pct[i];
      start = now;
      while (next_line[0] < int'(count[0])) begin
        foreach (slow[i]) begin
          int unsigned open = 0;
          foreach (txns[i][n]) if (!txns[i][n].done) open++;
          while (open < quota[i] && next_line[i] < int'(count[i])) begin
            txns[i].push_back(issue(requesters[next_requester], REQ_MAKE_UNIQUE,
                                    lines[i][next_line[i]]));
            next_requester = (next_requester + 1) % requesters.size();
            next_line[i]++;
            open++;
          end
        end
        if (waited++ > 30000) begin
          fail("MakeUnique requests still open after 30000 cycles");
          finish_report();
        end
        @(posedge vif.clk);
      end
      foreach (txns[i, k]) wait_done(txns[i][k], 30000);
      foreach (slow[i]) env.agents[slow[i]].snp_busy_pct = 0;

      foreach (txns[i, k]) begin
        line_t line = txns[i][k].line;
        int unsigned ahead;
        decided[i].push_back(first_snoop(prompt, line, start));
        sent[i].push_back(first_snoop(slow[i], line, start));
        if (decided[i][k] == 0 || sent[i][k] == 0) begin
          fail($sformatf("line %h: the prompt agent or agent %0d was not snooped", line, slow[i]));
          continue;
        end
        if (sent[i][k] <= decided[i][k]) continue;
        stored++;
        ahead = snoops_ahead(slow[i], decided[i][k], sent[i][k]);
        if (ahead > worst[i]) worst[i] = ahead;
        if (sent[i][k] - decided[i][k] > longest[i]) longest[i] = sent[i][k] - decided[i][k];
        if (ahead > NumTrackers - 1)
          fail($sformatf("snoop of line %h to agent %0d passed by %0d other snoops to the agent, bound %0d",
                         line, slow[i], ahead, NumTrackers - 1));
      end

      // the case needs many stored snoops waiting at once
      foreach (decided[i, k]) begin
        int unsigned together = 0;
        if (sent[i][k] <= decided[i][k]) continue;
        foreach (decided[j, n]) begin
          if (decided[j][n] <= decided[i][k] && sent[j][n] > decided[i][k]) together++;
        end
        if (together > crowd) crowd = together;
      end
      foreach (slow[i])
        $display("RESULT stored_snoop_starvation agent %0d most snoops ahead %0d bound %0d, longest wait %0d cycles",
                 slow[i], worst[i], NumTrackers - 1, longest[i]);
      $display("RESULT stored_snoop_starvation %0d of %0d snoops stored, at most %0d waiting at once",
               stored, count[0] + count[1], crowd);
      if (crowd < NumTrackers / 2)
        fail($sformatf("case not reached: at most %0d stored snoops waited at once", crowd));

      finish_traffic();
      expect_no_report("stored snoops to slow agents");
    endtask

    // The named tracker is live. It serves a request that sent no snoop, first before it ever
    // snooped and then after it snooped another line, and last a request whose snoop to another
    // agent is still unanswered.
    task test_err_not_snooped_address();
      nhn_tb_txn txn;
      int snooped = 1;
      int stray = 2;
      line_t first_line = line_at(1700, 'h155_aaaa);
      line_t snoop_line = line_at(1701, 'h0aa_5555);
      line_t reused_line = line_at(1702, 'h1c3_0f0f);
      line_t owed_line = line_at(1703, 'h03c_3c3c);
      trk_t snoop_trk;
      wait_init();
      mark_errors();
      stray_response(first_line, stray, -1, -1, "tracker that never snooped");

      run(snooped, REQ_READ_SHARED, snoop_line, txn);
      mark_snoops(snoop_line);
      run(0, REQ_READ_UNIQUE, snoop_line, txn);
      expect_snoops(snoop_line, mask(snooped), "setup");
      snoop_trk = env.agents[snooped].snp_log[$].flit.trk;
      wait_quiet(2000);
      wait_cycles(20);
      stray_response(reused_line, stray, -1, int'(snoop_trk), "tracker reused after a snoop");

      run(snooped, REQ_READ_SHARED, owed_line, txn);
      stray_response(owed_line, stray, snooped, -1, "tracker with a snoop owed by another agent");

      finish_traffic();
      expect_no_report("responses to trackers that did not snoop the agent");
    endtask

    // With a holder given, agent 0 reads the line for ownership and the holder sits on the snoop.
    task stray_response(line_t line, int stray, int holder, int expect_trk, string what);
      nhn_tb_txn txn;
      addr_t addr = {line, LineOffW'(0)};
      apb_data_t status = '0;
      trk_t trk;
      apb_write(RegErrStatus, 32'h1);
      env.agents[0].hold_ack = 1;
      if (holder >= 0) begin
        env.agents[holder].hold_snp = 1;
        txn = issue(0, REQ_READ_UNIQUE, line);
        wait_snoop(holder, line);
        foreach (env.agents[holder].snp_q[k])
          if (env.agents[holder].snp_q[k].line == line) trk = env.agents[holder].snp_q[k].trk;
      end else begin
        txn = issue(0, REQ_READ_SHARED, line);
        wait_done(txn);
        trk = txn.trk;
      end
      if (expect_trk >= 0 && int'(trk) != expect_trk)
        fail($sformatf("setup: %s: the read took tracker %0d, not tracker %0d", what, trk,
                       expect_trk));

      env.agents[stray].inject_rspi(rspi(RSPI_SNP_RESP, trk), 0);
      wait_raw_sent(stray);
      wait_reports(200);
      expect_report(what, ERR_NOT_SNOOPED, stray, ADDR_EXACT, addr);
      status[0] = 1'b1;
      status[7:4] = 4'(ERR_NOT_SNOOPED);
      status[12:8] = 5'(stray);
      apb_expect(RegErrStatus, status, 32'h0000_1ff3, {what, ", ERR_STATUS"});
      apb_expect(RegErrAddrLo, addr[31:0], '1, {what, ", ERR_ADDR_LO"});
      apb_expect(RegErrAddrHi, 32'(addr[AddrW-1:32]), '1, {what, ", ERR_ADDR_HI"});

      if (holder >= 0) env.agents[holder].hold_snp = 0;
      env.agents[0].hold_ack = 0;
      wait_done(txn);
      wait_quiet(2000);
      apb_write(RegErrStatus, 32'h1);
    endtask
