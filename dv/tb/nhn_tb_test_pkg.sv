package nhn_tb_test_pkg;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;
  import nhn_tb_apb_pkg::*;

  class nhn_tb_tests;
    virtual nhn_tb_ctrl_if vif;
    nhn_tb_env env;
    string test_name;

    function new(virtual nhn_tb_ctrl_if vif, nhn_tb_env env, string test_name);
      this.vif = vif;
      this.env = env;
      this.test_name = test_name;
    endfunction

    function void traffic();
      if (traffic_random) random_traffic();
      if (traffic_stream) stream_traffic();
    endfunction

    function int unsigned cycle_limit();
      return test_cycle_limit(test_name);
    endfunction

    task execute();
      reset_home(10);
      run_test(test_name);
      expect_claimed();
      finish_report();
    endtask

    task reset_home(int unsigned cycles);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      env.model.clear();
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    function void finish_report();
      if (retry_stats != null) retry_stats.report();
      if (error_count == 0) begin
        $display("TEST %s PASSED", test_name);
        $finish;
      end else begin
        $display("TEST %s FAILED: %s", test_name, first_error);
        $fatal(1, "%0d errors", error_count);
      end
    endfunction

    bit traffic_random;
    bit traffic_stream;
    int unsigned issue_pct = 30;
    int unsigned max_outstanding = 6;

    // line pools for random traffic
    line_t hot_lines[$];
    line_t hot_set_lines[$];
    line_t pool_lines[$];

    // streaming generator state
    bit stream_random;
    bit stream_classes;
    int unsigned stream_sets;
    int unsigned stream_tag_base;
    int unsigned stream_count[NumAgents];
    bit stream_used[line_t];

    // window variant: a set number of reads in flight per agent, each from its own start set,
    // and one Evict of a line outside the window for every fill
    bit stream_window;
    int unsigned stream_reads;
    int unsigned stream_start[NumAgents];
    nhn_tb_txn stream_open[NumAgents][$];
    line_t stream_outside[NumAgents][$];
    int unsigned stream_fill_mark[NumAgents];
    int unsigned stream_evicts[NumAgents];
    nhn_tb_txn stream_evict_txns[$];
    bit stream_outside_empty[NumAgents];

    // random traffic
    function line_t random_line();
      int unsigned roll = $urandom % 100;
      if (roll < 40) return hot_lines[$urandom%hot_lines.size()];
      if (roll < 70) return hot_set_lines[$urandom%hot_set_lines.size()];
      return pool_lines[$urandom%pool_lines.size()];
    endfunction

    function req_op_e random_op(cstate_e st, output bit local_only);
      int unsigned roll = $urandom % 100;
      local_only = 0;
      case (st)
        CS_I: begin
          if (atomic_pct > 0 && chance(atomic_pct)) return REQ_ATOMIC_ADD;
          if (roll < 45) return REQ_READ_SHARED;
          if (roll < 75) return REQ_READ_UNIQUE;
          if (roll < 80) return REQ_MAKE_UNIQUE;
          if (roll < 87) return REQ_CLEAN_SHARED;
          if (roll < 96) return REQ_CLEAN_INVALID;
          return REQ_MAKE_INVALID;
        end
        CS_S: begin
          if (roll < 40) return REQ_CLEAN_UNIQUE;
          if (roll < 50) return REQ_READ_UNIQUE;
          if (roll < 58) return REQ_MAKE_UNIQUE;
          if (roll < 85) return REQ_EVICT;
          if (roll < 92) return REQ_CLEAN_SHARED;
          local_only = 1;
          return REQ_EVICT;
        end
        CS_E: begin
          if (roll < 45) begin
            local_only = 1;
            return REQ_READ_SHARED;
          end
          if (roll < 65) return REQ_EVICT;
          if (roll < 73) return REQ_WRITE_BACK_FULL;
          if (roll < 90) return REQ_CLEAN_SHARED;
          local_only = 1;
          return REQ_EVICT;
        end
        CS_M: begin
          if (roll < 40) begin
            local_only = 1;
            return REQ_READ_SHARED;
          end
          if (roll < 80) return REQ_WRITE_BACK_FULL;
          return REQ_WRITE_CLEAN_FULL;
        end
        default: begin
          if (roll < 40) return REQ_CLEAN_UNIQUE;
          if (roll < 50) return REQ_MAKE_UNIQUE;
          if (roll < 80) return REQ_WRITE_BACK_FULL;
          return REQ_WRITE_CLEAN_FULL;
        end
      endcase
    endfunction

    function void random_traffic();
      foreach (env.agents[a]) begin
        nhn_tb_agent agent = env.agents[a];
        line_t line;
        cstate_e st;
        req_op_e op;
        bit local_only;
        if (!chance(
                issue_pct
            ) || agent.commit_q.size() > 0 || agent.outstanding() >= int'(max_outstanding))
          continue;
        if (agent.paused || agent.disconnected) continue;
        line = random_line();
        if (agent.line_busy(line)) continue;
        st = agent.state(line);
        op = random_op(st, local_only);
        if (local_only) begin
          // a store into M or E, or a silent drop of a clean line
          if (op == REQ_READ_SHARED) void'(agent.store(line));
          else void'(agent.drop(line));
        end else begin
          nhn_tb_txn txn = agent.request(op, line, class_t'($urandom % NumClasses));
          if (is_atomic(op)) random_operands(txn);
        end
      end
    endfunction

    // streaming ReadShared misses to fresh lines
    function line_t stream_line(int a);
      line_t line;
      int unsigned index;
      do begin
        if (stream_random) begin
          index = ($urandom % 32'h0001_0000) * NumAgents + a;
          line = make_line(tag_t'(stream_tag_base + index / stream_sets),
                           set_t'($urandom % stream_sets));
        end else if (stream_window) begin
          index = stream_start[a] + stream_count[a];
          stream_count[a]++;
          line = make_line(tag_t'(stream_tag_base + (index / stream_sets) * NumAgents + a),
                           set_t'(index % stream_sets));
        end else begin
          index = stream_count[a] * NumAgents + a;
          stream_count[a]++;
          line =
              make_line(tag_t'(stream_tag_base + index / stream_sets), set_t'(index % stream_sets));
        end
      end while (stream_used.exists(
          line
      ));
      stream_used[line] = 1;
      return line;
    endfunction

    function void window_traffic(int a);
      nhn_tb_agent agent = env.agents[a];
      class_t qos = stream_classes ? class_t'(a % NumClasses) : '0;

      // one Evict outside the window per fill
      while (stream_evicts[a] < agent.fills - stream_fill_mark[a]) begin
        line_t line;
        if (stream_outside[a].size() == 0) begin
          stream_outside_empty[a] = 1;
          break;
        end
        line = stream_outside[a].pop_front();
        if (!(agent.state(line) inside {CS_E, CS_S}) || agent.line_busy(line)) continue;
        stream_evict_txns.push_back(agent.request(REQ_EVICT, line, qos));
        stream_evicts[a]++;
      end

      // fresh reads in flight
      for (int k = stream_open[a].size() - 1; k >= 0; k--)
        if (stream_open[a][k].done) stream_open[a].delete(k);
      while (stream_open[a].size() < stream_reads)
        stream_open[a].push_back(agent.request(REQ_READ_SHARED, stream_line(a), qos));
    endfunction

    function void stream_traffic();
      foreach (env.agents[a]) begin
        nhn_tb_agent agent = env.agents[a];
        if (stream_window) window_traffic(a);
        else if (agent.commit_q.size() + agent.wire_q.size() < 2) begin
          void'(agent.request(REQ_READ_SHARED, stream_line(a),
                              stream_classes ? class_t'(a % NumClasses) : '0));
        end
      end
    endfunction

    int snoop_mark[NumAgents];
    longint unsigned mark_cycle;

    // error reports are peeked inside the home, and one the test does not expect fails it
    int unsigned err_mark;
    int unsigned err_claimed;

    typedef enum {
      ADDR_ANY,
      ADDR_EXACT,
      ADDR_LINE_OR_BYTE
    } addr_rule_e;

    function void mark_errors();
      err_mark = err_log.size();
    endfunction

    task wait_reports(int unsigned limit);
      int unsigned waited = 0;
      while (err_log.size() == err_mark && waited < limit) begin
        @(posedge vif.clk);
        waited++;
      end
      wait_cycles(30);
    endtask

    // between one and most reports since the mark, of the kind (or alt_kind) from the source
    function void expect_report(string what, err_kind_e kind, int src, addr_rule_e rule = ADDR_ANY,
                                addr_t addr = '0, err_kind_e alt_kind = ERR_NONE,
                                int unsigned most = 1);
      int unsigned count = err_log.size() - err_mark;
      if (count == 0 || count > most)
        fail($sformatf("%s: %0d error reports, expected %s", what, count,
                       most > 1 ? $sformatf("1 to %0d", most) : "1"));
      for (int k = err_mark; k < err_log.size(); k++) begin
        err_rec_t rec = err_log[k];
        bit addr_ok;
        case (rule)
          ADDR_EXACT: addr_ok = rec.addr == addr;
          ADDR_LINE_OR_BYTE: addr_ok = rec.addr == addr || rec.addr == {addr_line(addr), LineOffW'(0)};
          default: addr_ok = 1;
        endcase
        if ((rec.kind != kind && (alt_kind == ERR_NONE || rec.kind != alt_kind)) ||
            (src >= 0 && int'(rec.src) != src) || !addr_ok) begin
          fail($sformatf("%s: seen %s, expected %s from source %0d%s", what, err_text(rec),
                         kind.name(), src, rule == ADDR_ANY ? "" : $sformatf(" at %h", addr)));
        end
      end
      err_claimed += count;
      mark_errors();
    endfunction

    function void expect_no_report(string what);
      for (int k = err_mark; k < err_log.size(); k++)
        fail($sformatf("%s: unexpected error report %s", what, err_text(err_log[k])));
      err_claimed += err_log.size() - err_mark;
      mark_errors();
    endfunction

    function void expect_claimed();
      if (err_log.size() > err_claimed) begin
        fail($sformatf("%0d error reports that the test did not expect, the first %s",
                       err_log.size() - err_claimed, err_text(err_log[0])));
      end
    endfunction

    virtual function int unsigned test_cycle_limit(string name);
      if (name.len() > 5 && name.substr(0, 4) == "tput_") return 120000;
      if (name.len() >= 6 && name.substr(0, 5) == "random") return 150000;
      if (name == "wb_stream") return 60000;
      if (name == "m2_last_tracker_p0_p3") return 150000;
      if (is_ctl_test(name)) return ctl_cycle_limit(name);
      if (is_cover_test(name)) return 250000;
      if (is_turn_grant_test(name)) return 400000;
      if (is_bank_wait_test(name)) return 60000;
      return 40000;
    endfunction

    function line_t line_at(int unsigned set, int unsigned tag);
      return make_line(tag_t'(tag), set_t'(set));
    endfunction

    function nhn_tb_txn issue(int a, req_op_e op, line_t line, class_t qos = '0, bit hold = 0);
      return env.agents[a].request(op, line, qos, hold);
    endfunction

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    task wait_init();
      int unsigned waited = 0;
      forever begin
        bit ready = 1;
        foreach (env.agents[a]) if (env.agents[a].req_credit_total == 0) ready = 0;
        if (ready) break;
        if (waited > 6000) begin
          fail("no REQ credit within 6000 cycles of reset");
          finish_report();
        end
        @(posedge vif.clk);
        waited++;
      end
      wait_cycles(4);
    endtask

    task wait_done(nhn_tb_txn txn, int unsigned limit = 5000);
      int unsigned waited = 0;
      while (!txn.done) begin
        if (waited > limit) begin
          fail($sformatf(
               "agent %0d opcode %0d line %h not complete after %0d cycles",
               txn.agent,
               txn.op,
               txn.line,
               limit
               ));
          finish_report();
        end
        @(posedge vif.clk);
        waited++;
      end
      if (txn.dropped)
        fail($sformatf(
             "agent %0d opcode %0d line %h broke an agent rule", txn.agent, txn.op, txn.line));
      @(posedge vif.clk);
    endtask

    task run(int a, req_op_e op, line_t line, output nhn_tb_txn txn);
      txn = issue(a, op, line);
      wait_done(txn);
    endtask

    task wait_quiet(int unsigned limit);
      int unsigned waited = 0;
      while (!env.idle()) begin
        if (waited > limit) begin
          fail($sformatf("transactions still outstanding after %0d cycles", limit));
          foreach (env.agents[a]) begin
            foreach (env.agents[a].busy[line]) begin
              $display("  agent %0d opcode %0d line %h sent %0d", a, env.agents[a].busy[line].op,
                       line, env.agents[a].busy[line].sent);
            end
          end
          finish_report();
        end
        @(posedge vif.clk);
        waited++;
      end
    endtask

    // memory writes have landed once no AW is open and none arrives for a while
    task wait_memory(int unsigned quiet);
      int unsigned still = 0;
      int unsigned last = mem_aw_count;
      int unsigned waited = 0;
      while (still < quiet) begin
        if (mem_aw_count != last || mem_aw_lines.size() != 0) still = 0;
        else still++;
        last = mem_aw_count;
        if (waited++ > 20000) begin
          fail("memory writes still open after 20000 cycles");
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    function void expect_state(int a, line_t line, cstate_e st, string what);
      cstate_e seen = env.agents[a].state(line);
      if (seen != st) begin
        fail($sformatf(
             "%s: agent %0d holds line %h in %s, expected %s",
             what,
             a,
             line,
             state_name(
                 seen
             ),
             state_name(
                 st
             )
             ));
      end
    endfunction

    function void expect_grant(nhn_tb_txn txn, cstate_e st, bit with_data, string what);
      if (txn.grant != st) begin
        fail($sformatf(
             "%s: agent %0d granted %s, expected %s",
             what,
             txn.agent,
             state_name(
                 txn.grant
             ),
             state_name(
                 st
             )
             ));
      end
      if (txn.got_data != with_data) begin
        fail($sformatf(
             "%s: agent %0d completion %s data", what, txn.agent, with_data ? "without" : "with"));
      end
    endfunction

    function void mark_snoops(line_t line);
      foreach (env.agents[a]) snoop_mark[a] = env.agents[a].snoops_seen(line);
      mark_cycle = now;
    endfunction

    // exactly the agents in the mask got a snoop for the line since the mark
    function void expect_snoops(line_t line, agent_mask_t targets, string what);
      foreach (env.agents[a]) begin
        int fresh = env.agents[a].snoops_seen(line) - snoop_mark[a];
        if (targets[a] && fresh == 0) fail($sformatf("%s: agent %0d was not snooped", what, a));
        if (!targets[a] && fresh != 0) fail($sformatf("%s: agent %0d was snooped", what, a));
      end
    endfunction

    function bit snooped_with(int a, line_t line, snp_op_e op, bit fwd);
      foreach (env.agents[a].snp_log[k]) begin
        snp_rec_t rec = env.agents[a].snp_log[k];
        if (rec.cycle >= mark_cycle && rec.flit.line == line && rec.flit.opcode == op && rec.flit.fwd == fwd)
          return 1;
      end
      return 0;
    endfunction

    // cycle of the first RSP_IN flit of this kind for the tracker, 0 if none
    function longint unsigned rspi_cycle(int a, rspi_op_e op, trk_t trk, longint unsigned since);
      foreach (env.agents[a].rspi_log[k]) begin
        rspi_rec_t rec = env.agents[a].rspi_log[k];
        if (rec.cycle >= since && rec.flit.opcode == op && rec.flit.trk == trk) return rec.cycle;
      end
      return 0;
    endfunction

    function void expect_stalls();
      string channels[$] = '{
          "REQ",
          "SNP",
          "RSP_IN",
          "RSP_OUT",
          "DAT_IN",
          "DAT_OUT",
          "AR",
          "AW",
          "W",
          "R",
          "B"
      };
      foreach (channels[k]) begin
        if (!stall_count.exists(channels[k])) fail($sformatf("no backpressure on %s", channels[k]));
        else $display("RESULT stall_cycles %s %0d", channels[k], stall_count[channels[k]]);
      end
    endfunction

    function agent_mask_t mask(int a0, int a1 = -1, int a2 = -1, int a3 = -1);
      agent_mask_t value = '0;
      if (a0 >= 0) value[a0] = 1'b1;
      if (a1 >= 0) value[a1] = 1'b1;
      if (a2 >= 0) value[a2] = 1'b1;
      if (a3 >= 0) value[a3] = 1'b1;
      return value;
    endfunction

    // back-invalidation snoops for a set since the mark
    function void evicted_lines(int unsigned set, output line_t lines[$]);
      bit seen[line_t];
      lines.delete();
      foreach (env.agents[a]) begin
        foreach (env.agents[a].snp_log[k]) begin
          snp_rec_t rec = env.agents[a].snp_log[k];
          if (rec.cycle >= mark_cycle && rec.flit.opcode == SNP_CLEAN_INVALID && line_set(
                  rec.flit.line
              ) == set_t'(set) && !seen.exists(
                  rec.flit.line
              )) begin
            seen[rec.flit.line] = 1;
            lines.push_back(rec.flit.line);
          end
        end
      end
    endfunction

    task wait_snoop(int a, line_t line);
      int unsigned waited = 0;
      while (!env.agents[a].snoop_pending(
          line, 0
      )) begin
        if (waited++ > 3000) begin
          fail($sformatf("agent %0d never snooped for line %h", a, line));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    function void report_target(string name, real value, real limit, bit at_most);
      $display("TARGET %s %0.3f %0.3f", name, value, limit);
      if (at_most ? value > limit : value < limit)
        fail($sformatf("target %s missed: %0.3f against %0.3f", name, value, limit));
    endfunction

    // stop traffic, write back every dirty line and compare memory with the model
    task finish_traffic();
      traffic_random = 0;
      traffic_stream = 0;
      foreach (env.agents[a]) begin
        env.agents[a].capacity = 0;
        env.agents[a].hold_snp = 0;
        env.agents[a].hold_snp_resp = 0;
        env.agents[a].hold_ack = 0;
        foreach (env.agents[a].wire_q[k]) env.agents[a].wire_q[k].hold = 0;
      end
      mem_hold_aw = 0;
      mem_hold_b = 0;
      wait_quiet(30000);
      foreach (env.agents[a]) begin
        foreach (env.agents[a].cache[line]) begin
          if (is_dirty_state(env.agents[a].cache[line].st))
            void'(issue(a, REQ_WRITE_BACK_FULL, line));
        end
      end
      wait_quiet(30000);
      wait_memory(400);
      foreach (env.model.latest[line]) begin
        if (!env.model.possible(line, mem_read(line)))
          fail($sformatf("memory holds a stale value for line %h", line));
      end
      env.check_all(1);
    endtask

    task test_smoke();
      nhn_tb_txn txn;
      line_t line = line_at(5, 11);
      wait_init();
      run(0, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared miss");
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared of an E line");
      expect_state(0, line, CS_S, "owner after forwarding");
      void'(env.agents[1].drop(line));
      finish_traffic();
    endtask

    task test_read_states();
      nhn_tb_txn txn;
      line_t line;
      wait_init();

      // miss, then a forward from E, then memory behind a clean pointer owner
      line = line_at(20, 1);
      mark_snoops(line);
      run(0, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared miss");
      expect_snoops(line, '0, "ReadShared miss");
      mark_snoops(line);
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared of U");
      expect_snoops(line, mask(0), "ReadShared of U");
      if (!snooped_with(0, line, SNP_SHARED, 1))
        fail("ReadShared of U: owner not sent SnpShared with forward");
      expect_state(0, line, CS_S, "ReadShared of U");
      mark_snoops(line);
      run(2, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared of O with clean owner");
      expect_snoops(line, SfPairVector ? mask(0) : mask(0, 1), "ReadShared of O with clean owner");

      // the third holder puts the entry in vector mode, or the exact vector
      mark_snoops(line);
      run(3, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared of a vector entry");
      expect_snoops(line, mask(0, 1, 2), "ReadShared of a vector entry");

      // ReadUnique from S returns the entry to one exact holder
      mark_snoops(line);
      run(0, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "ReadUnique from S over a vector");
      expect_snoops(line, mask(1, 2, 3), "ReadUnique from S over a vector");
      expect_state(1, line, CS_I, "ReadUnique from S over a vector");
      expect_state(3, line, CS_I, "ReadUnique from S over a vector");
      mark_snoops(line);
      run(1, REQ_READ_SHARED, line, txn);
      expect_snoops(line, mask(0), "ReadShared after the switch back");
      expect_grant(txn, CS_S, 1, "ReadShared after the switch back");

      // ReadUnique of a line held E elsewhere
      line = line_at(21, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "ReadUnique miss");
      mark_snoops(line);
      run(1, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "ReadUnique of U");
      expect_snoops(line, mask(0), "ReadUnique of U");
      if (!snooped_with(0, line, SNP_UNIQUE, 1))
        fail("ReadUnique of U: owner not sent SnpUnique with forward");
      expect_state(0, line, CS_I, "ReadUnique of U");

      // an S entry in pointer mode; the exact vector stays O without the evicted bit
      line = line_at(22, 1);
      run(0, REQ_READ_SHARED, line, txn);
      run(1, REQ_READ_SHARED, line, txn);
      run(0, REQ_EVICT, line, txn);
      mark_snoops(line);
      run(2, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared of S");
      expect_snoops(line, SfPairVector ? '0 : mask(1), "ReadShared of S");
      mark_snoops(line);
      run(3, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "ReadUnique of S");
      expect_snoops(line, mask(1, 2), "ReadUnique of S");
      if (!snooped_with(1, line, SNP_UNIQUE, !SfPairVector))
        fail("ReadUnique of S: sharer sent the wrong SnpUnique");
      finish_traffic();
    endtask

    task test_direct_transfer();
      nhn_tb_txn txn;
      line_t line;
      wait_init();

      // from M, then from O behind a vector
      line = line_at(30, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      if (!env.agents[0].store(line)) fail("store into E refused");
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "forward from M");
      expect_state(0, line, CS_O, "forward from M");
      run(2, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "forward from O");
      expect_state(0, line, CS_O, "forward from O");
      mark_snoops(line);
      run(3, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_M, 1, "ReadUnique forward from O");
      expect_snoops(line, mask(0, 1, 2), "ReadUnique forward from O");
      foreach (env.agents[a]) if (a < 3) expect_state(a, line, CS_I, "ReadUnique forward from O");

      // from E
      line = line_at(31, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      run(1, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "forward from E");

      // from O with a pointer owner
      line = line_at(32, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(1, REQ_READ_SHARED, line, txn);
      mark_snoops(line);
      run(2, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_M, 1, "ReadUnique of pointer O");
      if (!snooped_with(0, line, SNP_UNIQUE, 1))
        fail("ReadUnique of pointer O: owner not forwarded");
      if (!snooped_with(1, line, SNP_UNIQUE, !SfPairVector))
        fail("ReadUnique of O: sharer not invalidated");

      // a forwarding snoop that finds a silently dropped E line
      line = line_at(33, 1);
      run(0, REQ_READ_SHARED, line, txn);
      void'(env.agents[0].drop(line));
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "forward miss, ReadShared");
      line = line_at(34, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].drop(line));
      run(1, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "forward miss, ReadUnique");
      finish_traffic();
    endtask

    task test_upgrade();
      nhn_tb_txn txn;
      line_t line;
      wait_init();

      // CleanUnique from S, exactly listed
      line = line_at(40, 1);
      run(0, REQ_READ_SHARED, line, txn);
      run(1, REQ_READ_SHARED, line, txn);
      mark_snoops(line);
      run(0, REQ_CLEAN_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 0, "CleanUnique from S");
      expect_snoops(line, mask(1), "CleanUnique from S");
      if (!snooped_with(1, line, SNP_MAKE_INVALID, 0))
        fail("CleanUnique from S: sharer not sent SnpMakeInvalid");
      expect_state(0, line, CS_E, "CleanUnique from S");

      // CleanUnique from O goes to M
      line = line_at(41, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(1, REQ_READ_SHARED, line, txn);
      run(0, REQ_CLEAN_UNIQUE, line, txn);
      expect_state(0, line, CS_M, "CleanUnique from O");
      expect_state(1, line, CS_I, "CleanUnique from O");

      // CleanUnique from S while another agent owns the line dirty
      line = line_at(42, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(1, REQ_READ_SHARED, line, txn);
      run(1, REQ_CLEAN_UNIQUE, line, txn);
      expect_state(1, line, CS_M, "CleanUnique beside a dirty owner");
      expect_state(0, line, CS_I, "CleanUnique beside a dirty owner");

      // MakeUnique from I
      line = line_at(43, 1);
      run(0, REQ_READ_SHARED, line, txn);
      run(1, REQ_READ_SHARED, line, txn);
      mark_snoops(line);
      run(2, REQ_MAKE_UNIQUE, line, txn);
      expect_grant(txn, CS_M, 0, "MakeUnique");
      expect_snoops(line, mask(0, 1), "MakeUnique");
      expect_state(0, line, CS_I, "MakeUnique");
      run(3, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared after MakeUnique");
      finish_traffic();
    endtask

    task test_copy_back();
      nhn_tb_txn txn;
      line_t line;
      wait_init();

      // WriteBackFull from M, then a miss that snoops nobody
      line = line_at(50, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(0, REQ_WRITE_BACK_FULL, line, txn);
      wait_memory(200);
      if (mem_read(line) != env.model.value(line)) fail("WriteBackFull: memory not written");
      mark_snoops(line);
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared after WriteBackFull");
      expect_snoops(line, '0, "ReadShared after WriteBackFull");

      // WriteCleanFull keeps an E copy that is still listed
      line = line_at(51, 1);
      run(2, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[2].store(line));
      run(2, REQ_WRITE_CLEAN_FULL, line, txn);
      expect_state(2, line, CS_E, "WriteCleanFull");
      wait_memory(200);
      if (mem_read(line) != env.model.value(line)) fail("WriteCleanFull: memory not written");
      mark_snoops(line);
      run(3, REQ_READ_SHARED, line, txn);
      expect_snoops(line, mask(2), "ReadShared after WriteCleanFull");

      // WriteBackFull from O leaves a clean S entry
      line = line_at(52, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(1, REQ_READ_SHARED, line, txn);
      run(0, REQ_WRITE_BACK_FULL, line, txn);
      mark_snoops(line);
      run(2, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared after WriteBackFull from O");
      expect_snoops(line, SfPairVector ? '0 : mask(1), "ReadShared after WriteBackFull from O");

      // Evict removes the only holder
      line = line_at(53, 1);
      run(0, REQ_READ_SHARED, line, txn);
      run(0, REQ_EVICT, line, txn);
      mark_snoops(line);
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared after Evict");
      expect_snoops(line, '0, "ReadShared after Evict");

      // CleanInvalid and MakeInvalid from a non-holder
      line = line_at(54, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(1, REQ_CLEAN_INVALID, line, txn);
      expect_state(0, line, CS_I, "CleanInvalid");
      wait_memory(200);
      if (mem_read(line) != env.model.value(line)) fail("CleanInvalid: dirty data not written");
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(1, REQ_MAKE_INVALID, line, txn);
      expect_state(0, line, CS_I, "MakeInvalid");
      run(2, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared after MakeInvalid");
      finish_traffic();
    endtask

    // the copy-back is committed while the snoop waits in the agent
    task crossing(int holder, int other, req_op_e copy_op, req_op_e other_op, line_t line,
                  output nhn_tb_txn copy_txn, output nhn_tb_txn other_txn);
      env.agents[holder].hold_snp = 1;
      other_txn = issue(other, other_op, line);
      wait_snoop(holder, line);
      copy_txn = issue(holder, copy_op, line);
      while (!copy_txn.sent) @(posedge vif.clk);
      wait_cycles(12);
      env.agents[holder].hold_snp = 0;
      wait_done(other_txn);
      wait_done(copy_txn);
    endtask

    task test_crossing();
      nhn_tb_txn txn;
      nhn_tb_txn copy_txn;
      line_t line;
      wait_init();

      // WriteBackFull against SnpUnique
      line = line_at(60, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      crossing(0, 1, REQ_WRITE_BACK_FULL, REQ_READ_UNIQUE, line, copy_txn, txn);
      expect_grant(txn, CS_M, 1, "WriteBackFull crossing SnpUnique");
      expect_state(0, line, CS_I, "WriteBackFull crossing SnpUnique");
      wait_memory(100);
      if (mem_aw_total.exists(line))
        fail("WriteBackFull crossing SnpUnique: cancelled copy-back was written");
      mark_snoops(line);
      run(2, REQ_READ_SHARED, line, txn);
      expect_snoops(line, mask(1), "ReadShared after the crossing");

      // WriteCleanFull against SnpUnique
      line = line_at(61, 1);
      run(2, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[2].store(line));
      crossing(2, 3, REQ_WRITE_CLEAN_FULL, REQ_READ_UNIQUE, line, copy_txn, txn);
      expect_grant(txn, CS_M, 1, "WriteCleanFull crossing SnpUnique");
      expect_state(2, line, CS_I, "WriteCleanFull crossing SnpUnique");
      wait_memory(100);
      if (mem_aw_total.exists(line))
        fail("WriteCleanFull crossing SnpUnique: cancelled copy-back was written");

      // WriteCleanFull against a forwarding SnpShared: the copy-back still writes
      line = line_at(62, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      crossing(0, 1, REQ_WRITE_CLEAN_FULL, REQ_READ_SHARED, line, copy_txn, txn);
      expect_grant(txn, CS_S, 1, "WriteCleanFull crossing SnpShared");
      expect_state(0, line, CS_S, "WriteCleanFull crossing SnpShared");
      wait_memory(200);
      if (mem_read(line) != env.model.value(line))
        fail("WriteCleanFull crossing SnpShared: memory not written");

      // Evict against SnpUnique: the snoop misses and memory supplies the line
      line = line_at(63, 1);
      run(0, REQ_READ_SHARED, line, txn);
      crossing(0, 1, REQ_EVICT, REQ_READ_UNIQUE, line, copy_txn, txn);
      expect_grant(txn, CS_E, 1, "Evict crossing SnpUnique");
      mark_snoops(line);
      run(2, REQ_READ_SHARED, line, txn);
      expect_snoops(line, mask(1), "ReadShared after the Evict crossing");
      finish_traffic();
    endtask

    // every way but one is pinned by a live transaction, so the victim is known
    task test_victim_pinned();
      nhn_tb_txn txn;
      nhn_tb_txn pins[$];
      line_t victims[$];
      line_t line;
      int unsigned set = 9;
      wait_init();
      for (int way = 0; way < SfWays; way++) run(1, REQ_READ_SHARED, line_at(set, 1 + way), txn);
      env.agents[1].hold_snp_resp = 1;
      for (int way = 0; way < SfWays - 1; way++)
        pins.push_back(issue(2, REQ_READ_SHARED, line_at(set, 1 + way)));
      while (pins[SfWays-2].sent == 0) @(posedge vif.clk);
      wait_cycles(100);
      mark_snoops(line_at(set, 1));
      run(3, REQ_READ_SHARED, line_at(set, 1 + SfWays), txn);
      expect_grant(txn, CS_E, 1, "miss into a pinned set");
      wait_cycles(50);
      evicted_lines(set, victims);
      if (victims.size() != 1 || victims[0] != line_at(set, SfWays)) begin
        fail($sformatf(
             "miss into a pinned set: %0d back-invalidations, first line %h, expected line %h",
             victims.size(),
             victims.size() > 0 ? victims[0] : '0,
             line_at(
                 set, SfWays
             )
             ));
      end
      env.agents[1].hold_snp_resp = 0;
      foreach (pins[k]) wait_done(pins[k]);

      // large build: a pointer-mode way is preferred, and here it is the one in flight
      if (SfPairVector) begin
        set = 10;
        run(1, REQ_READ_SHARED, line_at(set, 1), txn);
        for (int way = 1; way < SfWays; way++) begin
          line = line_at(set, 1 + way);
          run(3, REQ_READ_SHARED, line, txn);
          run(7, REQ_READ_SHARED, line, txn);
          run(11, REQ_READ_SHARED, line, txn);
        end
        env.agents[1].hold_snp_resp = 1;
        pins.delete();
        pins.push_back(issue(2, REQ_READ_SHARED, line_at(set, 1)));
        while (env.agents[1].snoops_seen(line_at(set, 1)) == 0) @(posedge vif.clk);
        wait_cycles(20);
        mark_snoops(line_at(set, 1));
        run(13, REQ_READ_SHARED, line_at(set, 1 + SfWays), txn);
        wait_cycles(50);
        evicted_lines(set, victims);
        if (victims.size() != 1 || victims[0] == line_at(set, 1)) begin
          fail($sformatf(
               "preferred victim in flight: %0d back-invalidations, first line %h",
               victims.size(),
               victims.size() > 0 ? victims[0] : '0
               ));
        end else begin
          expect_state(3, victims[0], CS_I, "back-invalidation of a vector way");
          expect_state(7, victims[0], CS_I, "back-invalidation of a vector way");
        end
        env.agents[1].hold_snp_resp = 0;
        wait_done(pins[0]);
      end
      finish_traffic();
    endtask

    task test_all_pinned();
      nhn_tb_txn txn;
      nhn_tb_txn pins[$];
      line_t victims[$];
      int unsigned set = 11;
      wait_init();
      for (int way = 0; way < SfWays; way++) run(1, REQ_READ_SHARED, line_at(set, 1 + way), txn);
      env.agents[1].hold_snp = 1;
      for (int way = 0; way < SfWays; way++)
        pins.push_back(issue(2, REQ_READ_SHARED, line_at(set, 1 + way)));
      while (pins[SfWays-1].sent == 0) @(posedge vif.clk);
      wait_cycles(100);
      mark_snoops(line_at(set, 1));
      txn = issue(3, REQ_READ_SHARED, line_at(set, 1 + SfWays));
      wait_cycles(400);
      if (txn.done) fail("miss into a fully pinned set completed while every way was pinned");
      evicted_lines(set, victims);
      if (victims.size() != 0) fail("fully pinned set: a pinned way was back-invalidated");
      env.agents[1].hold_snp = 0;
      wait_done(txn);
      expect_grant(txn, CS_E, 1, "replayed miss");
      foreach (pins[k]) wait_done(pins[k]);
      finish_traffic();
    endtask

    // multicast snoops wait in the home while their targets have no SNP credit, then each
    // target gets each of them once as its credits return at different times
    task test_snp_stored_multicast();
      nhn_tb_txn txn;
      nhn_tb_txn writes[$];
      line_t lines[$];
      int sharers[$];
      int seen[16][NumAgents];
      int unsigned count = env.agents[0].snp_slots + 6;
      int writer = 0;
      wait_init();

      for (int a = 1; a < NumAgents && a < 8; a++) sharers.push_back(a);
      for (int unsigned k = 0; k < count; k++) begin
        lines.push_back(line_at(40 + k, 7));
        foreach (sharers[i]) run(sharers[i], REQ_READ_SHARED, lines[k], txn);
      end

      // more snoops per sharer than it has credits
      foreach (sharers[i]) env.agents[sharers[i]].hold_snp = 1;
      foreach (lines[k]) foreach (sharers[i])
        seen[k][sharers[i]] = env.agents[sharers[i]].snoops_seen(lines[k]);
      foreach (lines[k]) writes.push_back(issue(writer, REQ_READ_UNIQUE, lines[k]));
      foreach (writes[k]) wait_sent(writes[k]);
      wait_cycles(200);
      foreach (sharers[i]) begin
        int arrived = 0;
        foreach (lines[k])
          arrived += env.agents[sharers[i]].snoops_seen(lines[k]) - seen[k][sharers[i]];
        if (arrived != int'(env.agents[0].snp_slots))
          fail($sformatf("agent %0d got %0d snoops without returning a credit, expected %0d",
                         sharers[i], arrived, env.agents[0].snp_slots));
      end

      // the first half of the sharers together, then the others one at a time
      foreach (sharers[i]) if (i < sharers.size() / 2) env.agents[sharers[i]].hold_snp = 0;
      foreach (sharers[i]) begin
        if (i >= sharers.size() / 2) begin
          wait_cycles(40);
          env.agents[sharers[i]].hold_snp = 0;
        end
      end

      foreach (writes[k]) wait_done(writes[k]);
      foreach (lines[k]) begin
        foreach (sharers[i]) begin
          int fresh = env.agents[sharers[i]].snoops_seen(lines[k]) - seen[k][sharers[i]];
          if (fresh != 1)
            fail($sformatf("agent %0d got %0d snoops for line %h, expected one", sharers[i],
                           fresh, lines[k]));
        end
        if (writes[k].data != env.model.value(lines[k]))
          fail($sformatf("ReadUnique of line %h did not receive the latest data", lines[k]));
        expect_state(writer, lines[k], writes[k].grant, "ReadUnique after stored snoops");
      end
      finish_traffic();
    endtask

    // design review R1: CleanUnique must not trust a vector bit set through another agent
    task test_r1_clean_unique();
      nhn_tb_txn txn;
      nhn_tb_txn upgrade;
      line_t line = line_at(70, 1);
      int requester = SfPairVector ? 4 : 0;
      int partner = requester + 1;
      int second = SfPairVector ? 8 : 2;
      int third = SfPairVector ? 12 : -1;
      int cleaner = SfPairVector ? 0 : 3;
      wait_init();
      run(requester, REQ_READ_SHARED, line, txn);
      run(second, REQ_READ_SHARED, line, txn);
      if (third >= 0) run(third, REQ_READ_SHARED, line, txn);
      upgrade = issue(requester, REQ_CLEAN_UNIQUE, line, '0, 1);
      while (upgrade.commit_cycle == 0) @(posedge vif.clk);
      run(cleaner, REQ_CLEAN_INVALID, line, txn);
      expect_state(requester, line, CS_I, "CleanInvalid under a pending CleanUnique");
      run(partner, REQ_READ_SHARED, line, txn);
      run(second, REQ_READ_SHARED, line, txn);
      if (third >= 0) run(third, REQ_READ_SHARED, line, txn);
      upgrade.hold = 0;
      wait_done(upgrade);
      if (!upgrade.got_data) fail("CleanUnique of a lost line completed without data");
      expect_state(requester, line, CS_E, "CleanUnique answered as ReadUnique");
      expect_state(partner, line, CS_I, "CleanUnique answered as ReadUnique");
      finish_traffic();
    endtask

    // design review R2: the owner answers after the CompAck, with a request chained behind
    task test_r2_late_response();
      nhn_tb_txn txn;
      nhn_tb_txn reader;
      nhn_tb_txn writer;
      longint unsigned ack_cycle;
      longint unsigned response_cycle;
      line_t line = line_at(80, 1);
      wait_init();
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      env.agents[0].hold_snp_resp = 1;
      reader = issue(1, REQ_READ_SHARED, line);
      wait_done(reader);
      writer = issue(2, REQ_READ_UNIQUE, line);
      wait_cycles(100);
      if (writer.done) fail("chained ReadUnique completed before the owner's snoop response");
      if (!writer.sent) fail("chained ReadUnique not sent before the owner's snoop response");
      env.agents[0].hold_snp_resp = 0;
      wait_done(writer);
      ack_cycle = rspi_cycle(1, RSPI_COMP_ACK, reader.trk, reader.send_cycle);
      response_cycle = rspi_cycle(0, RSPI_SNP_RESP, reader.trk, reader.send_cycle);
      if (ack_cycle == 0 || response_cycle == 0)
        fail("late response: the CompAck or the owner's snoop response was never sent");
      else if (response_cycle <= ack_cycle)
        fail($sformatf(
             "late response: snoop response at cycle %0d is not after the CompAck at %0d",
             response_cycle,
             ack_cycle
             ));
      if (writer.send_cycle >= response_cycle)
        fail("late response: the chained ReadUnique was sent after the snoop response");
      expect_grant(writer, CS_M, 1, "chained ReadUnique after a late response");
      mark_snoops(line);
      run(3, REQ_READ_SHARED, line, txn);
      expect_snoops(line, mask(2), "ReadShared after the chained ReadUnique");
      expect_grant(txn, CS_S, 1, "ReadShared after the chained ReadUnique");
      finish_traffic();
    endtask

    // design review R4: WriteCleanFull then CleanShared leaves memory current
    task test_r4_clean_shared();
      nhn_tb_txn txn;
      line_t line = line_at(90, 1);
      wait_init();
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(0, REQ_WRITE_CLEAN_FULL, line, txn);
      run(0, REQ_CLEAN_SHARED, line, txn);
      wait_memory(200);
      if (mem_read(line) != env.model.value(line))
        fail("WriteCleanFull then CleanShared: memory is stale");
      line = line_at(91, 1);
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      run(1, REQ_READ_SHARED, line, txn);
      mark_snoops(line);
      run(1, REQ_CLEAN_SHARED, line, txn);
      if (!snooped_with(0, line, SNP_CLEAN_SHARED, 0))
        fail("CleanShared: dirty owner not sent SnpCleanShared");
      expect_state(0, line, CS_S, "CleanShared of an O line");
      wait_memory(200);
      if (mem_read(line) != env.model.value(line))
        fail("CleanShared of an O line: memory is stale");
      finish_traffic();
    endtask

    // design review R5: a read must wait for a write held by AW backpressure
    task test_r5_write_held();
      nhn_tb_txn txn;
      nhn_tb_txn reader;
      nhn_tb_txn other;
      line_t line = line_at(100, 1);
      longint unsigned held_from;
      wait_init();
      run(0, REQ_READ_UNIQUE, line, txn);
      void'(env.agents[0].store(line));
      mem_hold_aw = 1;
      held_from   = now;
      run(0, REQ_WRITE_BACK_FULL, line, txn);
      reader = issue(1, REQ_READ_SHARED, line);
      other  = issue(2, REQ_READ_SHARED, line_at(101, 1));
      wait_done(other);
      wait_cycles(300);
      if (reader.done) fail("ReadShared completed while the write of its line was held");
      if (mem_ar_cycle.exists(line) && mem_ar_cycle[line] > held_from)
        fail("AR issued while the write was held");
      mem_hold_aw = 0;
      wait_done(reader);
      finish_traffic();
    endtask

    // design review R12: write-back streaming rate and writes in flight
    task test_wb_stream();
      nhn_tb_txn txn;
      int unsigned per_agent = (NumAgents > 4) ? 16 : 32;
      int unsigned lines = per_agent * NumAgents;
      longint unsigned start;
      real rate;
      mem_fixed = 1;
      wait_init();
      foreach (env.agents[a])
        for (int k = 0; k < int'(per_agent); k++)
          void'(issue(a, REQ_READ_UNIQUE, line_at(k * NumAgents + a, 3)));
      wait_quiet(40000);
      foreach (env.agents[a]) foreach (env.agents[a].cache[line]) void'(env.agents[a].store(line));
      mem_writes_pending_max = 0;
      start = now;
      foreach (env.agents[a])
        foreach (env.agents[a].cache[line]) void'(issue(a, REQ_WRITE_BACK_FULL, line));
      wait_quiet(40000);
      wait_memory(1);
      rate = real'(lines) / real'(now - start);
      $display("RESULT wb_stream_lines_per_cycle %0.3f", rate);
      $display("RESULT wb_stream_writes_in_flight_max %0d", mem_writes_pending_max);
      if (mem_aw_count < lines)
        fail($sformatf("write-back stream wrote %0d of %0d lines", mem_aw_count, lines));
      finish_traffic();
    endtask

    task test_latency();
      nhn_tb_txn txn;
      line_t line = line_at(7, 101);
      int miss_latency = -1;
      int hit_latency = -1;
      mem_fixed = 1;
      wait_init();
      run(0, REQ_READ_SHARED, line, txn);
      if (mem_ar_cycle.exists(line)) miss_latency = int'(mem_ar_cycle[line] - txn.send_cycle);
      else fail("filter miss without an AR");
      mark_snoops(line);
      run(1, REQ_READ_SHARED, line, txn);
      foreach (env.agents[0].snp_log[k]) begin
        if (env.agents[0].snp_log[k].flit.line == line && hit_latency < 0) begin
          hit_latency = int'(env.agents[0].snp_log[k].cycle - txn.send_cycle);
        end
      end
      if (hit_latency < 0) fail("filter hit without a snoop");
      report_target("latency_miss", real'(miss_latency), 6.0, 1);
      report_target("latency_hit", real'(hit_latency), 6.0, 1);
      finish_traffic();
    endtask

    // ReadUnique of a line two agents hold in S: snoop, AR and CompData, unloaded
    task test_latency_unique_shared();
      nhn_tb_txn txn;
      line_t line = line_at(9, 101);
      int snoop_latency = -1;
      longint unsigned last_snoop = 0;
      int ar_latency = -1;
      mem_fixed = 1;
      wait_init();
      run(0, REQ_READ_SHARED, line, txn);
      run(1, REQ_READ_SHARED, line, txn);
      run(1, REQ_CLEAN_SHARED, line, txn);
      expect_state(0, line, CS_S, "sharers before the ReadUnique");
      expect_state(1, line, CS_S, "sharers before the ReadUnique");
      repeat (20) @(posedge vif.clk);
      mark_snoops(line);
      run(2, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "ReadUnique of S");
      expect_snoops(line, mask(0, 1), "ReadUnique of S");
      for (int a = 0; a < 2; a++) begin
        foreach (env.agents[a].snp_log[k]) begin
          if (env.agents[a].snp_log[k].flit.line == line &&
              env.agents[a].snp_log[k].cycle >= txn.send_cycle) begin
            int latency = int'(env.agents[a].snp_log[k].cycle - txn.send_cycle);
            if (snoop_latency < 0 || latency < snoop_latency) snoop_latency = latency;
            if (env.agents[a].snp_log[k].cycle > last_snoop)
              last_snoop = env.agents[a].snp_log[k].cycle;
          end
        end
      end
      if (mem_ar_cycle.exists(line) && mem_ar_cycle[line] >= txn.send_cycle)
        ar_latency = int'(mem_ar_cycle[line] - txn.send_cycle);
      else fail("ReadUnique of S without an AR");
      if (snoop_latency < 0) fail("ReadUnique of S without a snoop");
      if (txn.done_cycle <= last_snoop) fail("CompData E before the last SnpUnique was sent");
      report_target("latency_hit_unique", real'(snoop_latency), 6.0, 1);
      $display("RESULT latency_unique_shared_ar %0d", ar_latency);
      $display("RESULT latency_unique_shared_compdata %0d", int'(txn.done_cycle - txn.send_cycle));
      finish_traffic();
    endtask

    // streaming ReadShared misses: tput_<empty|full|window>[_spread]_<seq|rand>_<c1|c4>
    //
    // The window variant fills the ways of its sets and gives each agent lines elsewhere, so
    // that every miss back-invalidates a clean line and every fill sends an Evict. Agent a's
    // lines outside the window lie in SF bank a % banks, which in c4 is also its class, so all
    // its Evicts use one bank. The spread variant turns each agent's lines through every bank.
    // The window (+TPUT_WINDOW_SETS=), reads in flight per agent (+TPUT_READS=) and lines
    // outside the window per agent (+TPUT_OUTSIDE=) can be swept.

    // fills, DAT_OUT beats and Evicts of every agent so far
    function automatic void stream_totals(output int unsigned fills, output int unsigned beats,
                                          output int unsigned evicts);
      fills  = 0;
      beats  = 0;
      evicts = 0;
      foreach (env.agents[a]) begin
        fills  += env.agents[a].fills;
        beats  += env.agents[a].dato_seen;
        evicts += stream_evicts[a];
      end
    endfunction

    task test_tput(string name);
      bit full = name.substr(5, 8) == "full";
      bit window = name.substr(5, 10) == "window";
      bit spread = window && name.len() > 18 && name.substr(12, 17) == "spread";
      bit random_addr;
      bit classes;
      real limit = (NumAgents > 4) ? 0.45 : 0.11;
      int unsigned fill_sets = (NumAgents > 4) ? 256 : 128;
      int unsigned outside = 640;
      int unsigned warm_cycles = window ? 1500 : 800;
      int unsigned span = 3000;
      int unsigned fills_before;
      int unsigned fills_after;
      int unsigned beats_before;
      int unsigned beats_after;
      int unsigned misses_before;
      int unsigned evicts_before;
      int unsigned evicts_after;
      longint unsigned busy_sum;
      longint unsigned window_start;
      int unsigned back_invalidations;
      int unsigned agent_fills[NumAgents];
      real rate;
      random_addr = name.substr(name.len() - 7, name.len() - 4) == "rand";
      classes = name.substr(name.len() - 2, name.len() - 1) == "c4";
      mem_fixed = 1;
      stream_reads = 16;
      if (window) begin
        fill_sets = 128;
        void'($value$plusargs("TPUT_WINDOW_SETS=%d", fill_sets));
        void'($value$plusargs("TPUT_READS=%d", stream_reads));
        void'($value$plusargs("TPUT_OUTSIDE=%d", outside));
        if (fill_sets == 0 || fill_sets > SfSets / 2 || stream_reads == 0) begin
          fail($sformatf("window of %0d sets with %0d reads in flight cannot run", fill_sets,
                         stream_reads));
          finish_report();
        end
        mem_fixed_write_latency = 2;
      end
      wait_init();
      stream_tag_base = 1;
      if (full || window) begin
        for (int unsigned index = 0; index < fill_sets * SfWays; index++) begin
          void'(issue(
              int'(index % NumAgents),
              REQ_READ_SHARED,
              line_at(
                  index % fill_sets, 1 + index / fill_sets)
          ));
        end

        // lines outside the window, one to a set while sets last
        if (window) begin
          int unsigned outside_sets = SfSets - fill_sets;
          for (int unsigned index = 0; index < outside * NumAgents; index++) begin
            int a = int'(index % NumAgents);
            int unsigned round = index / NumAgents;
            int unsigned place = spread ? round * NumAgents + (int'(round) + a) % NumAgents : index;
            line_t line = line_at(fill_sets + place % outside_sets, 1 + place / outside_sets);
            void'(issue(a, REQ_READ_SHARED, line));
            stream_outside[a].push_back(line);
          end
        end
        wait_quiet(60000);
        $display("RESULT tput_preload %0d sets filled by %0d ReadShared misses", fill_sets,
                 fill_sets * SfWays);
        if (window) begin
          $display("RESULT tput_preload %0d lines outside the window per agent", outside);
          foreach (env.agents[a]) begin
            stream_fill_mark[a] = env.agents[a].fills;
            stream_evicts[a] = 0;
            stream_start[a] = a * fill_sets / NumAgents;
            stream_count[a] = 0;
            env.agents[a].resend_first = 1;
          end
        end else begin
          foreach (env.agents[a]) env.agents[a].capacity = env.agents[a].cache.size();
        end
        stream_sets = fill_sets;
        stream_tag_base = 1 + SfWays;
      end else begin
        stream_sets = SfSets;
      end
      stream_random  = random_addr;
      stream_classes = classes;
      stream_window  = window;
      traffic_stream = 1;
      wait_cycles(warm_cycles);
      stream_totals(fills_before, beats_before, evicts_before);
      misses_before = mem_ar_count;
      busy_sum = 0;
      stat_trk_busy_sum = 0;
      stat_trk_evict_sum = 0;
      stat_pass_sum = 0;
      mem_fixed_slips = 0;
      foreach (env.agents[a]) agent_fills[a] = env.agents[a].fills;
      window_start = now;
      for (int unsigned k = 0; k < span; k++) begin
        @(posedge vif.clk);
        foreach (env.agents[a]) busy_sum += 64'(env.agents[a].outstanding());
      end
      stream_totals(fills_after, beats_after, evicts_after);

      // the window variant counts CompData beats, the others fills
      if (window) rate = real'(beats_after - beats_before) / 2.0 / real'(span);
      else rate = real'(fills_after - fills_before) / real'(span);
      back_invalidations = 0;
      foreach (env.agents[a]) begin
        foreach (env.agents[a].snp_log[k]) begin
          if (env.agents[a].snp_log[k].flit.opcode == SNP_CLEAN_INVALID && env.agents[a].snp_log[k].cycle >= window_start) begin
            back_invalidations++;
          end
        end
      end
      $display("RESULT %s_back_invalidation_snoops %0d", name, back_invalidations);
      $display("RESULT %s_requests_outstanding %0.1f", name, real'(busy_sum) / real'(span));
      $display("RESULT %s_trackers_busy %0.1f of %0d", name,
               real'(stat_trk_busy_sum) / real'(span), NumTrackers);
      $display("RESULT %s_eviction_trackers_busy %0.2f", name,
               real'(stat_trk_evict_sum) / real'(span));
      $display("RESULT %s_pipeline_passes_per_cycle %0.3f", name,
               real'(stat_pass_sum) / real'(span));
      if (mem_fixed_slips != 0) $display("RESULT %s_memory_slips %0d", name, mem_fixed_slips);

      // the window's steady state: every miss back-invalidates and every fill sends an Evict
      if (window) begin
        int unsigned misses = mem_ar_count - misses_before;
        int unsigned fills = fills_after - fills_before;
        int unsigned evicts = evicts_after - evicts_before;
        int unsigned evicts_done = 0;
        int unsigned evicts_retried = 0;
        int unsigned most_fills = 0;
        int unsigned bank_evicts[SfBanks] = '{default: 0};
        int unsigned evicts_off_bank = 0;
        int unsigned class_fills[NumClasses] = '{default: 0};
        foreach (stream_evict_txns[k]) begin
          nhn_tb_txn txn = stream_evict_txns[k];
          int unsigned bank = int'(line_set(txn.line)) % SfBanks;
          if (!txn.done || txn.done_cycle < window_start) continue;
          evicts_done++;
          bank_evicts[bank]++;
          if (bank != txn.agent % SfBanks) evicts_off_bank++;
        end
        foreach (stream_evict_txns[k]) if (stream_evict_txns[k].retried) evicts_retried++;
        foreach (env.agents[a])
          if (env.agents[a].fills - stream_fill_mark[a] > most_fills)
            most_fills = env.agents[a].fills - stream_fill_mark[a];
        $display("RESULT %s_window %0d sets, %0d reads in flight per agent", name, fill_sets,
                 stream_reads);
        $display("RESULT %s_misses %0d fills %0d evicts %0d evicts_done %0d memory_writes %0d",
                 name, misses, fills, evicts, evicts_done, mem_aw_count);
        $display("RESULT %s_evicts_retried %0d of %0d since the warm-up began", name,
                 evicts_retried, stream_evict_txns.size());
        $display("RESULT %s_most_fills_of_one_agent %0d of %0d lines outside", name, most_fills,
                 outside);
        foreach (bank_evicts[b])
          $display("RESULT %s_bank_%0d_evicts %0d of %0d", name, b, bank_evicts[b], evicts_done);
        foreach (env.agents[a])
          class_fills[classes ? a % NumClasses : 0] += env.agents[a].fills - agent_fills[a];
        if (classes)
          foreach (class_fills[c])
            $display("RESULT %s_class_%0d_fills %0d of %0d", name, c, class_fills[c], fills);

        // an agent's Evicts stay in its own bank, or the spread variant gives every bank a
        // share of at least four fifths of an even one
        if (!spread && evicts_off_bank != 0)
          fail($sformatf("case not reached: %0d Evicts outside their agent's bank",
                         evicts_off_bank));
        if (spread)
          foreach (bank_evicts[b])
            if (bank_evicts[b] * SfBanks * 5 < evicts_done * 4)
              fail($sformatf("case not reached: bank %0d took %0d of %0d Evicts", b,
                             bank_evicts[b], evicts_done));
        if (back_invalidations + NumTrackers < misses)
          fail($sformatf("case not reached: %0d back-invalidations for %0d misses",
                         back_invalidations, misses));
        if (evicts + NumAgents < fills || evicts_done + NumAgents * stream_reads < fills)
          fail($sformatf("case not reached: %0d Evicts sent and %0d completed for %0d fills",
                         evicts, evicts_done, fills));
        foreach (stream_outside_empty[a])
          if (stream_outside_empty[a])
            fail($sformatf("agent %0d ran out of lines outside the window", a));
      end
      report_target(name, rate, limit, 0);
      finish_traffic();
    endtask

    // a dirty owner's CleanUnique under a pair vector runs as ReadUnique on stale memory
    task test_case1_clean_unique_dirty_owner();
      nhn_tb_txn txn;
      nhn_tb_txn upgrade;
      line_t line = line_at(110, 1);
      line_data_t stale;
      int requester = 0;
      int first = 2;
      int second = 4;
      int holders[2] = '{first, second};
      wait_init();
      if (!SfPairVector) begin
        fail("this case needs the pair vector of the large build");
        finish_report();
      end
      run(requester, REQ_READ_UNIQUE, line, txn);
      if (!env.agents[requester].store(line)) fail("store into E refused");
      run(first, REQ_READ_SHARED, line, txn);
      run(second, REQ_READ_SHARED, line, txn);
      expect_state(requester, line, CS_O, "dirty owner under a pair vector");
      stale = mem_read(line);
      if (stale == env.model.value(line)) fail("memory is not stale before the CleanUnique");

      mark_snoops(line);
      run(requester, REQ_CLEAN_UNIQUE, line, upgrade);
      expect_grant(upgrade, CS_E, 1, "CleanUnique of O under a pair vector");
      if (upgrade.data != stale)
        fail("CleanUnique of O under a pair vector: CompData is not memory's line");
      if (env.agents[requester].snoops_seen(line) != snoop_mark[requester])
        fail("CleanUnique of O under a pair vector: requester snooped");
      foreach (holders[k]) begin
        int holder = holders[k];
        if (!snooped_with(holder, line, SNP_UNIQUE, 1))
          fail($sformatf("CleanUnique of O: agent %0d not sent SnpUnique with forward", holder));
        expect_state(holder, line, CS_I, "CleanUnique of O under a pair vector");
      end
      expect_state(requester, line, CS_M, "CleanUnique of O under a pair vector");
      if (env.agents[requester].cache.exists(
              line
          ) && env.agents[requester].cache[line].data != env.model.value(
              line
          ))
        fail("CleanUnique of O under a pair vector: requester lost its own data");

      // the entry is back to one pointer, and the owner supplies the next reader
      mark_snoops(line);
      run(6, REQ_READ_SHARED, line, txn);
      expect_snoops(line, mask(requester), "ReadShared after the CleanUnique");
      expect_grant(txn, CS_S, 1, "ReadShared after the CleanUnique");
      finish_traffic();
      if (mem_read(line) != env.model.value(line))
        fail("CleanUnique of O under a pair vector: final memory image is not the owner's data");
    endtask

    // a woken chain successor keeps its predecessor's way pinned until its own pass
    task test_case3_woken_successor_pin();
      nhn_tb_txn txn;
      nhn_tb_txn pins[$];
      nhn_tb_txn waiters[$];
      nhn_tb_txn writer_txn;
      nhn_tb_txn reader_txn;
      int unsigned set = 12;
      line_t line = line_at(set, 1 + SfWays);
      int held = 0;
      int freed = 1;
      int pinner = 2;
      int writer = 3;
      bit still_waiting = 0;
      wait_init();

      // every way pinned, one of them by a snoop to an agent released later
      for (int way = 0; way < SfWays - 1; way++)
        run(held, REQ_READ_SHARED, line_at(set, 1 + way), txn);
      run(freed, REQ_READ_SHARED, line_at(set, SfWays), txn);
      env.agents[held].hold_snp  = 1;
      env.agents[freed].hold_snp = 1;
      for (int way = 0; way < SfWays; way++)
        pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(set, 1 + way)));
      while (!pins[SfWays-1].sent) @(posedge vif.clk);
      wait_cycles(100);

      // R1, then misses that wait for the same set, then R2 chained behind R1
      writer_txn = issue(writer, REQ_READ_UNIQUE, line);
      while (!writer_txn.sent) @(posedge vif.clk);
      wait_cycles(30);
      for (int k = 0; k < 3; k++)
        waiters.push_back(issue(freed, REQ_READ_SHARED, line_at(set, 2 + SfWays + k)));
      while (!waiters[2].sent) @(posedge vif.clk);
      wait_cycles(30);
      reader_txn = issue(pinner, REQ_READ_SHARED, line);
      while (!reader_txn.sent) @(posedge vif.clk);
      wait_cycles(30);
      if (writer_txn.done || reader_txn.done) fail("request into a fully pinned set completed");
      foreach (waiters[k]) if (waiters[k].done) fail("miss into a fully pinned set completed");

      // free one way; R1 writes its line before R2's snoop is taken
      mark_snoops(line);
      env.agents[writer].hold_snp = 1;
      env.agents[freed].hold_snp  = 0;
      wait_done(writer_txn);
      foreach (waiters[k]) if (!waiters[k].done) still_waiting = 1;
      if (!still_waiting)
        fail("case not reached: no miss of the set was waiting when the ReadUnique completed");
      if (!env.agents[writer].store(line)) fail("store into the ReadUnique's line refused");
      env.agents[writer].hold_snp = 0;
      wait_done(reader_txn);
      expect_grant(reader_txn, CS_S, 1, "woken ReadShared");
      if (reader_txn.data != env.model.value(line))
        fail("woken ReadShared did not receive the written data");
      if (!snooped_with(writer, line, SNP_SHARED, 1))
        fail("woken ReadShared: the writer was not sent SnpShared with forward");
      if (snooped_with(writer, line, SNP_CLEAN_INVALID, 0))
        fail("line back-invalidated while its chain successor was woken");
      expect_state(writer, line, CS_O, "woken ReadShared");

      env.agents[held].hold_snp = 0;
      foreach (waiters[k]) wait_done(waiters[k]);
      foreach (pins[k]) wait_done(pins[k]);
      finish_traffic();
    endtask

    // requests hold every tracker outside the eviction reserve and a miss still evicts
    task test_case6_reserve();
      nhn_tb_txn txn;
      nhn_tb_txn pins[$];
      nhn_tb_txn miss;
      nhn_tb_txn chained;
      nhn_tb_txn refused;
      line_t victims[$];
      int unsigned set = 14;
      int unsigned pin_count = NumTrackers - EvictReserve - 1;
      int holder = 0;
      int filler = 1;
      int pinner = 2;
      int requester = 3;
      wait_init();
      for (int way = 0; way < SfWays; way++)
        void'(issue(filler, REQ_READ_SHARED, line_at(set, 1 + way)));
      for (int k = 0; k < int'(pin_count); k++)
        void'(issue(holder, REQ_READ_SHARED, line_at(1000 + k, 1)));
      wait_quiet(20000);

      env.agents[holder].hold_snp = 1;
      for (int k = 0; k < int'(pin_count); k++)
        pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(1000 + k, 1)));
      while (!pins[pin_count-1].sent) @(posedge vif.clk);
      wait_cycles(100);
      foreach (pins[k]) begin
        if (pins[k].retried)
          fail($sformatf("request %0d of %0d was refused a tracker", k, pin_count));
        if (pins[k].done) fail("a request completed while its snoop was held");
      end

      // the last tracker outside the reserve, and a full set
      mark_snoops(line_at(set, 1));
      miss = issue(requester, REQ_READ_SHARED, line_at(set, 1 + SfWays));
      wait_done(miss, 3000);
      if (miss.retried) fail("miss refused a tracker with one tracker outside the reserve free");
      expect_grant(miss, CS_E, 1, "miss into a full set with the reserve left");
      evicted_lines(set, victims);
      if (victims.size() != 1)
        fail($sformatf("miss into a full set: %0d back-invalidations", victims.size()));
      foreach (pins[k]) if (pins[k].done) fail("a request completed while its snoop was held");

      // one more waits in a chain, the next is refused
      chained = issue(requester, REQ_READ_SHARED, line_at(1000, 1));
      while (!chained.sent) @(posedge vif.clk);
      wait_cycles(50);
      if (chained.retried) fail("request refused the last tracker outside the reserve");
      refused = issue(requester, REQ_READ_SHARED, line_at(set + 1, 1));
      while (!refused.sent && !refused.retried) @(posedge vif.clk);
      wait_cycles(100);
      if (refused.done) fail("request given a tracker from the eviction reserve");
      else if (!refused.retried) fail("request outside the admission rule received no RetryAck");

      env.agents[holder].hold_snp = 0;
      foreach (pins[k]) wait_done(pins[k]);
      wait_done(chained);
      wait_done(refused);
      finish_traffic();
    endtask

    // a request sent in a chosen cycle, committed in the agent well before it
    function nhn_tb_txn issue_at(int a, req_op_e op, line_t line, longint unsigned cycle);
      nhn_tb_txn txn = issue(a, op, line);
      txn.send_at = cycle;
      return txn;
    endfunction

    task wait_sent(nhn_tb_txn txn);
      int unsigned waited = 0;
      while (!txn.sent && !txn.done) begin
        if (waited++ > 3000) begin
          fail($sformatf("agent %0d opcode %0d line %h never sent", txn.agent, txn.op, txn.line));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    // like wait_done, but a miss is reported and the test goes on
    task wait_done_within(nhn_tb_txn txn, int unsigned limit, output bit done);
      int unsigned waited = 0;
      while (!txn.done && waited < limit) begin
        @(posedge vif.clk);
        waited++;
      end
      done = txn.done;
    endtask

    // the prober's ReadUnique must snoop the holder, or the SF lost it
    task expect_listed(int holder, line_t line, int prober, string what);
      nhn_tb_txn txn;
      if (env.agents[holder].state(line) == CS_I) begin
        fail($sformatf("%s: agent %0d no longer holds line %h", what, holder, line));
        return;
      end
      mark_snoops(line);
      run(prober, REQ_READ_UNIQUE, line, txn);
      if (env.agents[holder].snoops_seen(line) == snoop_mark[holder])
        fail($sformatf("%s: agent %0d holds line %h but was not snooped", what, holder, line));
      expect_state(holder, line, CS_I, what);
    endtask

    function void expect_offsets(bit seen[int], int low, int high, string what);
      for (int offset = low; offset <= high; offset++) begin
        if (!seen.exists(offset))
          fail($sformatf("case not reached: %s never %0d cycles after acceptance", what, offset));
      end
    endfunction

    function longint unsigned first_snoop(int a, line_t line, longint unsigned since);
      foreach (env.agents[a].snp_log[k]) begin
        if (env.agents[a].snp_log[k].cycle >= since && env.agents[a].snp_log[k].flit.line == line)
          return env.agents[a].snp_log[k].cycle;
      end
      return 0;
    endfunction

    // the predecessor's CompAck lands around the successor's chain decision
    task test_m1_pred_frees_at_chain();
      bit seen[int];
      int first = 0;
      int second = 1;
      int prober = 2;
      wait_init();
      env.agents[first].hold_ack = 1;
      for (int delay = 0; delay <= 11; delay++) begin
        nhn_tb_txn pred;
        nhn_tb_txn succ;
        line_t line = line_at(300 + delay, 1);
        longint unsigned start;
        longint unsigned ack_cycle;
        longint unsigned snoop_cycle;

        pred = issue(first, REQ_READ_SHARED, line);
        wait_done(pred);
        start = now + 8;
        succ = issue_at(second, REQ_READ_SHARED, line, start);
        env.agents[first].ack_release[pred.trk] = start + delay;
        wait_done(succ);
        env.agents[first].ack_release.delete(pred.trk);

        ack_cycle   = rspi_cycle(first, RSPI_COMP_ACK, pred.trk, pred.send_cycle);
        snoop_cycle = first_snoop(first, line, succ.send_cycle);
        if (succ.retried) fail("request behind a live tracker on its line was retried");
        if (ack_cycle != 0 && !succ.retried) seen[int'(ack_cycle)-int'(succ.send_cycle)] = 1;
        $display("RESULT m1 CompAck %0d cycles after acceptance, snoop after %0d",
                 int'(ack_cycle) - int'(succ.send_cycle),
                 int'(snoop_cycle) - int'(succ.send_cycle));
        expect_grant(succ, CS_S, 1, "successor of a freeing predecessor");
        if (succ.data != env.model.value(line))
          fail("successor of a freeing predecessor: stale data");
        if (!snooped_with(first, line, SNP_SHARED, 1))
          fail("successor of a freeing predecessor: holder not sent SnpShared with forward");
        expect_state(first, line, CS_S, "predecessor after the forward");
        expect_listed(first, line, prober, "predecessor after the forward");
      end
      expect_offsets(seen, 1, 9, "the predecessor's CompAck landed");
      finish_traffic();
    endtask

    // one free tracker, wanted by an eviction at P3 and a new request at P0
    task test_m2_last_tracker_p0_p3();
      int holder = 0;
      int trigger = 1;
      int pinner = 2;
      int filler = 3;
      int unsigned pin_count = NumTrackers - EvictReserve - 2;
      int unsigned attempts = 6;
      bit reached = 0;
      wait_init();

      // victims of the held evictions, and the sets the misses go to
      for (int attempt = 0; attempt < int'(attempts); attempt++) begin
        for (int r = 0; r < int'(EvictReserve); r++) begin
          for (int way = 0; way < SfWays; way++) begin
            void'(issue(holder, REQ_READ_SHARED, line_at(500 + attempt * 8 + r, 1 + way)));
          end
        end
        for (int way = 0; way < SfWays; way++) begin
          void'(issue(filler, REQ_READ_SHARED, line_at(600 + attempt, 1 + way)));
        end
      end
      wait_quiet(60000);

      for (int attempt = 0; attempt < int'(attempts); attempt++) begin
        nhn_tb_txn txn;
        nhn_tb_txn pins[$];
        nhn_tb_txn probes[3];
        nhn_tb_txn miss;
        nhn_tb_txn fresh;
        bit live_pins[trk_t];
        bit live_evictions[trk_t];
        trk_t evict_trk;
        line_t victims[$];
        int unsigned set = 600 + attempt;
        int offset = attempt + 1;
        int fresh_offset;
        bit calibrated;
        bit miss_done;
        bit stalled;
        longint unsigned start;
        longint unsigned evict_rsp;
        longint unsigned probe_free;
        longint unsigned probe_ack;
        longint unsigned miss_ack;
        longint unsigned fresh_ar;

        // evictions held at the holder use up the reserve
        env.agents[holder].hold_snp = 1;
        for (int r = 0; r < int'(EvictReserve); r++) begin
          run(trigger, REQ_READ_SHARED, line_at(500 + attempt * 8 + r, 1 + SfWays), txn);
        end
        wait_cycles(20);
        if (env.agents[holder].snp_q.size() != EvictReserve)
          fail($sformatf(
               "case not reached: %0d evictions held, expected %0d",
               env.agents[holder].snp_q.size(),
               EvictReserve
               ));
        foreach (env.agents[holder].snp_q[k]) live_evictions[env.agents[holder].snp_q[k].trk] = 1;

        // every other tracker but two waits for a held CompAck
        env.agents[pinner].hold_ack = 1;
        for (int k = 0; k < int'(pin_count); k++) begin
          pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(1000 + k, 2 + attempt)));
        end
        foreach (pins[k]) wait_done(pins[k]);
        foreach (pins[k]) begin
          if (pins[k].retried) fail("request refused a tracker while the reserve was in use");
          if (live_pins.exists(pins[k].trk) || live_evictions.exists(pins[k].trk))
            fail($sformatf("tracker %0d held twice", pins[k].trk));
          live_pins[pins[k].trk] = 1;
        end

        // two free: the next two requests are taken and a third is refused
        start = now + 8;
        probes[0] = issue_at(trigger, REQ_READ_SHARED, line_at(700 + attempt, 1), start);
        probes[1] = issue_at(filler, REQ_READ_SHARED, line_at(700 + attempt, 2), start + 1);
        probes[2] = issue_at(holder, REQ_READ_SHARED, line_at(700 + attempt, 3), start + 2);
        foreach (probes[k]) wait_done(probes[k]);
        probe_free = rspi_cycle(trigger, RSPI_COMP_ACK, probes[0].trk, probes[0].send_cycle);
        probe_ack  = rspi_cycle(filler, RSPI_COMP_ACK, probes[1].trk, probes[1].send_cycle);
        if (probe_ack != 0 && (probe_free == 0 || probe_ack < probe_free)) probe_free = probe_ack;
        calibrated = !probes[0].retried && !probes[1].retried &&
            (probes[2].retried || mem_ar_cycle[probes[2].line] > probe_free);
        if (!calibrated)
          $display(
              "RESULT m2 attempt %0d free trackers not two (retried %0d %0d %0d)",
              attempt,
              probes[0].retried,
              probes[1].retried,
              probes[2].retried
          );
        wait_cycles(40);

        // the miss needs the last tracker at P3, the new request asks for it at P0
        mark_snoops(line_at(set, 1));
        start = now + 8;
        miss  = issue_at(trigger, REQ_READ_SHARED, line_at(set, 1 + SfWays), start);
        fresh = issue_at(filler, REQ_READ_SHARED, line_at(710 + attempt, 1), start + offset);
        wait_sent(fresh);
        fresh_offset = int'(fresh.send_cycle) - int'(miss.send_cycle);
        wait_done_within(miss, 400, miss_done);
        stalled = !miss_done;
        if (stalled) begin
          // the miss waits for an eviction tracker, which only the holder can free
          env.agents[holder].hold_snp = 0;
          wait_done(miss);
        end
        wait_done(fresh);

        evicted_lines(set, victims);
        evict_trk = '0;
        evict_rsp = 0;
        if (victims.size() != 1) begin
          fail($sformatf("miss into a full set: %0d back-invalidations", victims.size()));
        end else begin
          foreach (env.agents[filler].snp_log[k]) begin
            if (env.agents[filler].snp_log[k].flit.line == victims[0])
              evict_trk = env.agents[filler].snp_log[k].flit.trk;
          end
          evict_rsp = rspi_cycle(filler, RSPI_SNP_RESP, evict_trk, mark_cycle);
          expect_state(filler, victims[0], CS_I, "victim of the miss");
        end

        // no tracker given twice
        if (miss.retried) fail("miss refused a tracker with two free");
        expect_grant(miss, CS_E, 1, "miss with the last tracker");
        expect_grant(fresh, CS_E, 1, "request beside the eviction");
        miss_ack = rspi_cycle(trigger, RSPI_COMP_ACK, miss.trk, miss.send_cycle);
        fresh_ar = mem_ar_cycle.exists(fresh.line) ? mem_ar_cycle[fresh.line] : 0;
        if (live_pins.exists(
                miss.trk
            ) || live_pins.exists(
                fresh.trk
            ) || victims.size() == 1 && live_pins.exists(
                evict_trk
            ))
          fail("a tracker waiting for a held CompAck was taken again");
        if (!stalled && (live_evictions.exists(
                miss.trk
            ) || live_evictions.exists(
                fresh.trk
            ) || victims.size() == 1 && live_evictions.exists(
                evict_trk
            )))
          fail("a tracker of a held eviction was taken again");
        if (miss.trk == fresh.trk && fresh_ar <= miss_ack)
          fail($sformatf("miss and new request share tracker %0d", miss.trk));
        if (victims.size() == 1) begin
          if (evict_trk == miss.trk) fail("miss and its eviction share a tracker");
          if (evict_trk == fresh.trk && fresh_ar <= evict_rsp)
            fail($sformatf(
                 "new request read memory as tracker %0d at cycle %0d, while the eviction on that tracker was answered at %0d",
                 fresh.trk,
                 fresh_ar,
                 evict_rsp
                 ));
        end
        $display(
            "RESULT m2 attempt %0d request %0d cycles after the miss, retried %0d, miss stalled %0d",
            attempt, fresh_offset, fresh.retried, stalled);
        if (calibrated && fresh_offset == 3 && !miss.retried && victims.size() == 1 &&
            env.agents[pinner].rspi_out.size() >= pin_count && !stalled &&
            env.agents[holder].snp_q.size() == EvictReserve)
          reached = 1;

        // release everything and check the SF still lists every holder
        env.agents[holder].hold_snp = 0;
        env.agents[pinner].hold_ack = 0;
        wait_quiet(20000);
        expect_listed(trigger, miss.line, pinner, "miss with the last tracker");
        expect_listed(filler, fresh.line, pinner, "request beside the eviction");
        expect_listed(pinner, pins[0].line, filler, "held request");
      end
      if (!reached)
        fail("case not reached: no request met the eviction in P3 with one tracker free");
      finish_traffic();
    endtask

    // a replayed miss whose pinning tracker frees around its decision
    task test_m3_replay_free_in_flight();
      bit seen[int];
      int pinner = 0;
      int requester = 1;
      int prober = 2;
      wait_init();
      for (int delay = 0; delay <= 11; delay++) begin
        nhn_tb_txn pins[$];
        nhn_tb_txn miss;
        nhn_tb_txn freed;
        line_t victims[$];
        int unsigned set = 400 + delay;
        longint unsigned start;
        longint unsigned ack_cycle;
        bit done;

        env.agents[pinner].hold_ack = 1;
        for (int way = 0; way < SfWays; way++) begin
          pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(set, 1 + way)));
        end
        foreach (pins[k]) wait_done(pins[k]);
        freed = pins[delay%SfWays];

        mark_snoops(line_at(set, 1));
        start = now + 8;
        miss = issue_at(requester, REQ_READ_SHARED, line_at(set, 1 + SfWays), start);
        env.agents[pinner].ack_release[freed.trk] = start + delay;
        wait_done_within(miss, 600, done);
        env.agents[pinner].ack_release.delete(freed.trk);
        ack_cycle = rspi_cycle(pinner, RSPI_COMP_ACK, freed.trk, freed.send_cycle);
        if (ack_cycle != 0) seen[int'(ack_cycle)-int'(miss.send_cycle)] = 1;
        $display("RESULT m3 CompAck %0d cycles after acceptance, miss complete %0d",
                 int'(ack_cycle) - int'(miss.send_cycle), done);
        if (!done) begin
          fail($sformatf(
               "replayed miss hung: CompAck of its set's tracker %0d cycles after acceptance",
               int'(ack_cycle) - int'(miss.send_cycle)
               ));
          env.agents[pinner].hold_ack = 0;
          wait_done(miss);
        end

        expect_grant(miss, CS_E, 1, "replayed miss");
        evicted_lines(set, victims);
        if (victims.size() != 1 || victims[0] != freed.line) begin
          fail($sformatf(
               "replayed miss: %0d back-invalidations, first line %h, expected line %h",
               victims.size(),
               victims.size() > 0 ? victims[0] : '0,
               freed.line
               ));
        end
        env.agents[pinner].hold_ack = 0;
        wait_quiet(20000);
        expect_listed(requester, miss.line, prober, "replayed miss");
        expect_listed(pinner, pins[(delay+1)%SfWays].line, prober, "pinned line");
      end
      expect_offsets(seen, 1, 9, "the pinning tracker's CompAck landed");
      finish_traffic();
    endtask

    // a woken successor with its own successor already chained
    task test_m4_wake_with_queued_successor();
      int first = 0;
      int second = 1;
      int third = 2;
      int prober = 3;
      bit reached = 0;
      wait_init();
      env.agents[first].hold_ack = 1;
      for (int attempt = 0; attempt <= 9; attempt++) begin
        nhn_tb_txn head;
        nhn_tb_txn middle;
        nhn_tb_txn tail;
        nhn_tb_txn txn;
        line_t line = line_at(800 + attempt, 1);
        line_data_t written;
        longint unsigned start;
        longint unsigned ack_at;
        longint unsigned ack_cycle;
        int tail_offset = (attempt == 0) ? -15 : attempt - 7;

        head = issue(first, REQ_READ_UNIQUE, line);
        wait_done(head);
        if (!env.agents[first].store(line)) fail("store into the head's E line refused");
        written = env.model.value(line);

        // the middle request always chains, the tail arrives around the head's CompAck
        start = now + 8;
        ack_at = start + 24;
        middle = issue_at(second, REQ_READ_SHARED, line, start);
        tail = issue_at(third, REQ_READ_UNIQUE, line, longint'(ack_at) + tail_offset);
        env.agents[first].ack_release[head.trk] = ack_at;
        wait_done(middle);
        wait_done(tail);
        env.agents[first].ack_release.delete(head.trk);

        ack_cycle = rspi_cycle(first, RSPI_COMP_ACK, head.trk, head.send_cycle);
        $display(
            "RESULT m4 tail %0d cycles after the head's CompAck, middle done %0d, tail done %0d",
            int'(tail.send_cycle) - int'(ack_cycle), int'(middle.done_cycle) - int'(ack_cycle),
            int'(tail.done_cycle) - int'(ack_cycle));
        if (middle.retried || tail.retried)
          fail("request behind a live tracker on its line was retried");
        if (ack_cycle == 0) fail("head CompAck never sent");
        if (middle.done_cycle <= ack_cycle || tail.done_cycle <= ack_cycle)
          fail("chained request completed before the head's CompAck");
        if (tail.done_cycle <= middle.done_cycle) fail("chained requests completed out of order");
        if (tail.send_cycle + 2 < ack_cycle && middle.send_cycle < tail.send_cycle) reached = 1;

        expect_grant(middle, CS_S, 1, "woken ReadShared");
        if (middle.data != written) fail("woken ReadShared did not receive the written data");
        expect_grant(tail, CS_M, 1, "ReadUnique behind the woken ReadShared");
        if (tail.data != written) fail("ReadUnique behind the woken ReadShared: stale data");
        expect_state(first, line, CS_I, "owner after the ReadUnique");
        expect_state(second, line, CS_I, "sharer after the ReadUnique");
        if (!env.agents[third].store(line)) fail("store into the tail's M line refused");
        expect_listed(third, line, prober, "ReadUnique behind the woken ReadShared");
      end
      if (!reached) fail("case not reached: no request was chained behind a chained request");
      finish_traffic();
    endtask

    // a long reset with valid flits and credits at every port, then a check that none was taken
    task test_long_reset();
      nhn_tb_txn probe[$];
      int unsigned in_flight = 0;
      int unsigned seen_before[NumAgents];
      setup_pools();
      traffic_knobs(5, 5, 90, 5);
      wait_init();
      traffic_random = 1;
      wait_cycles(1500);
      @(posedge vif.clk);
      #2;
      foreach (env.agents[a]) if (env.agents[a].outstanding() > 0) in_flight++;
      if (in_flight == 0) fail("reset in mid-traffic found no transaction outstanding");
      reset_noise = 1;
      reset_strict = 1;
      vif.rst_n = 1'b0;
      env.model.clear();
      wait_cycles(400);

      // the noise stops a cycle before the release, so no flit is left on a port
      reset_noise = 0;
      traffic_random = 0;
      wait_cycles(2);
      @(negedge vif.clk);
      env.agents[0].credit_busy_pct = 100;
      vif.rst_n = 1'b1;
      reset_strict = 0;
      foreach (env.agents[a]) seen_before[a] = env.agents[a].rspo_seen + env.agents[a].dato_seen;
      wait_init();
      wait_cycles(40);
      foreach (env.agents[a]) begin
        nhn_tb_agent agent = env.agents[a];
        if (agent.req_credits != ReqCredits || agent.rspi_credits != RspInCredits ||
            agent.dati_credits != DatInCredits) begin
          fail($sformatf(
               "agent %0d: credits after reset REQ %0d RSP_IN %0d DAT_IN %0d",
               a,
               agent.req_credits,
               agent.rspi_credits,
               agent.dati_credits
               ));
        end
        if (agent.rspo_seen + agent.dato_seen != seen_before[a] || agent.snp_q.size() != 0)
          fail($sformatf("agent %0d received a flit after reset without a request", a));
      end

      // agent 0 returns no credit, so a home that counted reset pulses would send to it
      probe.push_back(issue(0, REQ_READ_SHARED, line_at(17, 3)));
      probe.push_back(issue(0, REQ_MAKE_INVALID, line_at(18, 3)));
      wait_cycles(300);
      foreach (probe[k]) if (probe[k].done) fail("home answered an agent that returned no credit");
      env.agents[0].credit_busy_pct = 5;
      foreach (probe[k]) wait_done(probe[k]);

      traffic_random = 1;
      wait_cycles(1500);
      finish_traffic();
    endtask

    task setup_pools();
      hot_lines.delete();
      hot_set_lines.delete();
      pool_lines.delete();
      for (int k = 0; k < 8; k++) hot_lines.push_back(line_at(200 + k * 37, 1 + k));
      for (int k = 0; k < 2 * SfWays; k++) hot_set_lines.push_back(line_at(3, 40 + k));
      for (int k = 0; k < 128; k++)
        pool_lines.push_back(line_at($urandom % SfSets, 100 + ($urandom % 64)));
    endtask

    task traffic_knobs(int unsigned agent_busy, int unsigned credit_busy, int unsigned mem_ready,
                       int unsigned mem_gap);
      foreach (env.agents[a]) begin
        env.agents[a].snp_busy_pct = agent_busy;
        env.agents[a].rspo_busy_pct = agent_busy;
        env.agents[a].dato_busy_pct = agent_busy;
        env.agents[a].credit_busy_pct = credit_busy;
        env.agents[a].send_busy_pct = agent_busy;
      end
      mem_ready_pct = mem_ready;
      mem_rgap_pct  = mem_gap;
    endtask

    task test_random(bit backpressure, bit errors, bit with_reset);
      int unsigned length = (NumAgents > 4) ? 6000 : 8000;
      setup_pools();
      if (backpressure) begin
        traffic_knobs(40, 40, 50, 40);
        mem_lat_max = 150;
      end else begin
        traffic_knobs(5, 5, 90, 5);
      end
      if (errors) begin
        mem_rerr_pct = 4;
        mem_berr_pct = 4;
      end
      wait_init();
      traffic_random = 1;
      wait_cycles(length);
      if (with_reset) begin
        nhn_tb_txn first[NumAgents];
        int unsigned in_flight = 0;
        @(posedge vif.clk);
        #2;
        foreach (env.agents[a]) if (env.agents[a].outstanding() > 0) in_flight++;
        if (in_flight == 0) fail("reset in mid-traffic found no transaction outstanding");
        vif.rst_n = 1'b0;
        env.model.clear();
        wait_cycles(3 + $urandom % 12);
        @(negedge vif.clk);
        vif.rst_n = 1'b1;
        // the first request goes out in the cycle after its credit, so no send delay here
        foreach (env.agents[a]) begin
          env.agents[a].send_busy_pct = 0;
          first[a] = issue(a, REQ_READ_SHARED, pool_lines[a%pool_lines.size()]);
        end
        wait_init();
        traffic_knobs(40, 40, 50, 40);
        foreach (first[a]) begin
          if (!first[a].sent || first[a].send_cycle != env.agents[a].first_credit_cycle + 1) begin
            fail($sformatf(
                 "agent %0d: first request after reset not sent in the cycle after its credit", a));
          end
        end
        traffic_random = 1;
        wait_cycles(length / 2);
      end
      finish_traffic();
      expect_stalls();
      if (errors) begin
        int unsigned seen = 0;
        foreach (env.agents[a]) seen += env.agents[a].err_data_count;
        $display("RESULT read_errors injected %0d delivered %0d", mem_rerr_count, seen);
        if (mem_rerr_count == 0) fail("no read error was injected");
        if (seen != mem_rerr_count)
          fail($sformatf("%0d read errors injected, %0d delivered with err", mem_rerr_count, seen));

        // write error reports are peeked inside the home
        seen = 0;
        foreach (err_log[k]) if (err_log[k].kind == ERR_MEM_WRITE) seen++;
        $display("RESULT write_errors injected %0d reported %0d", mem_berr_count, seen);
        if (seen != mem_berr_count)
          fail($sformatf("%0d write errors injected, %0d reported", mem_berr_count, seen));
        err_claimed += seen;

        // read error reports are judged by err_mem_read, so they are only counted here
        seen = 0;
        foreach (err_log[k]) if (err_log[k].kind == ERR_MEM_READ) seen++;
        $display("RESULT read_error_reports %0d", seen);
        err_claimed += seen;
      end
    endtask

    // protocol error tests
    function trk_t idle_tracker();
      return trk_t'(NumTrackers - 1);
    endfunction

    function rspi_flit_t rspi(logic [1:0] opcode, trk_t trk);
      rspi_flit_t flit = '0;
      flit.opcode = rspi_op_e'(opcode);
      flit.trk = trk;
      flit.kept = CS_I;
      return flit;
    endfunction

    function dati_flit_t cancel_flit(trk_t trk);
      dati_flit_t flit = '0;
      flit.opcode = DATI_COPY_CANCEL;
      flit.trk = trk;
      flit.last = 1;
      return flit;
    endfunction

    task wait_raw_sent(int a);
      int unsigned waited = 0;
      while (env.agents[a].raw_req.size() + env.agents[a].raw_rspi.size() +
             env.agents[a].raw_dati.size() > 0) begin
        if (waited++ > 3000) begin
          fail($sformatf("agent %0d: injected flit never sent", a));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    // a bad request must get exactly one error Comp
    task wait_error_comp(nhn_tb_txn txn, string what);
      int unsigned waited = 0;
      while (!txn.done && waited < 1000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!txn.done) fail($sformatf("%s: no error completion after 1000 cycles", what));
      else if (!txn.err) fail($sformatf("%s: completion without err", what));
    endtask

    // the SF walk after reset returns no credit, so a flit sent then is sent without one
    task inject_in_walk(int a, string channel);
      wait_cycles(100);
      case (channel)
        "REQ": void'(env.agents[a].inject_request(REQ_READ_SHARED, {line_at(40, 7), LineOffW'(0)}, 1));
        "RSP_IN": env.agents[a].inject_rspi(rspi(RSPI_COMP_ACK, '0), 1);
        default: env.agents[a].inject_dati(cancel_flit('0), 1);
      endcase
      wait_raw_sent(a);
      if (env.agents[a].req_credit_total != 0) fail("flit without credit sent after the walk ended");
    endtask

    // after the walk every agent holds exactly the home's slot count on each channel
    task expect_full_credits(string what);
      wait_cycles(40);
      foreach (env.agents[a]) begin
        nhn_tb_agent agent = env.agents[a];
        if (agent.req_credits != ReqCredits || agent.rspi_credits != RspInCredits ||
            agent.dati_credits != DatInCredits) begin
          fail($sformatf("%s: agent %0d holds REQ %0d RSP_IN %0d DAT_IN %0d credits", what, a,
                         agent.req_credits, agent.rspi_credits, agent.dati_credits));
        end
      end
    endtask

    // a dirty line in agent 0, so that any state change shows
    task dirty_line(line_t line);
      nhn_tb_txn txn;
      run(0, REQ_READ_UNIQUE, line, txn);
      if (!env.agents[0].store(line)) fail("setup: store into the line refused");
    endtask

    // peeks at the error reports inside the home
    task test_err_req_opcode();
      nhn_tb_txn txn;
      line_t line = line_at(30, 2);
      addr_t addr = {line, LineOffW'(0)};
      logic [4:0] opcodes[3] = '{5'd12, 5'd31, 5'(REQ_IO_READ)};
      wait_init();
      dirty_line(line);
      mark_snoops(line);
      mark_errors();

      foreach (opcodes[k]) begin
        string what = $sformatf("REQ opcode %0d", opcodes[k]);
        txn = env.agents[1].inject_request(opcodes[k], addr, 0);
        wait_error_comp(txn, what);
        wait_reports(200);
        expect_report(what, ERR_BAD_OPCODE, 1, ADDR_LINE_OR_BYTE, addr);
      end
      if (env.agents[1].req_credits != ReqCredits)
        fail($sformatf("undefined request opcodes: agent 1 holds %0d REQ credits", env.agents[1].req_credits));
      expect_snoops(line, '0, "undefined request opcodes");
      expect_state(0, line, CS_M, "undefined request opcodes");

      // the line still serves requests
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared after undefined opcodes");
      expect_state(0, line, CS_O, "ReadShared after undefined opcodes");
      run(2, REQ_READ_UNIQUE, line, txn);
      finish_traffic();
      expect_no_report("traffic after undefined opcodes");
    endtask

    // peeks at the error reports inside the home
    task test_err_req_misaligned();
      nhn_tb_txn txn;
      line_t line = line_at(31, 2);
      logic [LineOffW-1:0] offsets[2] = '{LineOffW'(3), LineOffW'(44)};
      req_op_e ops[2] = '{REQ_ATOMIC_ADD, REQ_ATOMIC_COMPARE};
      wait_init();
      dirty_line(line);
      mark_snoops(line);
      mark_errors();

      foreach (offsets[k]) begin
        addr_t addr = {line, offsets[k]};
        string what = $sformatf("atomic at offset %0d", offsets[k]);
        txn = env.agents[1].inject_request(ops[k], addr, 0);
        wait_error_comp(txn, what);
        wait_reports(200);
        expect_report(what, ERR_MISALIGNED, 1, ADDR_EXACT, addr);
      end
      if (env.agents[1].req_credits != ReqCredits)
        fail($sformatf("misaligned atomics: agent 1 holds %0d REQ credits", env.agents[1].req_credits));
      expect_snoops(line, '0, "misaligned atomics");
      expect_state(0, line, CS_M, "misaligned atomics");

      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "ReadShared after misaligned atomics");
      run(2, REQ_READ_UNIQUE, line, txn);
      finish_traffic();
      expect_no_report("traffic after misaligned atomics");
    endtask

    // peeks at the error reports inside the home
    task test_err_req_no_credit();
      nhn_tb_txn txn;
      line_t line = line_at(40, 7);
      inject_in_walk(1, "REQ");
      wait_reports(200);
      expect_report("REQ without credit", ERR_NO_CREDIT, 1);
      wait_init();
      expect_full_credits("REQ without credit");

      // the dropped ReadShared took nothing, so the line still misses
      mark_snoops(line);
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared after a dropped one");
      run(2, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "second reader");
      finish_traffic();
      expect_no_report("traffic after a REQ without credit");
    endtask

    // peeks at the error reports inside the home
    task test_err_rsp_no_credit();
      nhn_tb_txn txn;
      line_t line = line_at(41, 7);
      inject_in_walk(2, "RSP_IN");
      wait_reports(200);
      expect_report("RSP_IN without credit", ERR_NO_CREDIT, 2);
      wait_init();
      expect_full_credits("RSP_IN without credit");

      run(2, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared after a dropped CompAck");
      run(3, REQ_READ_UNIQUE, line, txn);
      expect_state(2, line, CS_I, "ReadUnique after a dropped CompAck");
      finish_traffic();
      expect_no_report("traffic after an RSP_IN flit without credit");
    endtask

    // peeks at the error reports inside the home
    task test_err_rsp_opcode();
      nhn_tb_txn txn;
      nhn_tb_txn next;
      line_t line = line_at(42, 3);
      wait_init();
      mark_errors();

      // the reader holds its CompAck, so the line stays blocked behind the tracker
      env.agents[1].hold_ack = 1;
      run(1, REQ_READ_SHARED, line, txn);
      for (int opcode = 2; opcode < 4; opcode++) begin
        string what = $sformatf("RSP_IN opcode %0d", opcode);
        env.agents[1].inject_rspi(rspi(2'(opcode), txn.trk), 0);
        wait_raw_sent(1);
        wait_reports(200);
        expect_report(what, ERR_BAD_OPCODE, 1);
      end
      next = issue(2, REQ_READ_UNIQUE, line);
      wait_cycles(300);
      if (next.done) fail("an undefined RSP_IN opcode was taken as the CompAck");
      env.agents[1].hold_ack = 0;
      wait_done(next);
      expect_state(1, line, CS_I, "ReadUnique after the CompAck");
      finish_traffic();
      expect_no_report("traffic after undefined RSP_IN opcodes");
    endtask

    // peeks at the error reports inside the home
    task test_err_ack_idle();
      nhn_tb_txn txn;
      nhn_tb_txn next;
      line_t line = line_at(43, 3);
      wait_init();
      wait_cycles(100);
      mark_errors();

      // an idle tracker and an unexpected CompAck both describe this flit, so either kind is taken
      env.agents[1].inject_rspi(rspi(RSPI_COMP_ACK, idle_tracker()), 0);
      wait_raw_sent(1);
      wait_reports(200);
      expect_report("CompAck to an idle tracker", ERR_IDLE_TRK, 1, ADDR_ANY, '0, ERR_BAD_ACK);

      // a CompAck from an agent that is not the requester
      env.agents[2].hold_ack = 1;
      run(2, REQ_READ_SHARED, line, txn);
      env.agents[3].inject_rspi(rspi(RSPI_COMP_ACK, txn.trk), 0);
      wait_raw_sent(3);
      wait_reports(200);
      expect_report("CompAck from another agent", ERR_BAD_ACK, 3);
      next = issue(0, REQ_READ_UNIQUE, line);
      wait_cycles(300);
      if (next.done) fail("a CompAck from another agent completed the transaction");
      env.agents[2].hold_ack = 0;
      wait_done(next);
      expect_state(2, line, CS_I, "ReadUnique after the real CompAck");
      finish_traffic();
      expect_no_report("traffic after stray CompAcks");
    endtask

    // peeks at the error reports inside the home
    task test_err_snp_not_snooped();
      nhn_tb_txn txn;
      line_t line = line_at(44, 3);
      trk_t trk;
      wait_init();
      run(0, REQ_READ_UNIQUE, line, txn);
      mark_errors();

      // agent 0 sits on the snoop, so the tracker waits for its response
      env.agents[0].hold_snp = 1;
      txn = issue(1, REQ_READ_SHARED, line);
      wait_snoop(0, line);
      foreach (env.agents[0].snp_q[k]) if (env.agents[0].snp_q[k].line == line) trk = env.agents[0].snp_q[k].trk;
      env.agents[2].inject_rspi(rspi(RSPI_SNP_RESP, trk), 0);
      wait_raw_sent(2);
      wait_reports(200);
      expect_report("SnpResp from an agent not snooped", ERR_NOT_SNOOPED, 2);
      wait_cycles(100);
      if (txn.done) fail("ReadShared completed before the snooped agent answered");
      env.agents[0].hold_snp = 0;
      wait_done(txn);
      expect_grant(txn, CS_S, 1, "ReadShared after a stray SnpResp");
      expect_state(0, line, CS_S, "owner after a stray SnpResp");
      wait_quiet(2000);
      wait_cycles(100);
      expect_no_report("ReadShared after a stray SnpResp");

      env.agents[3].inject_rspi(rspi(RSPI_SNP_RESP, idle_tracker()), 0);
      wait_raw_sent(3);
      wait_reports(200);
      expect_report("SnpResp to an idle tracker", ERR_IDLE_TRK, 3);
      run(3, REQ_READ_UNIQUE, line, txn);
      finish_traffic();
      expect_no_report("traffic after stray SnpResps");
    endtask

    // peeks at the error reports inside the home
    task test_err_dat_idle();
      nhn_tb_txn txn;
      line_t line = line_at(45, 3);
      wait_init();
      wait_cycles(100);
      mark_errors();

      env.agents[1].inject_dati(cancel_flit(idle_tracker()), 0);
      wait_raw_sent(1);
      wait_reports(200);
      expect_report("CopyCancel to an idle tracker", ERR_IDLE_TRK, 1);

      // a two-beat message may be reported once or once per flit
      for (int beat = 0; beat < 2; beat++) begin
        dati_flit_t flit = '0;
        flit.opcode = DATI_SNP_DATA;
        flit.trk = idle_tracker();
        flit.dirty = 1;
        flit.beat = beat[0];
        flit.last = (beat == 1);
        flit.data = {BeatW / 32{$urandom}};
        env.agents[2].inject_dati(flit, 0);
      end
      wait_raw_sent(2);
      wait_reports(200);
      expect_report("SnpData to an idle tracker", ERR_IDLE_TRK, 2, ADDR_ANY, '0, ERR_NONE, 2);

      // write-backs and forwards still carry the right data
      dirty_line(line);
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "forward after stray data");
      run(0, REQ_WRITE_BACK_FULL, line, txn);
      run(2, REQ_READ_UNIQUE, line, txn);
      finish_traffic();
      expect_no_report("traffic after stray data");
    endtask

    // peeks at the error reports inside the home
    task test_err_dat_no_credit();
      nhn_tb_txn txn;
      line_t line = line_at(46, 3);
      inject_in_walk(1, "DAT_IN");
      wait_reports(200);
      expect_report("DAT_IN without credit", ERR_NO_CREDIT, 1);
      wait_init();
      expect_full_credits("DAT_IN without credit");

      dirty_line(line);
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_S, 1, "forward after a dropped flit");
      run(0, REQ_WRITE_BACK_FULL, line, txn);
      finish_traffic();
      expect_no_report("traffic after a DAT_IN flit without credit");
    endtask

    // peeks at the error reports inside the home
    task test_err_mem_write();
      nhn_tb_txn txn;
      line_t line = line_at(47, 3);
      wait_init();
      dirty_line(line);
      mark_errors();
      mem_berr_line[line] = 1;
      run(0, REQ_WRITE_BACK_FULL, line, txn);
      wait_memory(100);
      if (mem_berr_count != 1) fail("the B error was not injected");
      wait_reports(500);
      expect_report("B error", ERR_MEM_WRITE, -1, ADDR_EXACT, {line, LineOffW'(0)});

      // the write-tracking entry is free again and the line is served from memory
      run(1, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared after a B error");
      if (!env.agents[1].store(line)) fail("store after a B error refused");
      run(1, REQ_WRITE_BACK_FULL, line, txn);
      run(2, REQ_READ_SHARED, line, txn);
      finish_traffic();
      expect_no_report("traffic after a B error");
    endtask

    // peeks at the error reports inside the home
    task test_err_mem_read();
      nhn_tb_txn txn;
      line_t line = line_at(48, 3);
      wait_init();
      mark_errors();
      mem_rerr_line[line] = 1;
      run(1, REQ_READ_SHARED, line, txn);
      if (mem_rerr_count != 1) fail("the R error was not injected");
      if (!txn.got_data || !txn.err) fail("CompData after an R error does not carry err");

      wait_reports(100);
      expect_report("R error in a ReadShared", ERR_MEM_READ, -1, ADDR_LINE_OR_BYTE,
                    {line, LineOffW'(0)});

      run(2, REQ_READ_SHARED, line, txn);
      if (txn.err) fail("ReadShared after an R error carries err");
      run(3, REQ_READ_UNIQUE, line, txn);
      finish_traffic();
      expect_no_report("traffic after an R error");
    endtask

    `include "nhn_tb_atomic_tests.svh"
    `include "nhn_tb_retry_tests.svh"
    `include "nhn_tb_ctl_tests.svh"
    `include "nhn_tb_cover_tests.svh"
    `include "nhn_tb_snoop_bound_tests.svh"
    `include "nhn_tb_snoop_order_tests.svh"
    `include "nhn_tb_stored_snoop_tests.svh"
    `include "nhn_tb_turn_grant_tests.svh"
    `include "nhn_tb_bank_wait_tests.svh"

    // every atomic on an uncached, dirty, shared and clean line, each result read back
    task test_atomic_ops();
      nhn_tb_txn txn;
      req_op_e ops[7] = '{REQ_ATOMIC_ADD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE, REQ_ATOMIC_SMAX,
                          REQ_ATOMIC_SMIN, REQ_ATOMIC_UMAX, REQ_ATOMIC_UMIN};
      wait_init();
      mark_errors();
      foreach (ops[k]) begin
        for (int setup = 0; setup < 4; setup++) begin
          line_t line = line_at(60 + k, 1 + setup);
          logic [2:0] word = 3'(k + 3 * setup);
          logic [63:0] operand = {$urandom, $urandom};
          logic [63:0] compare;
          line_data_t start_value;
          agent_mask_t holders = '0;
          string what = $sformatf("atomic opcode %0d, setup %0d", ops[k], setup);
          case (setup)
            1: begin
              run(1, REQ_READ_UNIQUE, line, txn);
              if (!env.agents[1].store(line)) fail("setup: store refused");
              holders = agent_mask_t'(2);
            end
            2: begin
              run(1, REQ_READ_SHARED, line, txn);
              run(2, REQ_READ_SHARED, line, txn);
              holders = agent_mask_t'(6);
            end
            3: begin
              run(1, REQ_READ_UNIQUE, line, txn);
              holders = agent_mask_t'(2);
            end
            default: ;
          endcase
          start_value = env.model.value(line);
          // a compare-swap matches on odd setups; the sign bit varies for min and max
          compare = setup[0] ? start_value[word*64+:64] : ~start_value[word*64+:64];
          if (setup == 2) operand[63] = ~start_value[word*64+63];
          mark_snoops(line);
          txn = env.agents[0].atomic(ops[k], line, word, operand, compare);
          wait_done(txn);
          if (!txn.got_data || txn.err) fail($sformatf("%s: no CompData or an error", what));
          expect_snoops(line, holders, what);
          for (int a = 1; a < 3; a++) expect_state(a, line, CS_I, what);
          run(3, REQ_READ_SHARED, line, txn);
          void'(env.agents[3].drop(line));
        end
      end
      finish_traffic();
      expect_no_report("atomics");
    endtask

    // an atomic to a line held dirty under a pair vector, or under the exact vector
    task test_atomic_dirty_coarse();
      nhn_tb_txn txn;
      line_t line = line_at(77, 5);
      int requester = NumAgents - 1;
      agent_mask_t targets;
      wait_init();
      mark_errors();
      run(1, REQ_READ_UNIQUE, line, txn);
      if (!env.agents[1].store(line)) fail("setup: store refused");
      if (NumAgents > 4) begin
        run(4, REQ_READ_SHARED, line, txn);
        run(8, REQ_READ_SHARED, line, txn);
        targets = agent_mask_t'(16'h0333);
      end else begin
        run(2, REQ_READ_SHARED, line, txn);
        targets = agent_mask_t'(4'b0110);
      end
      expect_state(1, line, CS_O, "owner before the atomic");
      mark_snoops(line);
      txn = env.agents[requester].atomic(REQ_ATOMIC_ADD, line, 3'd5, 64'h0000_0001_0000_0003);
      wait_done(txn);
      if (!txn.got_data || txn.err) fail("atomic to a dirty line: no CompData or an error");
      expect_snoops(line, targets, "atomic to a dirty line");
      foreach (env.agents[a]) expect_state(a, line, CS_I, "atomic to a dirty line");
      run(0, REQ_READ_SHARED, line, txn);
      expect_grant(txn, CS_E, 1, "ReadShared after the atomic");
      finish_traffic();
      expect_no_report("atomic to a dirty line");
    endtask

    // Each add of a round of one add per agent returns a distinct count of that round, the
    // old value less the counter's start.
    function void check_round_adds(nhn_tb_txn adds[$], int round, word_t start_value,
                                   ref bit seen[word_t]);
      word_t counted;
      foreach (adds[k]) begin
        counted = adds[k].old_value - start_value;
        if (!adds[k].got_data || adds[k].err)
          fail($sformatf("round %0d: agent %0d add ended without CompData or with err", round,
                         adds[k].agent));
        else if (counted < word_t'(round * NumAgents) || counted >= word_t'((round + 1) * NumAgents))
          fail($sformatf("round %0d: agent %0d add returned %h, outside %h to %h", round,
                         adds[k].agent, adds[k].old_value, start_value + word_t'(round * NumAgents),
                         start_value + word_t'((round + 1) * NumAgents - 1)));
        else if (seen.exists(adds[k].old_value))
          fail($sformatf("round %0d: agent %0d add returned %h a second time", round,
                         adds[k].agent, adds[k].old_value));
        seen[adds[k].old_value] = 1;
      end
    endfunction

    // every agent adds to one counter at once, and the sum is read back
    task test_atomic_counter();
      nhn_tb_txn txns[$];
      nhn_tb_txn txn;
      line_t line = line_at(90, 3);
      int unsigned rounds = 6;
      int unsigned total = rounds * NumAgents;
      line_data_t prior;
      word_t start_value;
      bit seen[word_t];
      wait_init();
      mark_errors();
      prior = mem_read(line);
      start_value = prior[7*64+:64];

      // each add of a round returns a distinct count of that round
      for (int round = 0; round < int'(rounds); round++) begin
        foreach (env.agents[a]) txns.push_back(env.agents[a].atomic(REQ_ATOMIC_ADD, line, 3'd7, 64'd1));
        foreach (txns[k]) wait_done(txns[k], 20000);
        check_round_adds(txns, round, start_value, seen);
        txns.delete();
      end

      // the sum as the home returns it
      run(0, REQ_READ_SHARED, line, txn);
      if (!txn.got_data || txn.err) fail("ReadShared of the counter: no CompData or an error");
      else if (txn.data[7*64+:64] != start_value + 64'(total))
        fail($sformatf("shared counter reads %h after %0d adds to %h, expected %h",
                       txn.data[7*64+:64], total, start_value, start_value + 64'(total)));
      finish_traffic();
      expect_no_report("shared counter");
    endtask

    // each operation on corner values: a swap sets the old word, and the next swap returns the
    // result, so every result is checked against the model
    task test_atomic_corners();
      nhn_tb_txn txns[$];
      nhn_tb_txn txn;
      req_op_e ops[6] = '{REQ_ATOMIC_ADD, REQ_ATOMIC_COMPARE, REQ_ATOMIC_SMAX, REQ_ATOMIC_SMIN,
                          REQ_ATOMIC_UMAX, REQ_ATOMIC_UMIN};
      logic [63:0] corners[5] = '{64'h0, 64'h1, 64'h7fff_ffff_ffff_ffff, 64'h8000_0000_0000_0000,
                                  64'hffff_ffff_ffff_ffff};
      wait_init();
      mark_errors();
      foreach (corners[i]) begin
        foreach (corners[j]) begin
          foreach (ops[k]) begin
            txns.push_back(env.agents[k%NumAgents].atomic(REQ_ATOMIC_SWAP, line_at(100 + k, 2),
                                                           3'(k), corners[i]));
          end
          foreach (txns[n]) wait_done(txns[n]);
          txns.delete();
          foreach (ops[k]) begin
            logic [63:0] operand = (ops[k] == REQ_ATOMIC_COMPARE) ? ~corners[j] : corners[j];
            txns.push_back(env.agents[k%NumAgents].atomic(ops[k], line_at(100 + k, 2), 3'(k),
                                                           operand, corners[j]));
          end
          foreach (txns[n]) wait_done(txns[n]);
          txns.delete();
        end
      end
      foreach (ops[k]) run(NumAgents - 1, REQ_READ_SHARED, line_at(100 + k, 2), txn);
      finish_traffic();
      expect_no_report("atomics on corner values");
    endtask

    // peeks at the error reports inside the home
    task test_atomic_err();
      nhn_tb_txn txn;
      line_t line = line_at(95, 6);
      int unsigned writes;
      wait_init();
      mark_errors();
      mem_rerr_line[line] = 1;
      writes = mem_aw_total.exists(line) ? mem_aw_total[line] : 0;
      txn = env.agents[2].atomic(REQ_ATOMIC_SWAP, line, 3'd1, 64'hdead_beef_0123_4567);
      wait_done(txn);
      if (mem_rerr_count != 1) fail("the R error was not injected");
      if (!txn.got_data || !txn.err) fail("atomic CompData after an R error does not carry err");
      wait_reports(100);
      expect_report("R error in an atomic", ERR_MEM_READ, 2, ADDR_LINE_OR_BYTE,
                    {line, LineOffW'(0)});
      wait_cycles(300);
      if ((mem_aw_total.exists(line) ? mem_aw_total[line] : 0) != writes)
        fail("an atomic with an R error wrote memory");
      run(1, REQ_READ_SHARED, line, txn);
      if (txn.err) fail("ReadShared after an atomic R error carries err");
      finish_traffic();
      expect_no_report("traffic after an atomic R error");
    endtask

    virtual task run_test(string name);
      bit found;
      case (name)
        "smoke": test_smoke();
        "read_states": test_read_states();
        "direct_transfer": test_direct_transfer();
        "upgrade": test_upgrade();
        "copy_back": test_copy_back();
        "crossing": test_crossing();
        "victim_pinned": test_victim_pinned();
        "all_pinned": test_all_pinned();
        "snp_stored_multicast": test_snp_stored_multicast();
        "r1_clean_unique": test_r1_clean_unique();
        "r2_late_response": test_r2_late_response();
        "r4_clean_shared": test_r4_clean_shared();
        "r5_write_held": test_r5_write_held();
        "wb_stream": test_wb_stream();
        "latency": test_latency();
        "latency_unique_shared": test_latency_unique_shared();
        "case1_clean_unique_dirty_owner": test_case1_clean_unique_dirty_owner();
        "case3_woken_successor_pin": test_case3_woken_successor_pin();
        "case6_reserve": test_case6_reserve();
        "long_reset": test_long_reset();
        "m1_pred_frees_at_chain": test_m1_pred_frees_at_chain();
        "m2_last_tracker_p0_p3": test_m2_last_tracker_p0_p3();
        "m3_replay_free_in_flight": test_m3_replay_free_in_flight();
        "m4_wake_with_queued_successor": test_m4_wake_with_queued_successor();
        "random": test_random(0, 0, 0);
        "random_bp": test_random(1, 0, 0);
        "random_err": test_random(0, 1, 0);
        "random_reset": test_random(1, 0, 1);
        "err_req_opcode": test_err_req_opcode();
        "err_req_misaligned": test_err_req_misaligned();
        "err_req_no_credit": test_err_req_no_credit();
        "err_rsp_no_credit": test_err_rsp_no_credit();
        "err_rsp_opcode": test_err_rsp_opcode();
        "err_ack_idle": test_err_ack_idle();
        "err_snp_not_snooped": test_err_snp_not_snooped();
        "err_not_snooped_reused": test_err_not_snooped_reused();
        "snp_port_store_order": test_snp_port_store_order();
        "err_dat_idle": test_err_dat_idle();
        "err_dat_no_credit": test_err_dat_no_credit();
        "err_mem_write": test_err_mem_write();
        "err_mem_read": test_err_mem_read();
        "atomic_ops": test_atomic_ops();
        "atomic_dirty_coarse": test_atomic_dirty_coarse();
        "atomic_counter": test_atomic_counter();
        "atomic_err": test_atomic_err();
        "atomic_corners": test_atomic_corners();
        "stored_snoop_starvation": test_stored_snoop_starvation();
        "err_not_snooped_address": test_err_not_snooped_address();
        default: begin
          run_atomic_test(name, found);
          if (!found) run_retry_test(name, found);
          if (!found) run_cover_test(name, found);
          if (!found) run_stored_snoop_test(name, found);
          if (!found) run_turn_grant_test(name, found);
          if (!found) run_bank_wait_test(name, found);
          if (found) return;
          if (name.len() > 5 && name.substr(0, 4) == "tput_") test_tput(name);
          else if (is_ctl_test(name)) run_ctl_test(name);
          else fail($sformatf("unknown test %s", name));
        end
      endcase
    endtask

  endclass

endpackage
