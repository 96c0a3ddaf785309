    function bit is_order_test(string name);
      return name inside {"back_to_back_same_line", "io_grant_bound", "agent_bound_io_waiting",
                          "atomic_slow_write", "second_req_variants", "evict_grant_bounce",
                          "evict_reserve_retry"};
    endfunction

    function int unsigned order_cycle_limit(string name);
      return (name inside {"io_grant_bound", "agent_bound_io_waiting"}) ? 150000 : 80000;
    endfunction

    task run_order_test(string name, output bit found);
      found = 1;
      case (name)
        "back_to_back_same_line": test_back_to_back_same_line();
        "io_grant_bound": test_io_grant_bound(name);
        "agent_bound_io_waiting": test_io_grant_bound(name);
        "atomic_slow_write": test_atomic_slow_write();
        "second_req_variants": test_second_req_variants();
        "evict_grant_bounce": test_evict_grant_bounce();
        "evict_reserve_retry": test_evict_reserve_retry();
        default: found = 0;
      endcase
    endtask

    // first cycle at or after since in which agent a took a snoop for the line, 0 if none
    function longint unsigned snoop_cycle(int a, line_t line, longint unsigned since);
      foreach (env.agents[a].snp_log[k]) begin
        snp_rec_t rec = env.agents[a].snp_log[k];
        if (rec.cycle >= since && rec.flit.line == line) return rec.cycle;
      end
      return 0;
    endfunction

    task wait_until_done(nhn_tb_txn txn, int unsigned limit, string what);
      int unsigned waited = 0;
      while (!txn.done) begin
        if (waited++ > limit) begin
          fail($sformatf("%s: no completion after %0d cycles", what, limit));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    // Both requests are committed in their agents and held, then released so that they reach
    // the REQ ports exactly gap cycles apart.
    task send_pair(nhn_tb_txn first, nhn_tb_txn second, int gap, string what);
      int unsigned waited = 0;
      longint unsigned start;
      while (first.commit_cycle == 0 || second.commit_cycle == 0 ||
             env.agents[first.agent].req_credits == 0 ||
             env.agents[second.agent].req_credits == 0) begin
        if (waited++ > 2000) begin
          fail($sformatf("setup: %s: requests not ready to send", what));
          finish_report();
        end
        @(posedge vif.clk);
      end
      start = now + 4;
      first.send_at = start;
      second.send_at = start + longint'(gap);
      first.hold = 0;
      second.hold = 0;
      wait_sent(first);
      wait_sent(second);
      if (second.send_cycle - first.send_cycle != longint'(gap))
        fail($sformatf("setup: %s: requests sent %0d cycles apart", what,
                       second.send_cycle - first.send_cycle));
    endtask

    // a snoop caused by the second request reaches the first requester only after its CompAck
    function void expect_after_ack(nhn_tb_txn first, longint unsigned since, string what);
      longint unsigned ack = ack_cycle(first);
      longint unsigned snooped = snoop_cycle(first.agent, first.line, since);
      if (ack == 0) fail($sformatf("%s: first request sent no CompAck", what));
      else if (snooped == 0) fail($sformatf("%s: first requester never snooped", what));
      else if (snooped <= ack)
        fail($sformatf("%s: snoop for the second request in cycle %0d, first CompAck in cycle %0d",
                       what, snooped, ack));
    endfunction

    // Two agents' requests to one line, the second 1 to 3 cycles after the first, in the same
    // class or another. The first requester's CompAck is held for a while, so the second must
    // visibly wait for it.
    task test_back_to_back_same_line();
      int unsigned index = 0;
      wait_init();
      mark_errors();
      for (int kind = 0; kind < 3; kind++) begin
        for (int gap = 1; gap <= 3; gap++) begin
          for (int other_class = 0; other_class < 2; other_class++) begin
            same_line_pair(kind, gap, other_class, index);
            index++;
          end
        end
      end
      finish_traffic();
      expect_no_report("back-to-back requests to one line");
    endtask

    function string pair_text(int kind);
      case (kind)
        0: return "ReadShared then ReadUnique";
        1: return "ReadUnique then ReadShared";
        default: return "WriteBackFull then ReadShared";
      endcase
    endfunction

    task same_line_pair(int kind, int gap, bit other_class, int unsigned index);
      int first_agent = int'((2 * index) % NumAgents);
      int second_agent = first_agent + 1;
      int probe = (first_agent + 2) % NumAgents;
      line_t line = line_at(2000 + index, 40);
      class_t first_class = class_t'(index % NumClasses);
      class_t second_class = other_class ? class_t'((index + 2) % NumClasses) : first_class;
      nhn_tb_agent owner = env.agents[first_agent];
      nhn_tb_txn first;
      nhn_tb_txn second;
      nhn_tb_txn txn;
      line_data_t written;
      int unsigned writes;
      longint unsigned since;
      string what = $sformatf("%s, gap %0d, classes %0d and %0d", pair_text(kind), gap,
                              first_class, second_class);

      // the old owner holds the line dirty before its WriteBackFull
      if (kind == 2) begin
        dirty_at(first_agent, line);
        written = owner.cache[line].data;
      end
      writes = aw_total(line);

      case (kind)
        0: begin
          first  = issue(first_agent, REQ_READ_SHARED, line, first_class, 1);
          second = issue(second_agent, REQ_READ_UNIQUE, line, second_class, 1);
        end
        1: begin
          first  = issue(first_agent, REQ_READ_UNIQUE, line, first_class, 1);
          second = issue(second_agent, REQ_READ_SHARED, line, second_class, 1);
        end
        default: begin
          first  = issue(first_agent, REQ_WRITE_BACK_FULL, line, first_class, 1);
          second = issue(second_agent, REQ_READ_SHARED, line, second_class, 1);
        end
      endcase
      if (kind != 2) owner.hold_ack = 1;
      mark_snoops(line);
      since = now;
      send_pair(first, second, gap, what);

      wait_done(first);
      if (kind != 2) owner.ack_release[first.trk] = now + 24;
      wait_done(second);
      owner.hold_ack = 0;
      owner.ack_release.delete();
      wait_cycles(10);
      if (first.retried || second.retried) fail($sformatf("%s: RetryAck with trackers free", what));

      case (kind)
        0: begin
          expect_grant(first, CS_E, 1, what);
          expect_grant(second, CS_E, 1, what);
          expect_snoops(line, mask(first_agent), what);
          if (!snooped_with(first_agent, line, SNP_UNIQUE, 1))
            fail($sformatf("%s: first requester not sent SnpUnique with forward", what));
          expect_after_ack(first, since, what);
          expect_state(first_agent, line, CS_I, what);
          expect_state(second_agent, line, CS_E, what);

          // U with the second requester alone
          mark_snoops(line);
          run(probe, REQ_READ_SHARED, line, txn);
          expect_grant(txn, CS_S, 1, {what, ", probe"});
          expect_snoops(line, mask(second_agent), {what, ", probe"});
        end
        1: begin
          expect_grant(first, CS_E, 1, what);
          expect_grant(second, CS_S, 1, what);
          expect_snoops(line, mask(first_agent), what);
          if (!snooped_with(first_agent, line, SNP_SHARED, 1))
            fail($sformatf("%s: first requester not sent SnpShared with forward", what));
          expect_after_ack(first, since, what);
          expect_state(first_agent, line, CS_S, what);
          expect_state(second_agent, line, CS_S, what);

          // O or a vector listing both requesters
          mark_snoops(line);
          run(probe, REQ_READ_UNIQUE, line, txn);
          expect_grant(txn, CS_E, 1, {what, ", probe"});
          expect_snoops(line, mask(first_agent, second_agent), {what, ", probe"});
          expect_state(first_agent, line, CS_I, {what, ", probe"});
          expect_state(second_agent, line, CS_I, {what, ", probe"});
        end
        default: begin
          // the copy-back empties the entry, so the read misses and reads the written data
          expect_grant(second, CS_E, 1, what);
          expect_snoops(line, '0, what);
          if (second.data != written)
            fail($sformatf("%s: ReadShared returned %h, the copy-back wrote %h", what, second.data,
                           written));
          if (aw_total(line) != writes + 1)
            fail($sformatf("%s: %0d memory writes of the line, expected 1", what,
                           aw_total(line) - writes));
          if (ar_cycle(line) <= first.done_cycle)
            fail($sformatf("%s: memory read in cycle %0d, before CompDBIDResp in cycle %0d", what,
                           ar_cycle(line), first.done_cycle));
          expect_state(first_agent, line, CS_I, what);
          expect_state(second_agent, line, CS_E, what);

          mark_snoops(line);
          run(probe, REQ_READ_SHARED, line, txn);
          expect_grant(txn, CS_S, 1, {what, ", probe"});
          expect_snoops(line, mask(second_agent), {what, ", probe"});
        end
      endcase
      expect_no_report(what);
    endtask

    // I/O reads of fresh lines, at most one outstanding per class, while the agents flood
    nhn_tb_io_burst io_open[NumClasses];
    line_t io_open_line[NumClasses];
    nhn_tb_io_burst io_done[$];
    line_t io_done_line[$];
    int unsigned io_fresh;
    bit io_flood_on;

    function void io_flood_cycle(int unsigned most);
      int unsigned open = 0;
      foreach (io_open[c]) begin
        if (io_open[c] != null && io_open[c].done) begin
          io_done.push_back(io_open[c]);
          io_done_line.push_back(io_open_line[c]);
          io_open[c] = null;
        end
        if (io_open[c] != null) open++;
      end
      if (!io_flood_on) return;

      // the first class looked at turns, so that no class is starved of slots
      for (int n = 0; n < NumClasses; n++) begin
        int c = int'((io_fresh + n) % NumClasses);
        line_t line;
        if (io_open[c] != null || open >= most) continue;
        line = line_at(io_fresh % SfSets, 3000 + io_fresh / SfSets);
        io_fresh++;
        io_open[c] = io_send(0, io_id_t'(c), line_addr(line), 4, 4, BurstIncr,
                             4'(NumClasses * c + io_fresh % NumClasses));
        io_open_line[c] = line;
        open++;
      end
    endfunction

    task io_flood(int unsigned cycles, int unsigned most);
      repeat (cycles) begin
        flood_cycle();
        io_flood_cycle(most);
        @(posedge vif.clk);
      end
    endtask

    // Agents flood every class while the I/O port keeps reads waiting. io_grant_bound checks the
    // I/O port's own bound and agent_bound_io_waiting the agents' bound with the factor 2 N,
    // with no class reservation so that only the aging path bounds it.
    task test_io_grant_bound(string name);
      bit every[NumClasses] = '{1, 1, 1, 1};
      bit own_bound = name == "io_grant_bound";
      int unsigned most = (NumIoSlots - 1 < NumClasses) ? NumIoSlots - 1 : NumClasses;
      longint unsigned io_hold = 0;
      longint unsigned waited_max[NumClasses];
      int unsigned ops[NumClasses];
      int unsigned refused = 0;
      int unsigned waited;
      retry_setup(name);
      if (!own_bound) begin
        retry_cfg_t cfg = retry_defaults();
        foreach (cfg.reserve[c]) cfg.reserve[c] = 0;
        program_retry(cfg);
      end
      mark_errors();
      foreach (io_open[c]) io_open[c] = null;
      io_done.delete();
      io_done_line.delete();
      io_fresh = 0;

      flood_mixed = 1;
      foreach (flood_on[a]) flood_on[a] = 1;
      io_flood_on = 1;
      io_flood(6000, most);
      foreach (flood_on[a]) flood_on[a] = 0;
      io_flood_on = 0;
      waited = 0;
      while (!env.idle() || io_done.size() != io_fresh) begin
        if (waited++ > 60000) begin
          fail($sformatf("%0d I/O reads and the agents' requests still open after 60000 cycles",
                         io_fresh - io_done.size()));
          finish_report();
        end
        io_flood_cycle(most);
        @(posedge vif.clk);
      end
      wait_cycles(20);

      // Every request here misses in the SF, so each hold is observed from 6 cycles before its
      // AR, and H also covers the I/O reads.
      hold_max = 0;
      foreach (flood_txns[k]) begin
        nhn_tb_txn txn = flood_txns[k];
        longint unsigned ack = ack_cycle(txn);
        longint unsigned taken = ar_cycle(txn.line);
        if (!txn.done) continue;
        if (ack == 0 || taken == 0) begin
          fail($sformatf("agent %0d txn %0d: no AR or no CompAck found", txn.agent, txn.id));
          continue;
        end
        if (ack - (taken - 6) > hold_max) hold_max = ack - (taken - 6);
      end
      bound_hs = hold_max + retry_stats.resend_max;
      foreach (io_done[k]) begin
        longint unsigned admitted = ar_cycle(io_done_line[k]);
        if (admitted == 0 || admitted < io_done[k].accept_cycle) begin
          fail($sformatf("I/O read of line %h reached memory before its burst was accepted",
                         io_done_line[k]));
          continue;
        end
        if (io_done[k].done_cycle - (admitted - 6) > io_hold)
          io_hold = io_done[k].done_cycle - (admitted - 6);
      end
      if (io_hold > hold_max) begin
        bound_hs += io_hold - hold_max;
        hold_max = io_hold;
      end
      $display("RESULT %s H %0d (I/O %0d) S %0d", name, hold_max, io_hold, retry_stats.resend_max);

      // The wait runs from the AR handshake, which precedes the refusal. The grant is followed
      // by the drain of the tracker it holds and its use (H + S) and then the AR (6 cycles).
      foreach (ops[c]) begin
        ops[c] = 0;
        waited_max[c] = 0;
      end
      foreach (io_done[k]) begin
        int c = int'(io_done[k].qos) / NumClasses;
        longint unsigned delay = ar_cycle(io_done_line[k]) - io_done[k].accept_cycle;
        ops[c]++;
        if (delay > waited_max[c]) waited_max[c] = delay;
        if (delay > 2 * mem_fixed_latency) refused++;
      end
      for (int c = 0; c < NumClasses; c++) begin
        longint unsigned io_bound = 2 * class_bound(c) + bound_hs + 6;
        longint unsigned agent_bound = agent_bound_io(c);
        $display(
            "RESULT %s class %0d I/O reads %0d wait max %0d bound %0d, agent grant wait max %0d bound %0d, RetryAck %0d",
            name, c, ops[c], waited_max[c], io_bound, retry_stats.wait_max[c], agent_bound,
            retry_stats.class_retries(c));
        if (ops[c] == 0) fail($sformatf("%s: no I/O read of class %0d", name, c));
        if (retry_stats.wait_count[c] == 0)
          fail($sformatf("%s: class %0d was never retried, so the case was not reached", name, c));
        if (own_bound && waited_max[c] > io_bound)
          fail($sformatf("%s: class %0d I/O read waited %0d cycles for its tracker, bound %0d",
                         name, c, waited_max[c], io_bound));
        if (!own_bound && retry_stats.wait_max[c] > agent_bound)
          fail($sformatf("%s: class %0d agent waited %0d cycles for a grant, bound %0d", name, c,
                         retry_stats.wait_max[c], agent_bound));
        if (!own_bound && retry_stats.others_max[c] > NumAgents - 1)
          fail($sformatf("%s: %0d class %0d grants went to other agents while one was owed", name,
                         retry_stats.others_max[c], c));
      end
      $display("RESULT %s I/O reads %0d, %0d waited over %0d cycles", name, io_done.size(),
               refused, 2 * mem_fixed_latency);
      if (refused == 0) fail($sformatf("%s: no I/O read waited for a tracker", name));

      retry_stats.check_settled(name);
      mem_fixed = 0;
      io_finish();
      expect_no_report(name);
    endtask

    // B of the specification with the I/O port waiting
    function longint unsigned agent_bound_io(int c);
      longint unsigned aged = 2 * NumAgents * class_bound(c);
      longint unsigned reserved;
      if (retry_cfg.reserve[c] == 0) return aged;
      reserved = 2 * ((2 * NumAgents + retry_cfg.reserve[c] - 1) / retry_cfg.reserve[c]) * bound_hs;
      return (reserved < aged) ? reserved : aged;
    endfunction

    // A legal request right after an atomic's CompData, while the memory holds back the B of
    // the atomic's line write, then a second request sent before CompData, which is an error.
    task test_atomic_slow_write();
      req_op_e follow[5] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_ATOMIC_SWAP, REQ_CLEAN_INVALID,
                             REQ_MAKE_UNIQUE};
      req_op_e wrong[3] = '{REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
      int unsigned slow = 400;
      int unsigned lat_min = mem_lat_min;
      int unsigned lat_max = mem_lat_max;
      wait_init();
      mark_errors();
      for (int k = 0; k < 10; k++) begin
        int a = k % NumAgents;
        int holder = (a + 1) % NumAgents;
        line_t line = line_at(2100 + k, 41);
        req_op_e op = follow[k%5];
        bit dirty = k >= 5;
        longint unsigned read_mark;
        longint unsigned write_seen = 0;
        longint unsigned b_cycle = 0;
        bit slowed = 0;
        bit restored = 0;
        int unsigned waited = 0;
        nhn_tb_txn atomic;
        nhn_tb_txn next;
        nhn_tb_txn txn;
        string what = $sformatf("opcode %0d after an atomic whose B is slow, line %s", op,
                                dirty ? "dirty elsewhere" : "uncached");

        if (dirty) dirty_at(holder, line);
        read_mark = ar_cycle(line);
        atomic = env.agents[a].atomic(REQ_ATOMIC_ADD, line, 3'(k), 64'(k + 1));
        if (is_atomic(op)) next = env.agents[a].atomic(op, line, 3'(k + 1), 64'(k + 5));
        else next = issue(a, op, line);

        // slow only the write: its B is due 400 cycles after its data
        while (b_cycle == 0 || !atomic.done || !next.sent) begin
          if (waited++ > 6000) begin
            fail($sformatf("%s: atomic or its write not finished after 6000 cycles", what));
            finish_report();
          end
          if (!slowed && (dirty || ar_cycle(line) != read_mark)) begin
            slowed = 1;
            mem_lat_min = 2 * slow;
            mem_lat_max = 2 * slow;
          end
          if (mem_aw_lines.exists(line)) begin
            if (write_seen == 0) write_seen = now;
          end else if (write_seen != 0 && b_cycle == 0) b_cycle = now;
          if (slowed && !restored && write_seen != 0 && now >= write_seen + 16 && next.sent) begin
            restored = 1;
            mem_lat_min = lat_min;
            mem_lat_max = lat_max;
          end
          @(posedge vif.clk);
        end
        mem_lat_min = lat_min;
        mem_lat_max = lat_max;
        wait_done(next, 8000);

        $display("RESULT atomic_slow_write case %0d CompData %0d, next request sent %0d, B %0d",
                 k, atomic.done_cycle, next.send_cycle, b_cycle);
        if (next.send_cycle - atomic.done_cycle > 2)
          fail($sformatf("setup: %s: request sent %0d cycles after CompData", what,
                         next.send_cycle - atomic.done_cycle));
        if (b_cycle < atomic.done_cycle + slow / 2)
          fail($sformatf("setup: %s: B in cycle %0d, CompData in cycle %0d, so the case was not reached",
                         what, b_cycle, atomic.done_cycle));
        if (next.err) fail($sformatf("%s: refused", what));
        wait_cycles(20);
        expect_no_report(what);
        if (is_atomic(op) || op == REQ_CLEAN_INVALID) run(holder, REQ_READ_SHARED, line, txn);
      end

      // a second request while the atomic waits for a held snoop response
      foreach (wrong[k]) begin
        int a = k % NumAgents;
        int holder = (a + 1) % NumAgents;
        line_t line = line_at(2120 + k, 41);
        addr_t addr = {line, LineOffW'(8 * k)};
        nhn_tb_txn atomic;
        nhn_tb_txn second;
        nhn_tb_txn txn;
        int unsigned waited = 0;
        string what = $sformatf("opcode %0d while an atomic is outstanding", wrong[k]);

        dirty_at(holder, line);
        env.agents[holder].hold_snp_resp = 1;
        atomic = env.agents[a].atomic(REQ_ATOMIC_ADD, line, 3'(k), 64'(3 * k + 1));
        while (!atomic.operand_sent) begin
          if (waited++ > 3000) begin
            fail($sformatf("%s: no CompDBIDResp for the atomic", what));
            finish_report();
          end
          @(posedge vif.clk);
        end
        wait_cycles(10);
        second = env.agents[a].inject_request(wrong[k], addr, 0);
        wait_until_done(second, 2000, what);
        if (!second.err) fail($sformatf("%s: not refused", what));
        if (atomic.done)
          fail($sformatf("setup: %s: atomic done with its snoop response held", what));
        wait_reports(100);
        expect_report(what, ERR_SECOND_REQ, a, ADDR_EXACT, addr);
        env.agents[holder].hold_snp_resp = 0;
        wait_done(atomic);
        if (!atomic.got_data || atomic.err) fail($sformatf("%s: atomic without data", what));
        expect_state(holder, line, CS_I, what);
        run((a + 2) % NumAgents, REQ_READ_SHARED, line, txn);
        expect_grant(txn, CS_E, 1, {what, ", read back"});
      end
      finish_traffic();
      expect_no_report("requests after atomics with a slow B");
    endtask

    // The second request's outcome on each side of the rule in the error list: refused while
    // the first waits for its data or its CompAck and no CompAck of the agent can be buffered;
    // either outcome while another CompAck can be buffered; never refused once the first
    // request's own CompAck has been sent; and one of two requests sent together.
    task test_second_req_variants();
      int a = NumAgents - 1;
      req_op_e wrong[3] = '{REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
      int offsets[9] = '{-40, -1, 0, 1, 2, 3, 4, 8, 16};
      int classes[3][2] = '{'{2, 0}, '{1, 1}, '{0, 3}};
      wait_init();
      mark_errors();
      foreach (wrong[k]) refused_with_buffer_empty(a, wrong[k], k);
      foreach (offsets[k]) refused_while_data_owed(a, offsets[k], k);
      for (int k = 0; k < 2; k++) outcome_with_ack_buffered(a, k, k);
      for (int k = 0; k < 9; k++) legal_after_ack(a, 1 + k % 3, k / 3, k);
      foreach (classes[k]) pair_in_buffer(a, classes[k][0], classes[k][1], k);
      finish_traffic();
      expect_no_report("second requests");
    endtask

    task refused_with_buffer_empty(int a, req_op_e op, int k);
      nhn_tb_agent agent = env.agents[a];
      int other = (a + 1) % NumAgents;
      line_t line = line_at(2400 + k, 45);
      addr_t addr = {line, LineOffW'(8 * k + 8)};
      nhn_tb_txn first;
      nhn_tb_txn second;
      nhn_tb_txn txn;
      int unsigned waited = 0;
      string what = $sformatf("opcode %0d with the CompAck held and RSP_IN empty", op);

      agent.hold_ack = 1;
      run(a, REQ_READ_SHARED, line, first);
      while (agent.rspi_credits != RspInCredits) begin
        if (waited++ > 200) begin
          fail($sformatf("setup: %s: RSP_IN credits not all returned", what));
          break;
        end
        @(posedge vif.clk);
      end
      second = agent.inject_request(op, addr, 0);
      wait_until_done(second, 2000, what);
      if (!second.err) fail($sformatf("%s: not refused", what));
      wait_reports(100);
      expect_report(what, ERR_SECOND_REQ, a, ADDR_EXACT, addr);

      agent.hold_ack = 0;
      wait_cycles(20);
      expect_state(a, line, CS_E, what);
      mark_snoops(line);
      run(other, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, {what, ", probe"});
      expect_snoops(line, mask(a), {what, ", probe"});
      expect_state(a, line, CS_I, {what, ", probe"});
    endtask

    // The first request waits for forwarded data while another CompAck of the agent is sent
    // near the second request. Refusal is required only when that CompAck cannot be in the
    // RSP_IN buffer: its credit was back before the second request, or it left 8 or more cycles
    // after it, once the second request has passed the pipeline.
    task refused_while_data_owed(int a, int offset, int k);
      nhn_tb_agent agent = env.agents[a];
      int holder = (a + 1) % NumAgents;
      line_t line = line_at(2410 + k, 45);
      line_t other_line = line_at(2420 + k, 45);
      addr_t addr = {line, LineOffW'(0)};
      nhn_tb_txn other;
      nhn_tb_txn first;
      nhn_tb_txn second;
      bit must_refuse;
      string outcome;
      string what = $sformatf("second request while data is owed, other CompAck at offset %0d",
                              offset);

      dirty_at(holder, line);
      agent.hold_ack = 1;
      run(a, REQ_READ_SHARED, other_line, other);
      env.agents[holder].hold_snp = 1;
      first = issue(a, REQ_READ_SHARED, line);
      wait_snoop(holder, line);
      wait_cycles(10);
      if (offset < 0) begin
        agent.ack_release[other.trk] = now + 1;
        wait_cycles(-offset);
      end
      must_refuse = (offset < 0 && agent.rspi_credits == RspInCredits) || offset >= 8;
      second = agent.inject_request(REQ_CLEAN_SHARED, addr, 0);
      if (!must_refuse) second.may_pass = 1;
      if (offset >= 0) begin
        wait_cycles(offset);
        agent.ack_release[other.trk] = now + 1;
      end
      for (int n = 0; n < 300 && !second.done; n++) @(posedge vif.clk);
      if (first.done) fail($sformatf("setup: %s: first request done with the snoop held", what));

      // A missed request waits behind the first and then runs, and its line is left undefined.
      if (!second.done && must_refuse) begin
        fail($sformatf("%s: not refused although no CompAck of the agent was buffered", what));
        second.may_pass = 1;
      end
      env.agents[holder].hold_snp = 0;
      wait_done(first);
      agent.hold_ack = 0;
      agent.ack_release.delete();
      wait_until_done(second, 2000, what);
      wait_cycles(20);
      outcome = second.err ? "refused" : "missed";
      if (must_refuse) outcome = {outcome, ", refusal required"};
      $display("RESULT second_req_variants data owed, offset %0d: %s", offset, outcome);
      wait_reports(100);
      if (second.err) expect_report(what, ERR_SECOND_REQ, a, ADDR_EXACT, addr);
      else expect_no_report(what);
      expect_grant(first, CS_S, 1, what);
      if (second.err) expect_state(holder, line, CS_O, what);
    endtask

    // The specification lets the check miss here, so either outcome passes. A missed request
    // breaks an agent rule, which leaves its line undefined, so only other lines are checked.
    task outcome_with_ack_buffered(int a, int offset, int k);
      nhn_tb_agent agent = env.agents[a];
      line_t line = line_at(2430 + k, 45);
      line_t other_line = line_at(2440 + k, 45);
      addr_t addr = {line, LineOffW'(0)};
      nhn_tb_txn other;
      nhn_tb_txn first;
      nhn_tb_txn second;
      string what = $sformatf("second request, other CompAck at offset %0d", offset);

      agent.hold_ack = 1;
      run(a, REQ_READ_SHARED, other_line, other);
      run(a, REQ_READ_SHARED, line, first);
      wait_cycles(10);
      second = agent.inject_request(REQ_CLEAN_SHARED, addr, 0);
      second.may_pass = 1;
      wait_cycles(offset);
      agent.ack_release[other.trk] = now + 1;
      wait_cycles(60);
      agent.hold_ack = 0;
      agent.ack_release.delete();
      wait_until_done(second, 2000, what);
      $display("RESULT second_req_variants CompAck buffered, offset %0d: %s", offset,
               second.err ? "refused" : "missed");
      wait_reports(100);
      if (second.err) expect_report(what, ERR_SECOND_REQ, a, ADDR_EXACT, addr);
      else expect_no_report(what);
      expect_state(a, other_line, CS_E, what);
    endtask

    // The follow-up is sent gap cycles after the first request's CompAck, which can still be
    // in the RSP_IN buffer when the follow-up reaches the pipeline.
    task legal_after_ack(int a, int gap, int kind, int k);
      nhn_tb_agent agent = env.agents[a];
      int other = (a + 1) % NumAgents;
      line_t line = line_at(2450 + k, 45);
      req_op_e follow_ops[3] = '{REQ_EVICT, REQ_CLEAN_SHARED, REQ_CLEAN_UNIQUE};
      req_op_e op = follow_ops[kind];
      cstate_e after[3] = '{CS_I, CS_E, CS_E};
      nhn_tb_txn txn;
      nhn_tb_txn first;
      nhn_tb_txn follow;
      longint unsigned ack_at;
      longint unsigned ack;
      string what = $sformatf("opcode %0d %0d cycles after the CompAck", op, gap);

      // CleanUnique needs S, so another agent reads the line first
      if (op == REQ_CLEAN_UNIQUE) run(other, REQ_READ_SHARED, line, txn);
      agent.hold_ack = 1;
      run(a, REQ_READ_SHARED, line, first);
      follow = issue(a, op, line, '0, 1);
      wait_cycles(4);
      ack_at = now + 4;
      agent.ack_release[first.trk] = ack_at;
      follow.send_at = ack_at + longint'(gap);
      follow.hold = 0;
      wait_done(follow);
      agent.hold_ack = 0;
      agent.ack_release.delete();
      ack = ack_cycle(first);
      if (ack == 0) fail($sformatf("setup: %s: no CompAck", what));
      else if (follow.send_cycle - ack != longint'(gap))
        fail($sformatf("setup: %s: sent %0d cycles after the CompAck", what,
                       follow.send_cycle - ack));
      if (follow.err || follow.retried) fail($sformatf("%s: refused or retried", what));
      wait_cycles(20);
      expect_no_report(what);
      if (op == REQ_CLEAN_UNIQUE) expect_state(other, line, CS_I, what);
      expect_state(a, line, after[kind], what);
    endtask

    // Two CleanShared requests to one line, one cycle apart and in the classes given. Exactly
    // one is refused, and it is the second when the first has the higher class.
    task pair_in_buffer(int a, int first_class, int second_class, int k);
      nhn_tb_agent agent = env.agents[a];
      line_t line = line_at(2460 + k, 45);
      addr_t addrs[2] = '{{line, LineOffW'(0)}, {line, LineOffW'(32)}};
      int classes[2] = '{first_class, second_class};
      nhn_tb_txn txns[2];
      int refused = -1;
      string what = $sformatf("two requests in classes %0d and %0d", first_class, second_class);

      while (agent.req_credits < 2) @(posedge vif.clk);
      foreach (txns[n]) begin
        txns[n] = agent.inject_request(REQ_CLEAN_SHARED, addrs[n], 0);
        txns[n].may_pass = 1;
        agent.raw_req[agent.raw_req.size()-1].qos = class_t'(classes[n]);
      end
      foreach (txns[n]) wait_until_done(txns[n], 2000, what);
      foreach (txns[n]) if (txns[n].err) refused = (refused < 0) ? n : 2;
      $display("RESULT second_req_variants %s: %s", what,
               refused < 0 ? "none refused" : refused > 1 ? "both refused" :
               refused == 0 ? "first refused" : "second refused");
      if (refused < 0 || refused > 1) fail($sformatf("%s: not exactly one refused", what));
      else begin
        if (first_class > second_class && refused == 0)
          fail($sformatf("%s: the first, higher class request was refused", what));
        wait_reports(100);
        expect_report(what, ERR_SECOND_REQ, a, ADDR_EXACT, addrs[refused]);
      end
      expect_state(a, line, CS_I, what);
    endtask

    // The evictor and the reader share the line, and the reader's CompAck is held, so the line
    // stays busy. Every other tracker outside the eviction reserve is pinned. With fill_reserve
    // set, the eviction reserve is first taken by back-invalidations whose holder withholds its
    // responses, so that no tracker at all is free.
    int evictor = 0;
    int reader = 1;
    int taker = 2;
    int holder = NumAgents - 1;
    nhn_tb_txn pins[$];
    nhn_tb_txn held;

    task busy_line_no_tracker(line_t line, bit fill_reserve);
      nhn_tb_txn txn;
      nhn_tb_txn triggers[$];
      int unsigned free_expected = fill_reserve ? 0 : EvictReserve;
      int unsigned invalidations = 0;
      longint unsigned since = now;

      run(evictor, REQ_READ_SHARED, line, txn);
      env.agents[reader].hold_ack = 1;
      run(reader, REQ_READ_SHARED, line, held);
      expect_state(evictor, line, CS_S, "setup");

      // full sets, each overflowed once while the holder keeps its responses
      if (fill_reserve) begin
        for (int set = 0; set < EvictReserve; set++)
          for (int way = 0; way < SfWays; way++)
            run(holder, REQ_READ_SHARED, line_at(2400 + set, 50 + way), txn);
        env.agents[holder].hold_snp_resp = 1;
        for (int set = 0; set < EvictReserve; set++)
          triggers.push_back(issue(taker, REQ_READ_SHARED, line_at(2400 + set, 50 + SfWays)));
        foreach (triggers[k]) wait_done(triggers[k]);
        wait_cycles(50);
        foreach (env.agents[holder].snp_log[k]) begin
          if (env.agents[holder].snp_log[k].cycle >= since &&
              env.agents[holder].snp_log[k].flit.opcode == SNP_CLEAN_INVALID)
            invalidations++;
        end
        if (invalidations != EvictReserve)
          fail($sformatf("setup: %0d back-invalidations in flight, expected %0d", invalidations,
                         EvictReserve));
      end

      pins.delete();
      for (int k = 0; k < NumTrackers - EvictReserve - 1; k++) begin
        int a = k % NumAgents;
        env.agents[a].hold_ack = 1;
        pins.push_back(issue(a, REQ_READ_SHARED, line_at(2310 + k, 44)));
      end
      foreach (pins[k]) wait_done(pins[k]);
      retry_stats.mark_free();
      wait_cycles(4);
      if (retry_stats.free_min != free_expected)
        fail($sformatf("setup: %0d trackers free after pinning, expected %0d",
                       retry_stats.free_min, free_expected));
    endtask

    task wait_retried(nhn_tb_txn txn, int unsigned limit, string what);
      int unsigned waited = 0;
      while (!txn.retried && !txn.done && waited < limit) begin
        @(posedge vif.clk);
        waited++;
      end
    endtask

    // With only the eviction reserve free, the admission rule gives no tracker to an Evict
    // that must chain, so it is retried.
    task test_evict_reserve_retry();
      line_t line = line_at(2301, 43);
      nhn_tb_txn evict;
      nhn_tb_txn txn;
      wait_init();
      mark_errors();
      busy_line_no_tracker(line, 0);
      retry_stats.mark_free();
      evict = issue(evictor, REQ_EVICT, line);
      wait_retried(evict, 300, "Evict with the eviction reserve free");
      $display("RESULT evict_reserve_retry retried %0d done %0d, fewest free trackers %0d",
               evict.retried, evict.done, retry_stats.free_min);
      if (!evict.retried)
        fail($sformatf("Evict to a busy line with only the eviction reserve free was not retried (fewest free trackers %0d)",
                       retry_stats.free_min));

      // the Evict completes once the line is free, granted or chained
      env.agents[reader].ack_release[held.trk] = now + 1;
      wait_done(evict);
      release_all_acks();
      mark_snoops(line);
      run(taker, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "ReadUnique after the Evict");
      expect_snoops(line, mask(reader), "ReadUnique after the Evict");
      retry_stats.check_settled("Evict with the eviction reserve free");
      finish_traffic();
      expect_no_report("Evict with the eviction reserve free");
    endtask

    // An Evict is retried for lack of a tracker while its line is busy, is granted, and before
    // its resend another agent takes the line, so the granted Evict must chain.
    task test_evict_grant_bounce();
      int probe = 3;
      line_t line = line_at(2300, 43);
      nhn_tb_txn evict;
      nhn_tb_txn taken;
      nhn_tb_txn txn;
      int unsigned waited = 0;
      wait_init();
      mark_errors();
      busy_line_no_tracker(line, 1);

      evict = issue(evictor, REQ_EVICT, line);
      wait_retried(evict, 2000, "Evict with no tracker free");
      if (!evict.retried) begin
        fail("Evict to a busy line with no tracker free was not retried");
        finish_report();
      end
      evict.hold = 1;

      // the reader's tracker frees and the Evict's grant holds it
      env.agents[reader].ack_release[held.trk] = now + 1;
      while (!evict.granted) begin
        if (waited++ > 2000) begin
          fail("no CreditGrant for the retried Evict");
          finish_report();
        end
        @(posedge vif.clk);
      end

      // one pinned tracker frees for the taker, which reads the line before the resend
      env.agents[pins[0].agent].ack_release[pins[0].trk] = now + 1;
      wait_cycles(40);
      mark_snoops(line);
      taken = issue(taker, REQ_READ_UNIQUE, line);
      wait_done(taken);
      expect_grant(taken, CS_E, 1, "ReadUnique between grant and resend");
      expect_snoops(line, mask(evictor, reader), "ReadUnique between grant and resend");
      if (taken.retried) fail("ReadUnique between grant and resend was retried");

      // the granted Evict meets the line busy and waits for the taker's CompAck
      evict.hold = 0;
      wait_sent(evict);
      wait_cycles(60);
      if (evict.done) fail("granted Evict completed while the line was held by a ReadUnique");
      env.agents[taker].ack_release[taken.trk] = now + 1;
      wait_done(evict);
      $display("RESULT evict_grant_bounce RetryAck %0d CreditGrant %0d resends %0d",
               retry_stats.retries[evictor][0], retry_stats.grants[evictor][0],
               retry_stats.resends[evictor][0]);
      if (retry_stats.retries[evictor][0] != 1 || retry_stats.grants[evictor][0] != 1 ||
          retry_stats.resends[evictor][0] != 1)
        fail("the Evict was not retried, granted and resent exactly once");
      env.agents[holder].hold_snp_resp = 0;
      release_all_acks();

      // the entry lists the taker alone
      mark_snoops(line);
      run(probe, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared after the Evict");
      expect_snoops(line, mask(taker), "ReadShared after the Evict");
      expect_state(taker, line, CS_S, "ReadShared after the Evict");
      retry_stats.check_settled("granted Evict bounced");
      finish_traffic();
      expect_no_report("granted Evict bounced");
    endtask
