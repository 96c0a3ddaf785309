    function bit is_top_test(string name);
      return name inside {"io_qos_class", "rspo_held_credit", "second_req_ack_buffered",
                          "second_req_after_atomic", "io_write_then_agent", "random_mix",
                          "r5_counter_table_full"};
    endfunction

    function int unsigned top_cycle_limit(string name);
      return (name inside {"rspo_held_credit", "random_mix"}) ? 250000 : 60000;
    endfunction

    task run_top_test(string name, output bit found);
      found = 1;
      case (name)
        "io_qos_class": test_io_qos_class();
        "rspo_held_credit": test_rspo_held_credit();
        "second_req_ack_buffered": test_second_req_ack_buffered();
        "second_req_after_atomic": test_second_req_after_atomic();
        "io_write_then_agent": test_io_write_then_agent();
        "random_mix": test_random_mix();
        "r5_counter_table_full": test_r5_counter_table_full();
        default: found = 0;
      endcase
    endtask

    nhn_tb_txn pinned[$];

    // held CompAcks pin every tracker outside the eviction reserve
    task pin_trackers(class_t qos, int unsigned tag);
      pinned.delete();
      for (int k = 0; k < NumTrackers - EvictReserve; k++) begin
        int a = k % NumAgents;
        env.agents[a].hold_ack = 1;
        pinned.push_back(issue(a, REQ_READ_SHARED, line_at(1300 + k, tag), qos));
      end
      foreach (pinned[k]) wait_done(pinned[k]);
      retry_stats.mark_free();
      wait_cycles(4);
      if (retry_stats.free_min != EvictReserve)
        fail($sformatf("setup: %0d trackers free after pinning, expected the eviction reserve %0d",
                       retry_stats.free_min, EvictReserve));
    endtask

    task release_all_acks();
      foreach (env.agents[a]) env.agents[a].hold_ack = 0;
      wait_quiet(20000);
      foreach (env.agents[a]) env.agents[a].ack_release.delete();
    endtask

    // One I/O operation per class waits with only the eviction reserve free. The first freed
    // tracker may go only to the class holding the reservation, the rest highest class first.
    // The holder's snoop marks each admission, and its held response keeps the tracker busy.
    task test_io_qos_class();
      int holder = NumAgents - 1;
      wait_init();
      mark_errors();
      for (int round = 0; round < NumClasses; round++) qos_round(round, holder);
      program_retry(retry_defaults());
      io_finish();
      expect_no_report("AxQOS to request class");
    endtask

    function string class_list(int classes[$]);
      string text = "";
      foreach (classes[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", classes[k])};
      return text;
    endfunction

    task qos_round(int round, int holder);
      retry_cfg_t cfg = retry_defaults();
      int favoured = round;
      line_t lines[NumClasses];
      nhn_tb_io_burst bursts[NumClasses];
      int snoops[NumClasses];
      bit admitted[NumClasses];
      bit write_of[NumClasses];
      int expected[$];
      int seen[$];
      int order[$];
      nhn_tb_txn txn;
      string what = $sformatf("round %0d, one tracker reserved for class %0d", round, favoured);

      foreach (cfg.reserve[c]) begin
        cfg.reserve[c] = (c == favoured) ? 1 : 0;
        cfg.aging[c]   = 255;
      end
      program_retry(cfg);

      foreach (lines[c]) begin
        lines[c] = line_at(1200 + NumClasses * round + c, 21);
        run(holder, REQ_READ_SHARED, lines[c], txn);
        admitted[c] = 0;
      end
      pin_trackers(class_t'((favoured + 2) % NumClasses), 22 + round);
      env.agents[holder].hold_snp_resp = 1;
      foreach (lines[c]) snoops[c] = env.agents[holder].snoops_seen(lines[c]);

      // two reads and two full-line writes, issued lowest class first
      for (int c = 0; c < NumClasses; c++) order.push_back(c);
      order.shuffle();
      foreach (write_of[c]) write_of[c] = 0;
      write_of[order[0]] = 1;
      write_of[order[1]] = 1;
      for (int c = 0; c < NumClasses; c++) begin
        logic [3:0] qos = 4'(NumClasses * c + (round + c) % NumClasses);
        bursts[c] = io_send(write_of[c], io_id_t'(c), line_addr(lines[c]), 4, 4, BurstIncr, qos);
      end
      foreach (bursts[c]) begin
        int unsigned waited = 0;
        while (!bursts[c].accepted || (bursts[c].write && bursts[c].w_sent < bursts[c].beats())) begin
          if (waited++ > 2000) begin
            fail($sformatf("%s: I/O burst of class %0d never taken by the port", what, c));
            finish_report();
          end
          @(posedge vif.clk);
        end
      end
      wait_cycles(40);
      foreach (lines[c]) begin
        if (env.agents[holder].snoops_seen(lines[c]) != snoops[c])
          fail($sformatf("%s: class %0d operation admitted with only the eviction reserve free",
                         what, c));
      end

      // one pinned tracker freed at a time
      expected.push_back(favoured);
      for (int c = NumClasses - 1; c >= 0; c--) if (c != favoured) expected.push_back(c);
      for (int step = 0; step < NumClasses; step++) begin
        nhn_tb_txn freed = pinned[step];
        env.agents[freed.agent].ack_release[freed.trk] = now + 1;
        repeat (40) begin
          @(posedge vif.clk);
          foreach (lines[c]) begin
            if (!admitted[c] && env.agents[holder].snoops_seen(lines[c]) != snoops[c]) begin
              admitted[c] = 1;
              seen.push_back(c);
            end
          end
        end
        if (seen.size() != step + 1)
          fail($sformatf("%s: %0d operations admitted after %0d trackers were freed", what,
                         seen.size(), step + 1));
      end
      $display("RESULT io_qos_class round %0d admitted classes %s, expected %s", round,
               class_list(seen), class_list(expected));
      if (class_list(seen) != class_list(expected))
        fail($sformatf("%s: classes admitted in the order %s, expected %s", what, class_list(seen),
                       class_list(expected)));

      env.agents[holder].hold_snp_resp = 0;
      foreach (bursts[c]) begin
        io_wait(bursts[c], 5000);
        expect_resp(bursts[c], RespOkay, what);
      end
      release_all_acks();
    endtask

    // Agent 0 withholds its RSP_OUT credit while the others stream misses into four SF sets.
    // H and S come from the same stream run first with every credit returned.
    task test_rspo_held_credit();
      bit every[NumClasses] = '{1, 1, 1, 1};
      nhn_tb_txn held_txns[$];
      nhn_tb_agent stalled = env.agents[0];
      nhn_tb_txn blocked[$];
      nhn_tb_txn waiting;
      int unsigned waited = 0;
      int unsigned open = 0;
      longint unsigned longest = 0;
      longint unsigned free_hold;
      longint unsigned free_resend;
      retry_setup("rspo_held_credit");
      mark_errors();
      stream_sets = 4;
      stream_tag_base = 600;

      // The four sets are filled first, so that every miss evicts. H and S are then taken with
      // every credit returned from the stream run below, agent 0 joining halfway.
      flood_mixed = 1;
      for (int a = 1; a < NumAgents; a++) flood_on[a] = 1;
      flood(2000);
      flood_stop();
      flood_txns.delete();
      for (int a = 1; a < NumAgents; a++) flood_on[a] = 1;
      flood(3000);
      flood_on[0] = 1;
      flood(3000);
      flood_stop();
      held_txns = flood_txns;
      flood_txns = held_txns.find(txn) with (txn.agent != 0);
      measure_hold();
      free_hold = hold_max;
      free_resend = retry_stats.resend_max;
      if (free_hold == 0) fail("setup: no tracker hold measured with every credit returned");
      retry_stats.check_settled("every credit returned");
      flood_txns.delete();
      retry_stats.clear();

      stalled.rspo_busy_pct = 100;
      for (int k = 0; k < int'(stalled.rspo_slots); k++)
        blocked.push_back(issue(0, REQ_CLEAN_INVALID, line_at(1500 + k, 30)));
      while (stalled.rspo_q.size() < stalled.rspo_slots) begin
        if (waited++ > 3000) begin
          fail("setup: agent 0 did not receive a Comp in each RSP_OUT slot");
          finish_report();
        end
        @(posedge vif.clk);
      end
      waiting = issue(0, REQ_CLEAN_INVALID, line_at(1510, 30));
      wait_sent(waiting);
      wait_cycles(50);
      if (waiting.done || stalled.rspo_given != 0)
        fail("setup: the home still held an RSP_OUT credit of agent 0");

      // the other agents alone, then agent 0 too, whose RetryAcks cannot leave
      flood_mixed = 1;
      for (int a = 1; a < NumAgents; a++) flood_on[a] = 1;
      flood(3000);
      flood_on[0] = 1;
      flood(3000);
      foreach (flood_on[a]) flood_on[a] = 0;

      waited = 0;
      do begin
        open = 0;
        foreach (flood_txns[k]) if (flood_txns[k].agent != 0 && !flood_txns[k].done) open++;
        if (open == 0) break;
        @(posedge vif.clk);
      end while (waited++ < 40000);
      if (open != 0) begin
        fail($sformatf("%0d requests of other agents still open after %0d cycles with agent 0 holding its RSP_OUT credit",
                       open, waited));
        foreach (flood_txns[k]) begin
          if (flood_txns[k].agent != 0 && !flood_txns[k].done)
            $display("  agent %0d opcode %0d line %h class %0d sent %0d retried %0d",
                     flood_txns[k].agent, flood_txns[k].op, flood_txns[k].line, flood_txns[k].qos,
                     flood_txns[k].sent, flood_txns[k].retried);
        end
        finish_report();
      end
      if (waiting.done || stalled.rspo_q.size() != stalled.rspo_slots)
        fail("agent 0 released its RSP_OUT slots before the other agents finished");

      foreach (flood_txns[k]) begin
        if (flood_txns[k].agent != 0 &&
            flood_txns[k].done_cycle - flood_txns[k].commit_cycle > longest)
          longest = flood_txns[k].done_cycle - flood_txns[k].commit_cycle;
      end
      foreach (flood_txns[k]) if (flood_txns[k].agent == 0 && !flood_txns[k].done) open++;
      $display("RESULT rspo_held_credit %0d requests, longest %0d cycles from commit to data, %0d of agent 0 open",
               flood_txns.size(), longest, open);
      if (open == 0) fail("case not reached: agent 0 had no request waiting behind its RSP_OUT");
      // agent 0's own requests are kept out of the bound
      held_txns = flood_txns;
      flood_txns = held_txns.find(txn) with (txn.agent != 0);
      expect_bound("agent 0 holding its RSP_OUT credit", every, free_hold, free_resend);
      flood_txns = held_txns;

      stalled.rspo_busy_pct = 0;
      foreach (flood_txns[k]) wait_done(flood_txns[k], 20000);
      wait_done(waiting);
      foreach (blocked[k]) wait_done(blocked[k]);
      wait_quiet(60000);
      wait_cycles(20);
      retry_stats.check_settled("agent 0 holding its RSP_OUT credit");
      mem_fixed = 0;
      finish_traffic();
      expect_no_report("agent 0 holding its RSP_OUT credit");
    endtask

    // The check may miss only while another CompAck of the agent can be in the RSP_IN buffer.
    // A CompAck sent 8 cycles after the request, once it has left the pipeline, or one whose
    // credit is back before the request, leaves no such window.
    task test_second_req_ack_buffered();
      int a = NumAgents - 1;
      nhn_tb_agent agent = env.agents[a];
      int offsets[$] = '{-16, -6, -3, -2, -1, 0, 1, 2, 3, 5, 16};
      int unsigned refused = 0;
      int unsigned missed = 0;
      wait_init();
      mark_errors();
      foreach (offsets[k]) begin
        line_t other_line = line_at(1600 + k, 31);
        line_t line = line_at(1620 + k, 31);
        addr_t addr = {line, LineOffW'(0)};
        int offset = offsets[k];
        nhn_tb_txn other;
        nhn_tb_txn first;
        nhn_tb_txn second;
        nhn_tb_txn txn;
        bit must_refuse;
        string outcome;
        string what = $sformatf("second request, other CompAck at offset %0d", offset);

        agent.hold_ack = 1;
        run(a, REQ_READ_SHARED, other_line, other);
        run(a, REQ_READ_SHARED, line, first);
        wait_cycles(10);
        if (offset < 0) begin
          agent.ack_release[other.trk] = now + 1;
          wait_cycles(-offset);
        end
        must_refuse = (offset < 0 && agent.rspi_credits == RspInCredits) || offset >= 8;
        second = agent.inject_request(REQ_CLEAN_SHARED, addr, 0);
        second.may_pass = 1;
        if (offset >= 0) begin
          wait_cycles(offset);
          agent.ack_release[other.trk] = now + 1;
        end
        wait_cycles(60);
        if (second.done && !second.err)
          fail($sformatf("%s: completed while the first request waited for its CompAck", what));
        if (second.done) outcome = "refused";
        else outcome = "missed";
        if (must_refuse) outcome = {outcome, ", refusal required"};
        $display("RESULT second_req_ack_buffered offset %0d %s", offset, outcome);
        if (second.done) begin
          refused++;
          wait_reports(100);
          expect_report(what, ERR_SECOND_REQ, a, ADDR_EXACT, addr);
        end else begin
          missed++;
          if (must_refuse) fail($sformatf("%s: not refused although no CompAck was buffered", what));
        end

        agent.hold_ack = 0;
        wait_error_or_comp(second, what);
        release_all_acks();
        if (!second.err) expect_no_report(what);
        expect_state(a, line, CS_E, what);
        run((a + 1) % NumAgents, REQ_READ_UNIQUE, line, txn);
        expect_state(a, line, CS_I, what);
      end
      $display("RESULT second_req_ack_buffered refused %0d missed %0d", refused, missed);
      finish_traffic();
      expect_no_report("second requests");
    endtask

    task wait_error_or_comp(nhn_tb_txn txn, string what);
      int unsigned waited = 0;
      while (!txn.done) begin
        if (waited++ > 2000) begin
          fail($sformatf("%s: no completion after the first request ended", what));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    // a legal request one cycle after an atomic's CompData, with AW free, held, or held with
    // every write-tracking entry taken
    task test_second_req_after_atomic();
      req_op_e follow[4] = '{REQ_READ_SHARED, REQ_ATOMIC_ADD, REQ_CLEAN_INVALID, REQ_READ_UNIQUE};
      string hold_text[3] = '{"free", "held", "held with write tracking full"};
      int unsigned gap_max = 0;
      int unsigned done_held[3] = '{0, 0, 0};
      wait_init();
      mark_errors();
      for (int k = 0; k < 24; k++) begin
        int a = k % NumAgents;
        int holder = (a + 1) % NumAgents;
        line_t line = line_at(1700 + k, 32);
        int hold_mode = k % 3;
        bit dirty = (k / 3) % 2;
        req_op_e op = follow[(k/6)%4];
        nhn_tb_txn writes[$];
        nhn_tb_txn atomic;
        nhn_tb_txn next;
        nhn_tb_txn txn;
        string what = $sformatf("opcode %0d after an atomic, line %s, AW %s", op,
                                dirty ? "dirty elsewhere" : "uncached", hold_text[hold_mode]);

        if (dirty) begin
          run(holder, REQ_READ_UNIQUE, line, txn);
          if (!env.agents[holder].store(line)) fail("setup: store refused");
        end
        if (hold_mode == 2) fill_write_tracking(40 + k, writes);
        mem_hold_aw = hold_mode != 0;
        atomic = env.agents[a].atomic(REQ_ATOMIC_ADD, line, 3'(k), 64'(k + 1));
        if (is_atomic(op)) next = env.agents[a].atomic(op, line, 3'(k + 1), 64'd5);
        else next = issue(a, op, line);

        for (int waited = 0; !atomic.done && waited < 3000; waited++) @(posedge vif.clk);
        wait_cycles(200);
        if (hold_mode != 0 && atomic.done) done_held[hold_mode]++;
        mem_hold_aw = 0;
        wait_done(atomic);
        wait_done(next);
        foreach (writes[n]) wait_done(writes[n]);
        if (next.send_cycle - atomic.done_cycle > gap_max)
          gap_max = next.send_cycle - atomic.done_cycle;
        if (next.err) fail($sformatf("%s: refused", what));
        wait_cycles(20);
        expect_no_report(what);
        if (is_atomic(op) || op == REQ_CLEAN_INVALID) run(holder, REQ_READ_SHARED, line, txn);
      end
      $display("RESULT second_req_after_atomic longest gap from CompData to the next request %0d cycles, CompData with AW held %0d of 8, with write tracking full %0d of 8",
               gap_max, done_held[1], done_held[2]);
      if (gap_max > 2) fail($sformatf("setup: a follow-up request left %0d cycles after CompData", gap_max));
      finish_traffic();
      expect_no_report("requests after atomics");
    endtask

    // dirty lines written back with AW held, two more than there are write-tracking entries
    task fill_write_tracking(int unsigned tag, output nhn_tb_txn writes[$]);
      nhn_tb_txn reads[$];
      line_t lines[$];
      writes.delete();
      for (int k = 0; k < NumWriteTrack + 2; k++) begin
        lines.push_back(line_at(1900 + k, tag));
        reads.push_back(issue(k % NumAgents, REQ_READ_UNIQUE, lines[k]));
      end
      foreach (reads[k]) begin
        wait_done(reads[k]);
        if (!env.agents[reads[k].agent].store(lines[k])) fail("setup: store refused");
      end
      mem_hold_aw = 1;
      foreach (reads[k]) writes.push_back(issue(reads[k].agent, REQ_WRITE_BACK_FULL, lines[k]));
      wait_cycles(300);
    endtask

    // adds to the counter that have returned their CompData
    function int unsigned adds_done(nhn_tb_txn adds[$]);
      int unsigned done = 0;
      foreach (adds[k]) if (adds[k].done) done++;
      return done;
    endfunction

    // Every agent adds to one counter while write-backs that wait for their B hold every
    // write-tracking entry, and then while AW is held. The line stays blocked until an add's
    // write holds an entry, and the next add reads memory only after that write's B, so at
    // most one add returns in each phase (design review R5).
    task test_r5_counter_table_full();
      line_t line = line_at(1960, 34);
      int word = 5;
      int unsigned rounds = (NumAgents > 4) ? 1 : 3;
      word_t start_value = 64'hffff_ffff_ffff_fffa;
      bit seen[word_t];
      nhn_tb_txn txn;
      wait_init();
      mark_errors();
      run_atomic(0, REQ_ATOMIC_SWAP, line, word, start_value, '0, txn);
      wait_memory(50);

      for (int round = 0; round < int'(rounds); round++) begin
        nhn_tb_txn reads[$];
        nhn_tb_txn writes[$];
        nhn_tb_txn adds[$];
        line_t lines[$];
        int unsigned full_done;
        int unsigned held_done;

        // write-backs held at B, two more than there are entries
        for (int k = 0; k < NumWriteTrack + 2; k++) begin
          lines.push_back(line_at(1200 + k, 35 + round));
          reads.push_back(issue(k % NumAgents, REQ_READ_UNIQUE, lines[k]));
        end
        foreach (reads[k]) begin
          wait_done(reads[k]);
          if (!env.agents[reads[k].agent].store(lines[k])) fail("setup: store refused");
        end
        mem_hold_b = 1;
        foreach (reads[k]) writes.push_back(issue(reads[k].agent, REQ_WRITE_BACK_FULL, lines[k]));
        wait_cycles(400);
        $display("RESULT r5_counter_table_full round %0d writes awaiting B %0d, entries %0d", round,
                 mem_writes_pending, NumWriteTrack);
        if (mem_writes_pending < NumWriteTrack)
          fail($sformatf("case not reached: %0d writes awaiting B, %0d entries", mem_writes_pending,
                         NumWriteTrack));
        if (mem_writes_pending > NumWriteTrack)
          fail($sformatf("%0d writes awaiting B, more than the %0d write-tracking entries",
                         mem_writes_pending, NumWriteTrack));

        // every agent adds one with the table full and AW held
        mem_hold_aw = 1;
        foreach (env.agents[a]) adds.push_back(issue_atomic(a, REQ_ATOMIC_ADD, line, word, 64'h1));
        wait_cycles(400);
        full_done = adds_done(adds);
        if (full_done > 1)
          fail($sformatf("round %0d: %0d adds returned while every write-tracking entry was taken",
                         round, full_done));

        // entries free, and the add's write waits for AW
        mem_hold_b = 0;
        wait_cycles(400);
        held_done = adds_done(adds);
        if (held_done > 1)
          fail($sformatf("round %0d: %0d adds returned while AW was held", round, held_done));
        $display("RESULT r5_counter_table_full round %0d adds returned %0d with the table full, %0d with AW held",
                 round, full_done, held_done);
        mem_hold_aw = 0;
        foreach (adds[k]) wait_done(adds[k], 20000);
        foreach (writes[k]) wait_done(writes[k], 20000);

        check_round_adds(adds, round, start_value, seen);
      end

      // the sum as the home returns it and as memory holds it
      run(0, REQ_READ_SHARED, line, txn);
      if (!txn.got_data || txn.err) fail("ReadShared of the counter: no CompData or an error");
      else if (line_word(txn.data, LineOffW'(word * 8)) != start_value + word_t'(rounds * NumAgents))
        fail($sformatf("counter reads %h after %0d adds to %h", line_word(txn.data,
                       LineOffW'(word * 8)), rounds * NumAgents, start_value));
      wait_memory(100);
      expect_memory_word(line, word, start_value + word_t'(rounds * NumAgents), "counter");
      finish_traffic();
      expect_no_report("shared counter with write tracking full");
    endtask

    // a store of one 64-bit word into a line held in M or E
    function void store_word(int a, line_t line, int unsigned word, logic [63:0] value);
      nhn_tb_agent agent = env.agents[a];
      if (!(agent.state(line) inside {CS_M, CS_E})) begin
        fail($sformatf("setup: agent %0d cannot store into line %h", a, line));
        return;
      end
      agent.cache[line].data[word*64+:64] = value;
      agent.cache[line].st = CS_M;
      env.model.store(line, agent.cache[line].data);
      env.touch(line);
    endfunction

    task expect_line(line_data_t seen, line_data_t expected, string what);
      if (seen != expected) fail($sformatf("%s: line reads %h, expected %h", what, seen, expected));
    endtask

    task io_read_back(line_t line, line_data_t expected, string what);
      nhn_tb_io_burst read = io_lines(0, 6, line);
      io_wait(read);
      expect_resp(read, RespOkay, what);
      expect_line(read_line(read, line), expected, what);
    endtask

    // an I/O write with its B received is ordered before every later request, so each value
    // is exact
    task test_io_write_then_agent();
      nhn_tb_io_burst write;
      nhn_tb_txn txn;
      line_data_t value;
      wait_init();
      mark_errors();
      for (int k = 0; k < 6; k++) begin
        line_t line = line_at(1800 + k, 33);
        int writer = k % NumAgents;
        int reader = (k + 1) % NumAgents;
        string what = $sformatf("line %0d", k);

        // before the I/O write: uncached, dirty in an agent, or shared by two agents
        value = mem_read(line);
        case (k % 3)
          1: begin
            run(writer, REQ_READ_UNIQUE, line, txn);
            if (!env.agents[writer].store(line)) fail("setup: store refused");
            value = env.agents[writer].cache[line].data;
          end
          2: begin
            run(writer, REQ_READ_SHARED, line, txn);
            run(reader, REQ_READ_SHARED, line, txn);
          end
          default: ;
        endcase

        // the I/O write, partial on even lines, and its B
        if (k % 2 == 0) write = io_partial(io_id_t'(k), line, 0, 4);
        else write = io_lines(1, io_id_t'(k), line);
        io_wait(write);
        expect_resp(write, RespOkay, what);
        value = merged(value, write, line);

        // an agent reads the line with ownership and writes one word
        run(reader, REQ_READ_UNIQUE, line, txn);
        expect_line(txn.data, value, {what, ", agent read after the I/O write"});
        store_word(reader, line, k % 8, {$urandom, $urandom});
        value = env.agents[reader].cache[line].data;

        // the I/O read snoops the owner and sees the store
        io_read_back(line, value, {what, ", I/O read after the agent write"});

        // a second I/O write, then a plain read by a third agent and a full-line write
        write = io_partial(io_id_t'(k), line, 16 * (k % 4), 1);
        io_wait(write);
        expect_resp(write, RespOkay, what);
        value = merged(value, write, line);
        run((k + 2) % NumAgents, REQ_READ_SHARED, line, txn);
        expect_line(txn.data, value, {what, ", agent read after the second I/O write"});
        run(writer, REQ_MAKE_UNIQUE, line, txn);
        value = env.agents[writer].cache[line].data;
        io_read_back(line, value, {what, ", I/O read after a full-line agent write"});
      end
      io_finish();
      expect_no_report("I/O writes then agent access");
    endtask

    // agent traffic, atomics and I/O bursts, with a disconnect, a connect and a reset
    task test_random_mix();
      int unsigned length = (NumAgents > 4) ? 4000 : 6000;
      int leaving = 1 + int'($urandom % (NumAgents - 1));
      int unsigned waited;
      setup_pools();
      traffic_knobs(20, 20, 70, 20);
      mem_lat_max = 120;
      atomic_pct = 10;
      dma.rready_busy_pct = 20;
      dma.bready_busy_pct = 20;
      dma.random_lines = {hot_lines, hot_set_lines, pool_lines};
      for (int k = 0; k < int'(IoIds); k++) dma.random_ids.push_back(io_id_t'(k));
      dma.random_unserved_pct = 3;
      wait_init();
      mark_errors();
      traffic_random = 1;
      dma.random_on  = 1;
      wait_cycles(length);

      // disconnect and connect one agent while the others and the DMA run
      quiesce(leaving, leaving % 2 == 0);
      write_connect(mask(leaving), 0);
      wait_disconnected(mask(leaving), waited);
      $display("RESULT random_mix agent %0d disconnected after %0d cycles", leaving, waited);
      wait_cycles(length / 2);
      connect_agents(mask(leaving));
      wait_cycles(length / 2);

      // reset with agent, atomic and I/O traffic in flight
      @(posedge vif.clk);
      #2;
      if (dma.open_count == 0) fail("reset in mid-traffic found no I/O burst open");
      vif.rst_n = 1'b0;
      env.model.clear();
      traffic_random = 0;
      dma.random_on  = 0;
      connect_ctrl   = '1;
      wait_cycles(3 + $urandom % 12);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      first_access("random_mix first access after reset");
      mark_errors();
      traffic_knobs(20, 20, 70, 20);
      dma.rready_busy_pct = 20;
      dma.bready_busy_pct = 20;
      traffic_random = 1;
      dma.random_on  = 1;
      wait_cycles(length);
      io_run_until(50);
      io_drain(40000);
      io_finish();
      if (atomic_ref.completed == 0) fail("no atomic completed");
      $display("RESULT random_mix atomics %0d I/O bursts %0d", atomic_ref.completed,
               dma.bursts_done);
      expect_no_report("random mix");
    endtask
