    function bit is_late_snoop_test(string name);
      return name inside {"io_write_late_snoop", "io_write_late_snoop_lines",
                          "io_partial_late_snoop"};
    endfunction

    task run_late_snoop_test(string name, output bit found);
      found = 1;
      case (name)
        "io_write_late_snoop": test_io_write_late_snoop(0);
        "io_partial_late_snoop": test_io_write_late_snoop(1);
        "io_write_late_snoop_lines": test_io_write_late_snoop_lines();
        default: found = 0;
      endcase
    endtask

    localparam int unsigned LateSnoopDelay = 300;

    // the agent holds the line in S alone, in E, or in O with the other agent in S
    task hold_line(line_t line, cstate_e st, int a, int other, output agent_mask_t holders);
      nhn_tb_txn txn;
      case (st)
        CS_S: begin
          run(other, REQ_READ_SHARED, line, txn);
          run(a, REQ_READ_SHARED, line, txn);
          run(other, REQ_EVICT, line, txn);
          holders = mask(a);
        end
        CS_E: begin
          run(a, REQ_READ_SHARED, line, txn);
          holders = mask(a);
        end
        default: begin
          dirty_at(a, line);
          run(other, REQ_READ_SHARED, line, txn);
          expect_state(other, line, CS_S, "setup of O");
          holders = mask(a, other);
        end
      endcase
      expect_state(a, line, st, "setup");
    endtask

    function void snoop_delay(agent_mask_t holders, int unsigned delay);
      foreach (env.agents[a]) env.agents[a].snp_delay = holders[a] ? delay : 0;
    endfunction

    // every holder of each line got an invalidation, answered it late, and B came after the
    // last answer
    task expect_b_after_answers(nhn_tb_io_burst burst, line_t lines[$], agent_mask_t holders[$],
                                longint unsigned since, string what);
      io_wait(burst, 5000);
      wait_answers(2 * LateSnoopDelay + 1000);
      snoop_delay('0, 0);
      expect_resp(burst, RespOkay, what);
      foreach (lines[n]) begin
        foreach (env.agents[a]) begin
          bit snooped = 0;
          foreach (env.agents[a].snp_log[k]) begin
            snp_rec_t rec = env.agents[a].snp_log[k];
            longint unsigned answer;
            if (rec.cycle < since || rec.flit.line != lines[n] || !is_invalidating(rec.flit.opcode))
              continue;
            snooped = 1;
            answer = rspi_cycle(a, RSPI_SNP_RESP, rec.flit.trk, rec.cycle);
            if (answer < rec.cycle + LateSnoopDelay) begin
              fail($sformatf("case not reached: %s: agent %0d answered line %h in cycle %0d, %0d cycles after its snoop",
                             what, a, lines[n], answer, answer - rec.cycle));
              continue;
            end
            $display("RESULT %s line %h agent %0d snoop %0d answered in cycle %0d, B in cycle %0d",
                     what, lines[n], a, rec.flit.opcode, answer, burst.done_cycle);
            if (burst.done_cycle <= answer)
              fail($sformatf("%s: B in cycle %0d, %0d cycles before agent %0d answered the invalidation of line %h",
                             what, burst.done_cycle, answer - burst.done_cycle, a, lines[n]));
          end
          if (holders[n][a] && !snooped)
            fail($sformatf("%s: holder %0d of line %h was not invalidated", what, a, lines[n]));
          if (!holders[n][a] && snooped)
            fail($sformatf("%s: agent %0d was snooped for line %h it does not hold", what, a,
                           lines[n]));
          expect_state(a, lines[n], CS_I, what);
        end
      end
    endtask

    // the agents have taken and answered every snoop
    task wait_answers(int unsigned limit);
      int unsigned waited = 0;
      forever begin
        bit quiet = 1;
        foreach (env.agents[a])
          if (env.agents[a].snp_q.size() != 0 || env.agents[a].rspi_out.size() != 0) quiet = 0;
        if (quiet) break;
        if (waited++ > limit) begin
          fail($sformatf("snoops still unanswered after %0d cycles", limit));
          finish_report();
        end
        @(posedge vif.clk);
      end
      wait_cycles(2);
    endtask

    // One-line writes to a line held in S, in E, and in O with a second holder in S, each
    // three times. The holders answer 300 cycles after each snoop and memory gives B within
    // 30 cycles, so B must wait for the snoop responses and not for memory.
    task test_io_write_late_snoop(bit partial);
      cstate_e states[3] = '{CS_S, CS_E, CS_O};
      string kind = partial ? "partial write" : "full write";
      mem_lat_min = 4;
      mem_lat_max = 58;
      wait_init();
      for (int round = 0; round < 3; round++) begin
        foreach (states[v]) begin
          nhn_tb_io_burst burst;
          agent_mask_t holders;
          line_t line = line_at(840 + 4 * round + v, 14);
          string what = $sformatf("%s over %s, round %0d", kind, state_name(states[v]), round);
          longint unsigned since;
          hold_line(line, states[v], 1, 2, holders);
          snoop_delay(holders, LateSnoopDelay);
          since = now;
          if (partial) burst = io_partial(io_id_t'(v), line, 0, 4);
          else burst = io_lines(1, io_id_t'(v), line);
          expect_b_after_answers(burst, '{line}, '{holders}, since, what);
          run_check_read(3, line, burst, what);
        end
      end
      io_finish();
    endtask

    // an agent read after B returns the burst's bytes
    task run_check_read(int a, line_t line, nhn_tb_io_burst burst, string what);
      nhn_tb_txn txn;
      run(a, REQ_READ_SHARED, line, txn);
      foreach (burst.segments[k]) begin
        nhn_tb_io_segment seg = burst.segments[k];
        if (seg.line == line && !env.model.same(txn.data, seg.data, seg.strobe))
          fail($sformatf("%s: a read after B misses the written bytes of line %h", what, line));
      end
    endtask

    // Multi-line writes: three lines held in S, E and O with a sharer, then four lines with only
    // the last one held, so B waits for the answers of every line and not only the first.
    task test_io_write_late_snoop_lines();
      cstate_e states[3] = '{CS_S, CS_E, CS_O};
      mem_lat_min = 4;
      mem_lat_max = 58;
      wait_init();
      for (int round = 0; round < 3; round++) begin
        nhn_tb_io_burst burst;
        agent_mask_t holders[$];
        agent_mask_t held_last;
        agent_mask_t all = '0;
        line_t lines[$];
        line_t base = line_at(880 + 8 * round, 15);
        string what = $sformatf("three-line write, round %0d", round);
        longint unsigned since;
        foreach (states[v]) begin
          agent_mask_t held;
          lines.push_back(base + v);
          hold_line(base + v, states[v], 1 + v % 3, 1 + (v + 1) % 3, held);
          holders.push_back(held);
          all |= held;
        end
        snoop_delay(all, LateSnoopDelay);
        since = now;
        burst = io_lines(1, io_id_t'(round), base, 3);
        expect_b_after_answers(burst, lines, holders, since, what);
        foreach (lines[n]) run_check_read(0, lines[n], burst, what);

        lines.delete();
        holders.delete();
        base = line_at(884 + 8 * round, 15);
        what = $sformatf("four-line write, last line held in %s, round %0d",
                         state_name(states[round]), round);
        for (int n = 0; n < 3; n++) begin
          lines.push_back(base + n);
          holders.push_back('0);
        end
        lines.push_back(base + 3);
        hold_line(base + 3, states[round], 2, 3, held_last);
        holders.push_back(held_last);
        snoop_delay(held_last, LateSnoopDelay);
        since = now;
        burst = io_lines(1, io_id_t'(4 + round), base, 4);
        expect_b_after_answers(burst, lines, holders, since, what);
        foreach (lines[n]) run_check_read(0, lines[n], burst, what);
      end
      io_finish();
    endtask
