    function bit is_stored_snoop_test(string name);
      return name inside {"unique_read_stored_snoop", "unique_read_credit_free",
                          "unique_fwd_stored_snoop", "unique_read_message_passing"};
    endfunction

    task run_stored_snoop_test(string name, output bit found);
      found = 1;
      case (name)
        "unique_read_stored_snoop": test_unique_read_stored_snoop();
        "unique_read_credit_free": test_unique_read_credit_free();
        "unique_fwd_stored_snoop": test_unique_fwd_stored_snoop();
        "unique_read_message_passing": test_unique_read_message_passing();
        default: found = 0;
      endcase
    endtask

    localparam int unsigned StoredSnoopDelay = 400;

    // the holder alone keeps the line in S and the home's entry is S, with memory current
    task hold_shared(int holder, int cleaner, line_t line);
      nhn_tb_txn txn;
      run(holder, REQ_READ_SHARED, line, txn);
      run(cleaner, REQ_CLEAN_SHARED, line, txn);
      expect_state(holder, line, CS_S, "setup of S");
    endtask

    // The holder takes every snoop late, and the requester's ReadShared of count other lines that
    // the holder has in E sends it one SnpShared each. The holder offers snp_slots credits, so
    // the snoops beyond them wait in the home.
    task take_snoop_credits(int holder, int requester, int unsigned set, int unsigned count,
                            output nhn_tb_txn fills[$]);
      nhn_tb_txn txn;
      int unsigned arrived = 0;
      int unsigned waited = 0;
      int unsigned slots = env.agents[holder].snp_slots;
      fills.delete();
      for (int unsigned k = 0; k < count; k++)
        run(holder, REQ_READ_SHARED, line_at(set + k, 12), txn);
      env.agents[holder].snp_delay = StoredSnoopDelay;
      for (int unsigned k = 0; k < count; k++)
        fills.push_back(issue(requester, REQ_READ_SHARED, line_at(set + k, 12)));
      foreach (fills[k]) wait_sent(fills[k]);
      while (arrived < (count < slots ? count : slots) && waited++ < 1000) begin
        @(posedge vif.clk);
        arrived = env.agents[holder].snp_q.size();
      end
      wait_cycles(40);
    endtask

    // cycle of the first snoop of this kind for the line since the cycle, 0 if none
    function longint unsigned snoop_cycle(int a, line_t line, snp_op_e op,
                                          longint unsigned since, output bit fwd);
      fwd = 0;
      foreach (env.agents[a].snp_log[k]) begin
        snp_rec_t rec = env.agents[a].snp_log[k];
        if (rec.cycle >= since && rec.flit.line == line && rec.flit.opcode == op) begin
          fwd = rec.flit.fwd;
          return rec.cycle;
        end
      end
      return 0;
    endfunction

    task wait_snoop_since(int a, line_t line, longint unsigned since, string what);
      int unsigned waited = 0;
      while (first_snoop(a, line, since) == 0) begin
        if (waited++ > 4 * StoredSnoopDelay + 2000) begin
          fail($sformatf("%s: holder %0d of line %h was never snooped", what, a, line));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    // CompData E or M of a ReadUnique is sent no earlier than the cycle in which the last
    // invalidating snoop of the transaction left the home
    function void expect_data_after_snoop(nhn_tb_txn reader, int holder, longint unsigned snooped,
                                          string what);
      $display("RESULT %s CompData %s to agent %0d in cycle %0d, SnpUnique to agent %0d in cycle %0d",
               what, state_name(reader.grant), reader.agent, reader.data_cycle, holder, snooped);
      if (reader.data_cycle == 0) fail($sformatf("%s: no CompData reached agent %0d", what,
                                                 reader.agent));
      else if (reader.data_cycle < snooped)
        fail($sformatf("%s: CompData %s of line %h reached agent %0d in cycle %0d, %0d cycles before its SnpUnique left the home toward agent %0d in cycle %0d",
                       what, state_name(reader.grant), reader.line, reader.agent,
                       reader.data_cycle, snooped - reader.data_cycle, holder, snooped));
    endfunction

    // the holder's credits back, its late snoops answered and every transaction done
    task drain_stored(int holder, nhn_tb_txn fills[$]);
      env.agents[holder].snp_delay = 0;
      foreach (fills[k]) wait_done(fills[k], 4 * StoredSnoopDelay + 2000);
      wait_quiet(4000);
    endtask

    // One ReadUnique of an S line per round while the holder's SNP port has no credit. In round
    // 0 its SnpUnique is the one that waits in the port, and in round 1 it is stored behind
    // another snoop that waits there.
    task test_unique_read_stored_snoop();
      int reader = 0;
      int holder = 2;
      int other = 3;
      int unsigned slots = env.agents[holder].snp_slots;
      wait_init();
      for (int round = 0; round < 2; round++) begin
        nhn_tb_txn fills[$];
        nhn_tb_txn txn;
        line_t line = line_at(600 + round, 12);
        string what = $sformatf("ReadUnique of S, round %0d", round);
        longint unsigned snooped;
        longint unsigned ahead;
        int unsigned credits;
        bit fwd;

        hold_shared(holder, other, line);
        take_snoop_credits(holder, other, 620 + 8 * round, slots + round, fills);
        txn = issue(reader, REQ_READ_UNIQUE, line);
        wait_sent(txn);
        credits = env.agents[holder].snp_given;
        wait_done(txn, 4 * StoredSnoopDelay + 2000);
        wait_snoop_since(holder, line, txn.send_cycle, what);
        snooped = snoop_cycle(holder, line, SNP_UNIQUE, txn.send_cycle, fwd);
        ahead = first_snoop(holder, line_at(620 + 8 * round + slots, 12), 0);

        if (credits != 0)
          fail($sformatf("case not reached: %s: the home held %0d SNP credits of agent %0d when the ReadUnique was sent",
                         what, credits, holder));
        if (snooped == 0 || fwd)
          fail($sformatf("case not reached: %s: agent %0d was not sent SnpUnique without forward, so the entry was not S",
                         what, holder));
        if (round == 1 && (ahead == 0 || ahead > snooped))
          fail($sformatf("case not reached: %s: the SnpUnique was not stored behind the snoop waiting in the port",
                         what));
        expect_grant(txn, CS_E, 1, what);
        if (txn.data != env.model.value(line)) fail($sformatf("%s: not the memory data", what));
        expect_data_after_snoop(txn, holder, snooped, what);
        drain_stored(holder, fills);
        expect_state(holder, line, CS_I, what);
      end
      finish_traffic();
    endtask

    // As unique_read_stored_snoop, with one SNP credit of the holder left, so the SnpUnique goes
    // out at once.
    task test_unique_read_credit_free();
      nhn_tb_txn fills[$];
      nhn_tb_txn txn;
      int reader = 0;
      int holder = 2;
      int other = 3;
      int unsigned slots = env.agents[holder].snp_slots;
      line_t line = line_at(640, 12);
      string what = "ReadUnique of S, one credit free";
      longint unsigned snooped;
      int unsigned credits;
      bit fwd;
      wait_init();

      hold_shared(holder, other, line);
      take_snoop_credits(holder, other, 650, slots - 1, fills);
      txn = issue(reader, REQ_READ_UNIQUE, line);
      wait_sent(txn);
      credits = env.agents[holder].snp_given;
      wait_done(txn, 4 * StoredSnoopDelay + 2000);
      wait_snoop_since(holder, line, txn.send_cycle, what);
      snooped = snoop_cycle(holder, line, SNP_UNIQUE, txn.send_cycle, fwd);

      if (credits != 1)
        fail($sformatf("case not reached: %s: the home held %0d SNP credits of agent %0d when the ReadUnique was sent, expected 1",
                       what, credits, holder));
      if (snooped == 0 || fwd)
        fail($sformatf("case not reached: %s: agent %0d was not sent SnpUnique without forward, so the entry was not S",
                       what, holder));
      if (snooped == 0 || snooped > first_snoop(holder, line_at(650, 12), 0) + StoredSnoopDelay)
        fail($sformatf("case not reached: %s: the SnpUnique waited for a credit, leaving in cycle %0d",
                       what, snooped));
      expect_grant(txn, CS_E, 1, what);
      if (txn.data != env.model.value(line)) fail($sformatf("%s: not the memory data", what));
      expect_data_after_snoop(txn, holder, snooped, what);
      drain_stored(holder, fills);
      expect_state(holder, line, CS_I, what);
      finish_traffic();
    endtask

    // The owner holds the line in O and answers at once, the S holder has no SNP credit. The
    // owner forwards M to the reader through the home, which must not pass it on before the S
    // holder's SnpUnique has left. Rounds as in unique_read_stored_snoop.
    task test_unique_fwd_stored_snoop();
      int reader = 0;
      int owner = 1;
      int holder = 2;
      int other = 3;
      int unsigned slots = env.agents[holder].snp_slots;
      wait_init();
      for (int round = 0; round < 2; round++) begin
        nhn_tb_txn fills[$];
        nhn_tb_txn txn;
        line_t line = line_at(660 + round, 12);
        line_data_t written;
        string what = $sformatf("ReadUnique of O, round %0d", round);
        longint unsigned snooped;
        longint unsigned forwarded;
        longint unsigned ahead;
        int unsigned credits;
        bit fwd;
        bit owner_fwd;

        run(owner, REQ_READ_UNIQUE, line, txn);
        if (!env.agents[owner].store(line)) fail("setup: store refused");
        run(holder, REQ_READ_SHARED, line, txn);
        expect_state(owner, line, CS_O, "setup of O");
        expect_state(holder, line, CS_S, "setup of O");
        written = env.model.value(line);
        take_snoop_credits(holder, other, 680 + 8 * round, slots + round, fills);

        txn = issue(reader, REQ_READ_UNIQUE, line);
        wait_sent(txn);
        credits = env.agents[holder].snp_given;
        wait_done(txn, 4 * StoredSnoopDelay + 2000);
        wait_snoop_since(holder, line, txn.send_cycle, what);
        snooped = snoop_cycle(holder, line, SNP_UNIQUE, txn.send_cycle, fwd);
        forwarded = snoop_cycle(owner, line, SNP_UNIQUE, txn.send_cycle, owner_fwd);
        ahead = first_snoop(holder, line_at(680 + 8 * round + slots, 12), 0);
        $display("RESULT %s forwarding SnpUnique to agent %0d in cycle %0d", what, owner,
                 forwarded);

        if (credits != 0)
          fail($sformatf("case not reached: %s: the home held %0d SNP credits of agent %0d when the ReadUnique was sent",
                         what, credits, holder));
        if (forwarded == 0 || !owner_fwd)
          fail($sformatf("case not reached: %s: owner %0d was not sent SnpUnique with forward",
                         what, owner));
        if (snooped == 0)
          fail($sformatf("case not reached: %s: agent %0d was not sent SnpUnique", what, holder));
        if (round == 1 && (ahead == 0 || ahead > snooped))
          fail($sformatf("case not reached: %s: the SnpUnique was not stored behind the snoop waiting in the port",
                         what));
        expect_grant(txn, CS_M, 1, what);
        if (txn.data != written) fail($sformatf("%s: not the owner's data", what));
        expect_data_after_snoop(txn, holder, snooped, what);
        drain_stored(holder, fills);
        expect_state(owner, line, CS_I, what);
        expect_state(holder, line, CS_I, what);
      end
      finish_traffic();
    endtask

    // The writer takes the data line from the S holder, whose SNP port has no credit, writes it,
    // then writes a flag line it owns. Once the holder has read the new flag, the invalidation of
    // its old copy of the data line must have reached it, or it could still read the old value.
    task test_unique_read_message_passing();
      nhn_tb_txn fills[$];
      nhn_tb_txn txn;
      nhn_tb_txn flag_read;
      int writer = 0;
      int holder = 2;
      int other = 3;
      int unsigned slots = env.agents[holder].snp_slots;
      line_t data_line = line_at(700, 12);
      line_t flag_line = line_at(701, 12);
      string what = "message passing";
      longint unsigned snooped;
      int unsigned credits;
      bit fwd;
      wait_init();

      hold_shared(holder, other, data_line);
      run(writer, REQ_READ_UNIQUE, flag_line, txn);
      take_snoop_credits(holder, other, 710, slots, fills);

      txn = issue(writer, REQ_READ_UNIQUE, data_line);
      wait_sent(txn);
      credits = env.agents[holder].snp_given;
      wait_done(txn, 4 * StoredSnoopDelay + 2000);
      if (!env.agents[writer].store(data_line)) fail("setup: store to the data line refused");
      if (!env.agents[writer].store(flag_line)) fail("setup: store to the flag line refused");
      flag_read = issue(holder, REQ_READ_SHARED, flag_line);
      wait_done(flag_read, 4 * StoredSnoopDelay + 2000);
      wait_snoop_since(holder, data_line, txn.send_cycle, what);
      snooped = snoop_cycle(holder, data_line, SNP_UNIQUE, txn.send_cycle, fwd);
      $display("RESULT %s new flag at agent %0d in cycle %0d, SnpUnique of the data line in cycle %0d",
               what, holder, flag_read.data_cycle, snooped);

      if (credits != 0)
        fail($sformatf("case not reached: %s: the home held %0d SNP credits of agent %0d when the ReadUnique was sent",
                       what, credits, holder));
      if (snooped == 0 || fwd)
        fail($sformatf("case not reached: %s: agent %0d was not sent SnpUnique without forward, so the entry was not S",
                       what, holder));
      if (flag_read.data != env.model.value(flag_line))
        fail($sformatf("case not reached: %s: agent %0d did not read the new flag", what, holder));
      if (flag_read.data_cycle < snooped)
        fail($sformatf("%s: agent %0d read the new flag line %h in cycle %0d while it still held line %h in S, written before the flag, until its SnpUnique left the home in cycle %0d",
                       what, holder, flag_line, flag_read.data_cycle, data_line, snooped));
      drain_stored(holder, fills);
      expect_state(holder, data_line, CS_I, what);
      finish_traffic();
    endtask
