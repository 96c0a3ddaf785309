    function bit is_bank_wait_test(string name);
      return name == "bank_wait_bound";
    endfunction

    task run_bank_wait_test(string name, output bit found);
      found = 1;
      case (name)
        "bank_wait_bound": test_bank_wait_bound(name);
        default: found = 0;
      endcase
    endtask

    // traffic of the busy-bank case
    localparam int unsigned BankLoadLines = 12;
    localparam int unsigned BankLoadDepth = 6;
    localparam int unsigned BankSideLines = 6;
    localparam int unsigned BankSideDepth = 2;
    localparam int unsigned BankWarmCycles = 2000;
    localparam int unsigned BankWaitLimit = 12000;
    localparam int unsigned BankWaitBound = 1000;
    localparam int unsigned BankLoadLeast = 100;
    localparam int unsigned BankTag = 600;

    line_t bank_lines[NumAgents][$];
    int unsigned bank_depth[NumAgents];
    class_t bank_class[NumAgents];
    bit bank_rows_used[int unsigned];
    nhn_tb_txn bank_txns[$];
    bit bank_on;

    // a set of the bank that no other line of the case uses
    function set_t bank_set(int unsigned bank);
      int unsigned row;
      do row = $urandom % SfRows; while (bank_rows_used.exists(row * SfBanks + bank));
      bank_rows_used[row*SfBanks+bank] = 1;
      return set_t'(row * SfBanks + bank);
    endfunction

    // ReadShared of an own line held in I, Evict of one held in S or E
    function void bank_requests();
      if (!bank_on) return;
      foreach (env.agents[a]) begin
        nhn_tb_agent agent = env.agents[a];
        int unsigned count = bank_lines[a].size();
        int unsigned first;
        if (count == 0 || agent.outstanding() + agent.commit_q.size() >= int'(bank_depth[a]))
          continue;
        first = $urandom % count;
        for (int unsigned k = 0; k < count; k++) begin
          line_t line = bank_lines[a][(first+k)%count];
          cstate_e st = agent.state(line);
          bit queued = 0;
          foreach (agent.commit_q[n]) if (agent.commit_q[n].line == line) queued = 1;
          if (queued || agent.line_busy(line)) continue;
          if (st == CS_I) bank_txns.push_back(agent.request(REQ_READ_SHARED, line, bank_class[a]));
          else if (st inside {CS_S, CS_E})
            bank_txns.push_back(agent.request(REQ_EVICT, line, bank_class[a]));
          else continue;
          break;
        end
      end
    endfunction

    task bank_step();
      bank_requests();
      @(posedge vif.clk);
    endtask

    // requests of the class completed from first_cycle to last_cycle
    function int unsigned bank_done(class_t qos, longint unsigned first_cycle,
                                   longint unsigned last_cycle);
      int unsigned count = 0;
      foreach (bank_txns[k]) begin
        nhn_tb_txn txn = bank_txns[k];
        if (txn.qos == qos && txn.done && !txn.dropped && txn.done_cycle >= first_cycle &&
            txn.done_cycle <= last_cycle)
          count++;
      end
      return count;
    endfunction

    // Agents 3 and up keep BankLoadDepth class 3 requests outstanding on lines of one SF bank,
    // and agents 1 and 2 keep BankSideDepth class 0 requests outstanding on lines of another.
    // After BankWarmCycles agent 0 sends one class 0 ReadShared to a fresh line of the loaded
    // bank, which must complete within BankWaitBound cycles of its first REQ. The small build
    // has one bank, so there every line shares it.
    task test_bank_wait_bound(string name);
      retry_cfg_t cfg;
      nhn_tb_txn read;
      line_t read_line;
      int unsigned seed = 1;
      int unsigned bank;
      int unsigned side_bank;
      longint unsigned start;
      longint unsigned issued;
      longint unsigned first_req = 0;
      longint unsigned stop;
      longint unsigned ack;
      longint unsigned waited;
      longint unsigned wait_end;
      int unsigned warm_load;
      int unsigned warm_side;
      int unsigned wait_load;
      int unsigned wait_side;
      bit in_time;
      string late;
      cfg.reserve = '{0, 0, 0, 0};
      cfg.aging = '{155, 255, 255, 255};

      // the seed picks the loaded bank, so seeds 1 to 4 cover every bank of the large build
      void'($value$plusargs("SEED=%d", seed));
      bank = seed % SfBanks;
      side_bank = (SfBanks > 1) ? (bank + 1 + $urandom % (SfBanks - 1)) % SfBanks : bank;

      // own lines, each in a set of its own
      bank_rows_used.delete();
      bank_txns.delete();
      foreach (env.agents[a]) begin
        int unsigned lines = 0;
        bank_lines[a].delete();
        bank_depth[a] = 0;
        bank_class[a] = class_t'(0);
        if (a >= 3) begin
          lines = BankLoadLines;
          bank_depth[a] = BankLoadDepth;
          bank_class[a] = class_t'(3);
        end else if (a >= 1) begin
          lines = BankSideLines;
          bank_depth[a] = BankSideDepth;
        end
        for (int unsigned k = 0; k < lines; k++)
          bank_lines[a].push_back(make_line(tag_t'(BankTag + a),
                                            bank_set(a >= 3 ? bank : side_bank)));
      end
      read_line = make_line(tag_t'(BankTag), bank_set(bank));

      traffic_knobs(0, 0, 100, 0);
      mem_fixed = 1;
      mem_fixed_latency = 10;
      mem_fixed_write_latency = 2;
      wait_init();
      program_retry(cfg);
      mark_errors();

      // load the bank
      bank_on = 1;
      start = now;
      repeat (BankWarmCycles) bank_step();
      warm_load = bank_done(class_t'(3), start, now);
      warm_side = bank_done(class_t'(0), start, now);
      $display("RESULT %s bank %0d loaded, side bank %0d, first %0d cycles: class 3 completions %0d, class 0 completions %0d",
               name, bank, side_bank, BankWarmCycles, warm_load, warm_side);
      if (warm_load < BankLoadLeast)
        fail($sformatf("%s: case not reached: %0d class 3 requests completed in the first %0d cycles, expected at least %0d",
                       name, warm_load, BankWarmCycles, BankLoadLeast));

      // the read waits under the load; a RetryAck clears sent until the granted resend
      read = issue(0, REQ_READ_SHARED, read_line, class_t'(0));
      issued = now;
      while (!(read.done && ack_cycle(read) != 0) && now - issued < BankWaitLimit) begin
        if (first_req == 0 && read.sent) first_req = read.send_cycle;
        bank_step();
      end
      stop = now;
      in_time = read.done && ack_cycle(read) != 0;
      bank_on = 0;
      finish_traffic();
      retry_stats.check_settled(name);
      expect_no_report(name);

      // wait from the first REQ to the CompAck
      ack = ack_cycle(read);
      if (first_req == 0) first_req = read.send_cycle;
      wait_end = in_time ? ack : stop;
      waited = (ack != 0) ? ack - first_req : now - first_req;
      wait_load = bank_done(class_t'(3), first_req, wait_end);
      wait_side = bank_done(class_t'(0), first_req, wait_end);
      late = in_time ? "" : " after the traffic stopped";
      $display("RESULT %s wait %0d cycles, REQ in cycle %0d, CompAck in cycle %0d%s, RetryAck %0d",
               name, waited, first_req, ack, late, retry_stats.retries[0][0]);
      $display("RESULT %s during the wait (cycles %0d to %0d): class 3 completions %0d, class 0 completions %0d",
               name, first_req, wait_end, wait_load, wait_side);
      expect_grant(read, CS_E, 1, "ReadShared to the loaded bank");
      if (read.err) fail($sformatf("%s: ReadShared to the loaded bank carries err", name));
      if (!in_time)
        fail($sformatf("%s: agent 0 ReadShared to bank %0d not complete %0d cycles after its REQ while the traffic ran, complete %0d cycles after its REQ once it stopped, bound %0d",
                       name, bank, stop - first_req, waited, BankWaitBound));
      else if (waited > BankWaitBound)
        fail($sformatf("%s: agent 0 ReadShared to bank %0d waited %0d cycles from its REQ to its CompAck, bound %0d",
                       name, bank, waited, BankWaitBound));
      foreach (bank_txns[k])
        if (bank_txns[k].dropped)
          fail($sformatf("%s: agent %0d request to line %h broke an agent rule", name,
                         bank_txns[k].agent, bank_txns[k].line));
    endtask
