    function bit is_ctl_test(string name);
      case (name)
        "chain_behind_freeing_eviction", "reg_access", "reg_first_cycle", "err_log_kinds",
            "err_log_second_req", "err_log_second_evict", "err_log_same_cycle", "connect_sequence", "connect_mission", "connect_many",
            "connect_reset", "connect_evict_churn", "connect_evict_holder", "evict_request_no_error":
        return 1;
        default: return 0;
      endcase
    endfunction

    function int unsigned ctl_cycle_limit(string name);
      case (name)
        "chain_behind_freeing_eviction": return 150000;
        "connect_sequence", "connect_mission", "connect_many", "connect_reset", "connect_evict_churn",
            "connect_evict_holder":
        return 250000;
        default: return 60000;
      endcase
    endfunction

    task run_ctl_test(string name);
      case (name)
        "chain_behind_freeing_eviction": test_chain_behind_freeing_eviction();
        "reg_access": test_reg_access();
        "reg_first_cycle": test_reg_first_cycle();
        "err_log_kinds": test_err_log_kinds();
        "err_log_second_req": test_err_log_second_req();
        "err_log_second_evict": test_err_log_second_evict();
        "err_log_same_cycle": test_err_log_same_cycle();
        "connect_sequence": test_connect_sequence();
        "connect_mission": test_connect_mission();
        "connect_many": test_connect_many();
        "connect_reset": test_connect_reset();
        "connect_evict_churn": test_connect_evict_churn(0);
        "connect_evict_holder": test_connect_evict_churn(1);
        "evict_request_no_error": test_evict_request_no_error();
        default: fail($sformatf("unknown test %s", name));
      endcase
    endtask

    // cycle of the first SnpResp the agent sent since the given cycle, 0 if none
    function longint unsigned snp_resp_cycle(int a, longint unsigned since);
      foreach (env.agents[a].rspi_log[k]) begin
        rspi_rec_t rec = env.agents[a].rspi_log[k];
        if (rec.cycle >= since && rec.flit.opcode == RSPI_SNP_RESP) return rec.cycle;
      end
      return 0;
    endfunction

    // a snoop for the line reached the agent since the mark
    task wait_snooped(int a, line_t line);
      int unsigned waited = 0;
      while (env.agents[a].snoops_seen(line) == snoop_mark[a]) begin
        if (waited++ > 3000) begin
          fail($sformatf("agent %0d never snooped for line %h", a, line));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    // An eviction tracker frees around the cycle a CleanInvalid to its line chains behind it,
    // and a miss to the same set follows at once. The CleanInvalid needs no way and stays live
    // while its Comp waits for a credit, so the miss must take the one eligible way meanwhile.
    task test_chain_behind_freeing_eviction();
      bit seen[int];
      int pin_holder = 0;
      int pinner = 1;
      int holder = 2;
      int requester = 3;
      wait_init();
      for (int delay = 0; delay <= 15; delay++) begin
        nhn_tb_txn txn;
        nhn_tb_txn pins[$];
        nhn_tb_txn blockers[$];
        nhn_tb_txn miss;
        nhn_tb_txn succ;
        nhn_tb_txn follower;
        line_t victims[$];
        int unsigned set = 500 + delay;
        line_t evicted = line_at(set, SfWays);
        line_t fresh = line_at(set, SfWays + 1);
        line_t late = line_at(set, SfWays + 2);
        longint unsigned start;
        longint unsigned resp_cycle;
        bit done;

        // a full set, every way but one pinned by a held snoop response
        for (int way = 0; way < SfWays - 1; way++)
          pins.push_back(issue(pin_holder, REQ_READ_SHARED, line_at(set, 1 + way)));
        run(holder, REQ_READ_SHARED, evicted, txn);
        foreach (pins[k]) wait_done(pins[k]);
        pins.delete();
        env.agents[pin_holder].hold_snp_resp = 1;
        for (int way = 0; way < SfWays - 1; way++)
          pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(set, 1 + way)));
        foreach (pins[k]) wait_sent(pins[k]);
        wait_cycles(100);

        // the miss evicts the one free way, and the eviction waits on the holder's response
        env.agents[holder].hold_snp_resp = 1;
        env.agents[holder].snp_resp_release = 0;
        mark_snoops(evicted);
        run(requester, REQ_READ_SHARED, fresh, txn);
        miss = txn;
        expect_grant(miss, CS_E, 1, "miss that evicts");
        wait_snooped(holder, evicted);

        // the requester's RSP_OUT credits are used up by Comps it does not take yet
        env.agents[requester].rspo_busy_pct = 100;
        for (int k = 0; k < int'(env.agents[requester].rspo_slots); k++)
          blockers.push_back(issue(requester, REQ_MAKE_INVALID, line_at(700 + 4 * delay + k, 9)));
        while (env.agents[requester].rspo_q.size() < env.agents[requester].rspo_slots)
          @(posedge vif.clk);
        wait_cycles(20);

        // the CleanInvalid chains behind the eviction, the miss right behind it
        start = now + 8;
        succ = issue_at(requester, REQ_CLEAN_INVALID, evicted, start);
        follower = issue_at(pinner, REQ_READ_SHARED, late, start + 1);
        env.agents[holder].snp_resp_release = start + delay - 4;
        wait_done_within(follower, 400, done);
        resp_cycle = snp_resp_cycle(holder, miss.send_cycle);
        if (resp_cycle != 0 && succ.sent) seen[int'(resp_cycle)-int'(succ.send_cycle)] = 1;
        $display("RESULT chain_behind_eviction eviction SnpResp %0d cycles after acceptance, miss behind it done after %0d",
                 int'(resp_cycle) - int'(succ.send_cycle),
                 done ? int'(follower.done_cycle) - int'(follower.send_cycle) : -1);
        if (!done) begin
          fail($sformatf(
               "miss waited on a CleanInvalid that holds no way (eviction SnpResp %0d cycles after acceptance)",
               int'(resp_cycle) - int'(succ.send_cycle)
               ));
        end
        env.agents[requester].rspo_busy_pct = 0;
        wait_done(follower);
        wait_done(succ);
        foreach (blockers[k]) wait_done(blockers[k]);
        if (succ.retried || follower.retried) fail("request retried with trackers free");
        expect_grant(follower, CS_E, 1, "miss behind a woken CleanInvalid");
        evicted_lines(set, victims);
        if (victims.size() != 2 || victims[0] != evicted || victims[1] != fresh) begin
          fail($sformatf(
               "miss behind a woken CleanInvalid: %0d back-invalidations, expected lines %h then %h",
               victims.size(),
               evicted,
               fresh
               ));
        end
        expect_state(requester, fresh, CS_I, "line evicted for the miss");

        env.agents[pin_holder].hold_snp_resp = 0;
        env.agents[holder].hold_snp_resp = 0;
        env.agents[holder].snp_resp_release = 0;
        foreach (pins[k]) wait_done(pins[k]);
        wait_quiet(20000);
        expect_listed(pinner, late, holder, "miss behind a woken CleanInvalid");
        expect_listed(pin_holder, line_at(set, 1), holder, "pinned line");
      end
      expect_offsets(seen, -4, 11, "the eviction's SnpResp was sent");
      finish_traffic();
    endtask

    // register values after reset
    function apb_data_t agents_value();
      return apb_data_t'((64'd1 << NumAgents) - 1);
    endfunction

    function apb_data_t reset_value(apb_addr_t addr);
      case (addr)
        RegBuildId:
        return {8'(NumDataBufs), 8'(NumTrackers), 8'(NumAgents), 8'(BuildId)};
        RegSfGeometry: return {7'b0, 1'(SfPairVector), 8'(SfWays), 16'(SfSets)};
        RegConnectCtrl, RegConnectStatus: return agents_value();
        RegClassReserve: return {NumClasses{8'(ClassReserveDefault)}};
        RegAgingThreshold: return {NumClasses{8'd64}};
        default: return '0;
      endcase
    endfunction

    function void listed_registers(output apb_addr_t regs[$]);
      regs = '{
          RegBuildId,
          RegSfGeometry,
          RegConnectCtrl,
          RegConnectStatus,
          RegConnectBusy,
          RegClassReserve,
          RegAgingThreshold,
          RegErrStatus,
          RegErrAddrLo,
          RegErrAddrHi,
          RegErrCount,
          RegIrqEnable,
          RegIrqStatus
      };
    endfunction

    task expect_reset_values(string what);
      apb_addr_t regs[$];
      listed_registers(regs);
      foreach (regs[k]) apb_expect(regs[k], reset_value(regs[k]), '1, what);
      if (irq !== 1'b0) fail($sformatf("%s: irq_o is %b", what, irq));
    endtask

    function logic irq();
      return apb_vif.irq;
    endfunction

    // a write to a read-only register completes without PSLVERR and changes nothing
    task write_ignored(apb_addr_t addr, apb_data_t data, string what);
      apb_data_t old_value;
      apb_read(addr, old_value);
      apb_write(addr, data);
      apb_expect(addr, old_value, '1, what);
    endtask

    // reset values, access types, unused bits, byte strobes and unlisted offsets
    task test_reg_access();
      apb_data_t value;
      apb_data_t unused;
      bit slverr;
      int unsigned room = NumTrackers - EvictReserve - 1;
      apb_addr_t unlisted[$] = '{12'h00C, 12'h01C, 12'h028, 12'h02C, 12'h048, 12'h04C, 12'h100,
                                 12'h800, 12'hFFC, 12'h002, 12'h013};
      nhn_tb_txn txn;

      // the APB port answers during the SF walk
      expect_reset_values("during the SF walk");
      apb_expect(RegHomeStatus, 32'h0, '1, "HOME_STATUS during the SF walk");
      wait_init();
      expect_reset_values("after the SF walk");
      apb_expect(RegHomeStatus, 32'h1, '1, "HOME_STATUS after the SF walk");
      write_ignored(RegHomeStatus, 32'hFFFF_FFFF, "write to HOME_STATUS");

      // read-only registers ignore writes
      write_ignored(RegBuildId, ~reset_value(RegBuildId), "write to BUILD_ID");
      write_ignored(RegSfGeometry, ~reset_value(RegSfGeometry), "write to SF_GEOMETRY");
      write_ignored(RegConnectStatus, 32'h0, "write to CONNECT_STATUS");
      write_ignored(RegConnectBusy, 32'hFFFF_FFFF, "write to CONNECT_BUSY");
      write_ignored(RegErrAddrLo, 32'h1234_5678, "write to ERR_ADDR_LO");
      write_ignored(RegErrAddrHi, 32'hFFFF_FFFF, "write to ERR_ADDR_HI");

      // read-write registers, every bit
      apb_write(RegAgingThreshold, 32'hA5C3_1E7F);
      apb_expect(RegAgingThreshold, 32'hA5C3_1E7F, '1, "AGING_THRESHOLD");
      apb_write(RegAgingThreshold, 32'h5A3C_E180);
      apb_expect(RegAgingThreshold, 32'h5A3C_E180, '1, "AGING_THRESHOLD");
      apb_write(RegIrqEnable, 32'hFFFF_FFFF);
      apb_expect(RegIrqEnable, 32'h1, '1, "IRQ_ENABLE unused bits");
      if (irq !== 1'b0) fail("irq_o high with nothing pending");
      apb_write(RegIrqEnable, 32'hFFFF_FFFE);
      apb_expect(RegIrqEnable, 32'h0, '1, "IRQ_ENABLE cleared");
      apb_write(RegConnectCtrl, 32'hFFFF_FFFF);
      apb_expect(RegConnectCtrl, agents_value(), '1, "CONNECT_CTRL unused bits");
      apb_expect(RegConnectStatus, agents_value(), '1, "CONNECT_STATUS after all ones");
      apb_expect(RegConnectBusy, 32'h0, '1, "CONNECT_BUSY after all ones");

      // byte strobes
      apb_write(RegAgingThreshold, 32'h0102_0304);
      apb_write(RegAgingThreshold, 32'hFFFF_FFFF, 4'b0101);
      apb_expect(RegAgingThreshold, 32'h01FF_03FF, '1, "AGING_THRESHOLD, strobes 0101");
      apb_write(RegAgingThreshold, 32'h0000_0000, 4'b0000);
      apb_expect(RegAgingThreshold, 32'h01FF_03FF, '1, "AGING_THRESHOLD, no strobe");
      apb_write(RegAgingThreshold, 32'h4040_4040, 4'b1010);
      apb_expect(RegAgingThreshold, 32'h40FF_40FF, '1, "AGING_THRESHOLD, strobes 1010");
      apb_write(RegAgingThreshold, reset_value(RegAgingThreshold));

      // class reservations: the largest legal sum, then refused writes
      apb_write(RegClassReserve, {8'(room), 8'd0, 8'd0, 8'd0});
      apb_expect(RegClassReserve, {8'(room), 8'd0, 8'd0, 8'd0}, '1, "CLASS_RESERVE, largest sum");
      apb_write(RegClassReserve, {8'(room - 3), 8'd1, 8'd1, 8'd1});
      apb_expect(RegClassReserve, {8'(room - 3), 8'd1, 8'd1, 8'd1}, '1, "CLASS_RESERVE, spread");
      apb_write(RegClassReserve, {8'(room - 2), 8'd1, 8'd1, 8'd1}, '1, 1);
      apb_expect(RegClassReserve, {8'(room - 3), 8'd1, 8'd1, 8'd1}, '1,
                 "CLASS_RESERVE after a refused write");
      apb_write(RegClassReserve, 32'hFFFF_FFFF, '1, 1);
      apb_write(RegClassReserve, {8'd0, 8'd0, 8'd0, 8'(room + 1)}, '1, 1);
      apb_write(RegClassReserve, 32'h0000_00FF, 4'b0001, 1);
      apb_expect(RegClassReserve, {8'(room - 3), 8'd1, 8'd1, 8'd1}, '1,
                 "CLASS_RESERVE after refused writes");
      apb_write(RegClassReserve, 32'h0000_0000, 4'b1000);
      apb_expect(RegClassReserve, {8'd0, 8'd1, 8'd1, 8'd1}, '1, "CLASS_RESERVE, strobe 1000");
      apb_write(RegClassReserve, 32'h0);
      apb_expect(RegClassReserve, 32'h0, '1, "CLASS_RESERVE, none");
      apb_write(RegClassReserve, reset_value(RegClassReserve));

      // write-one-to-clear registers with nothing logged
      apb_write(RegErrStatus, 32'hFFFF_FFFF);
      apb_write(RegErrCount, 32'hFFFF_FFFF);
      apb_write(RegIrqStatus, 32'hFFFF_FFFF);

      // unlisted offsets
      foreach (unlisted[k]) begin
        apb_read(unlisted[k], value, 1);
        apb_write(unlisted[k], 32'hFFFF_FFFF, '1, 1);
      end
      expect_reset_values("after writes to unlisted offsets");

      // the block still serves requests with the restored settings
      run(0, REQ_READ_SHARED, line_at(21, 4), txn);
      expect_grant(txn, CS_E, 1, "ReadShared after register writes");
      run(1, REQ_READ_UNIQUE, line_at(21, 4), txn);
      finish_traffic();
      expect_reset_values("at the end");
      expect_no_report("register accesses");
    endtask

    // reset with PREADY and irq_o checked low, released with an APB setup phase in the first
    // cycle
    task reset_with_access(int unsigned cycles, bit write, apb_addr_t addr, apb_data_t wdata,
                           output apb_data_t rdata, output bit slverr);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      env.model.clear();
      apb_vif.psel = 1'b1;
      apb_vif.penable = 1'b0;
      apb_vif.pwrite = write;
      apb_vif.paddr = addr;
      apb_vif.pwdata = wdata;
      apb_vif.pstrb = write ? '1 : '0;
      repeat (cycles) begin
        @(negedge vif.clk);
        if (apb_vif.pready !== 1'b0 || irq !== 1'b0)
          fail($sformatf("in reset: PREADY %b irq_o %b", apb_vif.pready, irq));
      end
      vif.rst_n = 1'b1;
      apb_access(write, addr, wdata, write ? '1 : '0, rdata, slverr, 1);
    endtask

    task test_reg_first_cycle();
      apb_data_t value;
      bit slverr;
      nhn_tb_txn first[NumAgents];
      int unsigned in_flight = 0;
      setup_pools();
      traffic_knobs(5, 5, 90, 5);
      wait_init();
      apb_write(RegIrqEnable, 32'h1);
      apb_write(RegAgingThreshold, 32'h1020_3040);
      apb_write(RegClassReserve, {8'd2, 8'd0, 8'd1, 8'd0});
      traffic_random = 1;
      wait_cycles(1500);

      // reset in mid-traffic, a read of BUILD_ID set up in the first cycle after it
      foreach (env.agents[a]) if (env.agents[a].outstanding() > 0) in_flight++;
      if (in_flight == 0) fail("reset in mid-traffic found no transaction outstanding");
      traffic_random = 0;
      reset_with_access(12, 1'b0, RegBuildId, '0, value, slverr);
      if (slverr || value !== reset_value(RegBuildId))
        fail($sformatf("read in the first cycle after reset: %h PSLVERR %0d", value, slverr));
      expect_reset_values("after a reset in mid-traffic");

      // a write set up in the first cycle after a reset takes effect
      reset_with_access(5, 1'b1, RegAgingThreshold, 32'h0807_0605, value, slverr);
      if (slverr) fail("write in the first cycle after reset got PSLVERR");
      apb_expect(RegAgingThreshold, 32'h0807_0605, '1, "write in the first cycle after reset");
      apb_write(RegAgingThreshold, reset_value(RegAgingThreshold));
      expect_reset_values("after the second reset");

      // traffic resumes
      foreach (env.agents[a]) first[a] = issue(a, REQ_READ_SHARED, pool_lines[a%pool_lines.size()]);
      wait_init();
      foreach (first[a]) wait_done(first[a]);
      traffic_random = 1;
      wait_cycles(1500);
      finish_traffic();
      expect_no_report("resets with APB accesses");
    endtask

    // a second request to a line while the first waits for its CompAck
    task test_err_log_second_req();
      nhn_tb_txn txn;
      nhn_tb_txn held;
      line_t line = line_at(62, 2);
      addr_t addr = {line, LineOffW'(0)};
      wait_init();
      set_irq_enable(1);
      env.agents[3].hold_ack = 1;
      run(3, REQ_READ_SHARED, line, held);
      txn = env.agents[3].inject_request(REQ_READ_UNIQUE, addr, 0);
      wait_error_comp(txn, "second request to a line");
      wait_cycles(20);
      expect_log("second request to a line", ERR_SECOND_REQ, 3, ADDR_EXACT, addr, 1);
      env.agents[3].hold_ack = 0;
      wait_cycles(20);
      expect_state(3, line, CS_E, "first request after a second one was refused");
      clear_log("second request to a line");
      run(2, REQ_READ_UNIQUE, line, txn);
      expect_state(3, line, CS_I, "line after the refused second request");
      finish_traffic();
      expect_irq(0, "at the end");
    endtask

    // a second request to a line while the first, an Evict completed without a tracker, still
    // waits in RSP_OUT for its Comp
    task test_err_log_second_evict();
      nhn_tb_txn blockers[$];
      nhn_tb_txn held;
      nhn_tb_txn evict;
      nhn_tb_txn txn;
      line_t line = line_at(69, 2);
      addr_t addr = {line, LineOffW'(0)};
      wait_init();
      set_irq_enable(1);
      run(3, REQ_READ_SHARED, line, held);

      // the agent takes no RSP_OUT flit, so the home uses up its credits
      env.agents[3].rspo_busy_pct = 100;
      for (int k = 0; k < int'(env.agents[3].rspo_slots); k++)
        blockers.push_back(issue(3, REQ_MAKE_INVALID, line_at(740 + k, 9)));
      while (env.agents[3].rspo_q.size() < env.agents[3].rspo_slots) @(posedge vif.clk);
      evict = issue(3, REQ_EVICT, line);
      wait_sent(evict);
      wait_cycles(20);
      if (evict.done) fail("Evict completed with no RSP_OUT credit");
      txn = env.agents[3].inject_request(REQ_READ_SHARED, addr, 0);
      wait_cycles(40);
      env.agents[3].rspo_busy_pct = 0;
      wait_error_comp(txn, "second request behind an Evict");
      wait_done(evict);
      foreach (blockers[k]) wait_done(blockers[k]);
      wait_cycles(20);
      expect_log("second request behind an Evict", ERR_SECOND_REQ, 3, ADDR_EXACT, addr, 1);
      expect_state(3, line, CS_I, "line after the Evict and the refused request");
      clear_log("second request behind an Evict");
      run(2, REQ_READ_UNIQUE, line, txn);
      expect_grant(txn, CS_E, 1, "line after the refused request");
      finish_traffic();
      expect_irq(0, "at the end");
    endtask

    // error log fields
    localparam int unsigned ErrValidBit = 0;
    localparam int unsigned ErrMultiBit = 1;

    bit irq_enabled;

    function err_kind_e status_kind(apb_data_t status);
      return err_kind_e'(status[7:4]);
    endfunction

    function int status_src(apb_data_t status);
      return int'(status[12:8]);
    endfunction

    task read_err_addr(output addr_t addr);
      apb_data_t low;
      apb_data_t high;
      apb_read(RegErrAddrLo, low);
      apb_read(RegErrAddrHi, high);
      addr = {high[11:0], low};
      if (high[31:12] != '0) fail($sformatf("ERR_ADDR_HI unused bits set: %h", high));
    endtask

    function bit addr_matches(addr_rule_e rule, addr_t seen, addr_t addr);
      case (rule)
        ADDR_EXACT: return seen == addr;
        ADDR_LINE_OR_BYTE: return seen == addr || seen == {addr_line(addr), LineOffW'(0)};
        default: return 1;
      endcase
    endfunction

    task expect_irq(bit pending, string what);
      apb_expect(RegIrqStatus, apb_data_t'(pending), '1, what);
      wait_cycles(2);
      if (irq !== (pending && irq_enabled))
        fail($sformatf("%s: irq_o %b with IRQ_STATUS %0d and IRQ_ENABLE %0d", what, irq, pending,
                       irq_enabled));
    endtask

    task set_irq_enable(bit enable);
      apb_write(RegIrqEnable, apb_data_t'(enable));
      irq_enabled = enable;
    endtask

    // the log holds one error of this kind (alt_kind too), the count is as given, and the
    // interrupt is pending
    task expect_log(string what, err_kind_e kind, int src, addr_rule_e rule, addr_t addr,
                    int unsigned count, err_kind_e alt_kind = ERR_NONE, int multi = -1);
      apb_data_t status;
      apb_data_t counted;
      addr_t logged;
      apb_read(RegErrStatus, status);
      if (!status[ErrValidBit]) fail($sformatf("%s: ERR_STATUS %h not valid", what, status));
      else begin
        if (status_kind(status) != kind && (alt_kind == ERR_NONE || status_kind(status) != alt_kind))
          fail($sformatf("%s: logged kind %0d, expected %s", what, status_kind(status),
                         kind.name()));
        if (src >= 0 && status_src(status) != src)
          fail($sformatf("%s: logged source %0d, expected %0d", what, status_src(status), src));
        if (status[ErrMultiBit] != ((multi < 0) ? (count > 1) : (multi > 0)))
          fail($sformatf("%s: more-than-one bit %0d after %0d errors", what, status[ErrMultiBit],
                         count));
        if ((status & ~32'h0000_1FF3) != '0)
          fail($sformatf("%s: ERR_STATUS unused bits set: %h", what, status));
      end
      read_err_addr(logged);
      if (!addr_matches(rule, logged, addr))
        fail($sformatf("%s: logged address %h, expected %h", what, logged, addr));
      apb_read(RegErrCount, counted);
      if (counted != count)
        fail($sformatf("%s: ERR_COUNT %0d, expected %0d", what, counted, count));
      expect_irq(1, what);
    endtask

    // RW1C clears, after which nothing is logged or pending
    task clear_log(string what);
      apb_write(RegErrStatus, 32'h1);
      apb_write(RegErrCount, 32'h0);
      apb_write(RegIrqStatus, 32'h1);
      apb_expect(RegErrStatus, 32'h0, 32'h3, {what, ", ERR_STATUS after clearing"});
      apb_expect(RegErrCount, 32'h0, '1, {what, ", ERR_COUNT after clearing"});
      expect_irq(0, {what, ", after clearing"});
      err_claimed = err_log.size();
      mark_errors();
    endtask

    // every error kind one at a time through APB and irq_o, except ERR_SECOND_REQ and
    // ERR_DISCONNECTED, which have tests of their own
    task test_err_log_kinds();
      nhn_tb_txn txn;
      nhn_tb_txn held;
      nhn_tb_txn next;
      line_t line;
      addr_t addr;
      addr_t first_addr;
      trk_t trk;

      // flit without credit during the SF walk, with the interrupt disabled
      irq_enabled = 0;
      inject_in_walk(1, "REQ");
      wait_cycles(50);
      expect_log("REQ without credit", ERR_NO_CREDIT, 1, ADDR_ANY, '0, 1);
      set_irq_enable(1);
      expect_irq(1, "interrupt enabled with an error pending");
      clear_log("REQ without credit");
      wait_init();

      // undefined opcode
      line = line_at(60, 2);
      addr = {line, LineOffW'(0)};
      txn = env.agents[1].inject_request(5'd12, addr, 0);
      wait_error_comp(txn, "undefined opcode");
      wait_cycles(20);
      expect_log("undefined opcode", ERR_BAD_OPCODE, 1, ADDR_LINE_OR_BYTE, addr, 1);
      clear_log("undefined opcode");

      // misaligned atomic
      addr = {line_at(61, 2), LineOffW'(13)};
      txn = env.agents[2].inject_request(REQ_ATOMIC_SWAP, addr, 0);
      wait_error_comp(txn, "misaligned atomic");
      wait_cycles(20);
      expect_log("misaligned atomic", ERR_MISALIGNED, 2, ADDR_EXACT, addr, 1);
      clear_log("misaligned atomic");

      // data naming an idle tracker
      env.agents[1].inject_dati(cancel_flit(idle_tracker()), 0);
      wait_raw_sent(1);
      wait_cycles(20);
      expect_log("CopyCancel to an idle tracker", ERR_IDLE_TRK, 1, ADDR_EXACT, '0, 1);
      clear_log("CopyCancel to an idle tracker");

      // snoop response from an agent that was not snooped
      line = line_at(63, 2);
      run(0, REQ_READ_UNIQUE, line, txn);
      env.agents[0].hold_snp = 1;
      next = issue(1, REQ_READ_SHARED, line);
      wait_snoop(0, line);
      foreach (env.agents[0].snp_q[k]) if (env.agents[0].snp_q[k].line == line) trk = env.agents[0].snp_q[k].trk;
      env.agents[2].inject_rspi(rspi(RSPI_SNP_RESP, trk), 0);
      wait_raw_sent(2);
      wait_cycles(20);
      expect_log("SnpResp from an agent not snooped", ERR_NOT_SNOOPED, 2, ADDR_EXACT,
                 {line, LineOffW'(0)}, 1);
      env.agents[0].hold_snp = 0;
      wait_done(next);
      clear_log("SnpResp from an agent not snooped");

      // CompAck from an agent that is not the requester
      line = line_at(64, 2);
      env.agents[2].hold_ack = 1;
      run(2, REQ_READ_SHARED, line, held);
      env.agents[3].inject_rspi(rspi(RSPI_COMP_ACK, held.trk), 0);
      wait_raw_sent(3);
      wait_cycles(20);
      expect_log("CompAck from another agent", ERR_BAD_ACK, 3, ADDR_EXACT, {line, LineOffW'(0)}, 1);
      env.agents[2].hold_ack = 0;
      wait_quiet(2000);
      clear_log("CompAck from another agent");

      // memory write and read errors carry the line address
      line = line_at(65, 2);
      dirty_line(line);
      mem_berr_line[line] = 1;
      run(0, REQ_WRITE_BACK_FULL, line, txn);
      wait_memory(100);
      wait_cycles(20);
      expect_log("B error", ERR_MEM_WRITE, 0, ADDR_EXACT, {line, LineOffW'(0)}, 1);
      clear_log("B error");
      line = line_at(66, 2);
      mem_rerr_line[line] = 1;
      run(1, REQ_READ_SHARED, line, txn);
      if (!txn.err) fail("CompData after an R error does not carry err");
      wait_cycles(20);
      expect_log("R error", ERR_MEM_READ, 1, ADDR_EXACT, {line, LineOffW'(0)}, 1);
      clear_log("R error");

      // the first error stays logged, later ones are counted, and clearing valid re-arms it
      first_addr = {line_at(67, 2), LineOffW'(0)};
      txn = env.agents[1].inject_request(5'd13, first_addr, 0);
      wait_error_comp(txn, "first of two errors");
      addr = {line_at(68, 2), LineOffW'(5)};
      txn = env.agents[2].inject_request(REQ_ATOMIC_ADD, addr, 0);
      wait_error_comp(txn, "second of two errors");
      wait_cycles(20);
      expect_log("two errors", ERR_BAD_OPCODE, 1, ADDR_LINE_OR_BYTE, first_addr, 2);
      apb_write(RegErrStatus, 32'h1);
      apb_expect(RegErrStatus, 32'h0, 32'h3, "ERR_STATUS after clearing valid");
      apb_expect(RegErrCount, 32'd2, '1, "ERR_COUNT after clearing valid");
      env.agents[3].inject_dati(cancel_flit(idle_tracker()), 0);
      wait_raw_sent(3);
      wait_cycles(20);
      expect_log("error after re-arming", ERR_IDLE_TRK, 3, ADDR_EXACT, '0, 3, ERR_NONE, 0);

      // the clearing bits need their byte lane
      apb_write(RegErrStatus, 32'hFFFF_FFFF, 4'b1110);
      apb_write(RegIrqStatus, 32'hFFFF_FFFF, 4'b1110);
      apb_write(RegErrCount, 32'hFFFF_FFFF, 4'b0000);
      expect_log("RW1C writes without byte 0", ERR_IDLE_TRK, 3, ADDR_EXACT, '0, 3, ERR_NONE, 0);

      // the interrupt is a level: masked, unmasked, and cleared only by IRQ_STATUS
      set_irq_enable(0);
      expect_irq(1, "interrupt masked");
      apb_write(RegErrStatus, 32'h1);
      apb_write(RegErrCount, 32'h0);
      expect_irq(1, "interrupt after clearing the log only");
      set_irq_enable(1);
      expect_irq(1, "interrupt unmasked");
      apb_write(RegIrqStatus, 32'hFFFF_FFFE);
      expect_irq(1, "IRQ_STATUS written with bit 0 clear");
      clear_log("interrupt level");

      finish_traffic();
      expect_irq(0, "at the end");
      err_claimed = err_log.size();
    endtask

    // errors from several agents and units in one cycle: the first is logged, every one counted
    task test_err_log_same_cycle();
      nhn_tb_txn txn;
      addr_t addr = {line_at(70, 2), LineOffW'(0)};
      longint unsigned cycle;
      int unsigned total;
      wait_init();
      set_irq_enable(1);
      wait_cycles(50);

      // three units: a bad opcode, CompAcks to an idle tracker from every other agent, and data
      // to an idle tracker
      txn = env.agents[0].inject_request(5'd14, addr, 0);
      for (int a = 1; a < NumAgents; a++)
        env.agents[a].inject_rspi(rspi(RSPI_COMP_ACK, idle_tracker()), 0);
      env.agents[1].inject_dati(cancel_flit(idle_tracker()), 0);
      total = NumAgents + 1;
      foreach (env.agents[a]) wait_raw_sent(a);
      wait_error_comp(txn, "bad opcode among same-cycle errors");
      cycle = env.agents[1].rspi_log[$].cycle;
      for (int a = 2; a < NumAgents; a++) begin
        if (env.agents[a].rspi_log[$].cycle != cycle)
          fail("case not reached: the CompAcks did not leave in one cycle");
      end
      wait_cycles(20);
      expect_log("same-cycle errors", ERR_BAD_OPCODE, 0, ADDR_EXACT, addr, total);
      clear_log("same-cycle errors");

      // one unit, every agent in one cycle, twice in a row
      for (int round = 0; round < 2; round++)
        foreach (env.agents[a]) env.agents[a].inject_rspi(rspi(RSPI_COMP_ACK, idle_tracker()), 0);
      foreach (env.agents[a]) wait_raw_sent(a);
      wait_cycles(20);
      expect_log("CompAcks from every agent", ERR_IDLE_TRK, -1, ADDR_ANY, '0, 2 * NumAgents,
                 ERR_BAD_ACK);
      clear_log("CompAcks from every agent");

      // traffic still runs and logs nothing
      setup_pools();
      traffic_knobs(5, 5, 90, 5);
      traffic_random = 1;
      wait_cycles(1500);
      finish_traffic();
      apb_expect(RegErrStatus, 32'h0, '1, "traffic after same-cycle errors");
      apb_expect(RegErrCount, 32'h0, '1, "traffic after same-cycle errors");
      expect_irq(0, "traffic after same-cycle errors");
      expect_no_report("traffic after same-cycle errors");
    endtask

    // connect and disconnect
    localparam int unsigned HomeWalkDoneBit = 0;
    localparam int unsigned HomeSweepBit = 1;

    apb_data_t connect_ctrl = '1;

    // cycles a disconnect may take: four per SF set, and the traffic around it
    function int unsigned disconnect_limit();
      return 4 * SfSets + 20000;
    endfunction

    // stop new requests, write back dirty lines and give up clean ones by Evict or silently
    task quiesce(int a, bit silent);
      nhn_tb_agent agent = env.agents[a];
      int unsigned waited = 0;
      agent.paused = 1;
      while (agent.commit_q.size() > 0) @(posedge vif.clk);
      foreach (agent.cache[line]) begin
        if (agent.busy.exists(line)) continue;
        if (is_dirty_state(agent.cache[line].st)) void'(agent.request(REQ_WRITE_BACK_FULL, line));
        else if (!silent) void'(agent.request(REQ_EVICT, line));
      end
      while (!agent.idle() || agent.cache.size() > 0) begin
        if (silent) begin
          line_t clean[$];
          foreach (agent.cache[line]) if (!agent.busy.exists(line)) clean.push_back(line);
          foreach (clean[k]) begin
            if (agent.cache[clean[k]].st inside {CS_E, CS_S}) void'(agent.drop(clean[k]));
            else void'(agent.request(REQ_WRITE_BACK_FULL, clean[k]));
          end
        end else begin
          foreach (agent.cache[line]) begin
            if (!agent.busy.exists(line) && agent.commit_q.size() == 0)
              void'(agent.request(is_dirty_state(agent.cache[line].st) ? REQ_WRITE_BACK_FULL :
                                  REQ_EVICT, line));
          end
        end
        if (waited++ > 20000) begin
          fail($sformatf("agent %0d did not quiesce", a));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    task write_connect(agent_mask_t mask, bit connect);
      apb_data_t value = agents_value() & (connect ? (connect_ctrl | apb_data_t'(mask)) :
          (connect_ctrl & ~apb_data_t'(mask)));
      if (connect) foreach (env.agents[a]) if (mask[a]) env.agents[a].connect();
      apb_write(RegConnectCtrl, value);
      connect_ctrl = value;
    endtask

    // poll until every agent of the mask reads disconnected, then clear the agents' counters
    task wait_disconnected(agent_mask_t mask, output int unsigned waited);
      apb_data_t status;
      apb_data_t busy;
      longint unsigned start = now;
      waited = 0;
      // BUSY is read first, so a disconnect that ends between the reads is not taken as a fault
      forever begin
        apb_read(RegConnectBusy, busy);
        apb_read(RegConnectStatus, status);
        if ((status & apb_data_t'(mask)) == '0) break;
        if ((busy & apb_data_t'(mask)) != (status & apb_data_t'(mask)))
          fail($sformatf("disconnect in progress: CONNECT_STATUS %h CONNECT_BUSY %h for agents %h",
                         status, busy, mask));
        if (waited > disconnect_limit()) begin
          fail($sformatf("agents %h still connected %0d cycles after the disconnect", mask,
                         waited));
          finish_report();
        end
        wait_cycles(10);
        waited = int'(now - start);
      end
      apb_read(RegConnectBusy, busy);
      if ((busy & apb_data_t'(mask)) != '0)
        fail($sformatf("CONNECT_BUSY %h with agents %h disconnected", busy, mask));
      foreach (env.agents[a]) if (mask[a]) env.agents[a].disconnect();
      apb_expect(RegConnectCtrl, connect_ctrl, '1, "CONNECT_CTRL after a disconnect");
    endtask

    function bit credits_full(agent_mask_t mask);
      foreach (env.agents[a]) begin
        if (!mask[a]) continue;
        if (env.agents[a].req_credits != ReqCredits || env.agents[a].rspi_credits != RspInCredits ||
            env.agents[a].dati_credits != DatInCredits)
          return 0;
      end
      return 1;
    endfunction

    // the connect is seen in the next cycle, and every credit is offered exactly once
    task connect_agents(agent_mask_t mask);
      write_connect(mask, 1);
      apb_expect(RegConnectStatus, connect_ctrl, '1, "CONNECT_STATUS after a connect");
      apb_expect(RegConnectBusy, 32'h0, apb_data_t'(mask), "CONNECT_BUSY after a connect");
      wait_cycles(40);
      // a snoop to a pair-vector partner may hold an RSP_IN credit for a few cycles, so the
      // count is taken once every masked agent is full or 200 cycles have passed; an
      // over-offered credit fails in the agent model when it arrives
      for (int waited = 0; waited < 200 && !credits_full(mask); waited++) wait_cycles(1);
      foreach (env.agents[a]) begin
        nhn_tb_agent agent = env.agents[a];
        if (!mask[a]) continue;
        if (agent.disconnected) fail($sformatf("agent %0d got no credit after its connect", a));
        if (agent.req_credits != ReqCredits || agent.rspi_credits != RspInCredits ||
            agent.dati_credits != DatInCredits) begin
          fail($sformatf("agent %0d after a connect holds REQ %0d RSP_IN %0d DAT_IN %0d credits", a,
                         agent.req_credits, agent.rspi_credits, agent.dati_credits));
        end
        agent.paused = 0;
      end
    endtask

    // a request from each agent of the mask completes, using every REQ credit
    task exercise(agent_mask_t mask, int unsigned set);
      nhn_tb_txn txns[$];
      foreach (env.agents[a]) begin
        if (!mask[a]) continue;
        for (int k = 0; k < int'(ReqCredits) + 1; k++)
          txns.push_back(issue(a, REQ_READ_SHARED, line_at(set + k, 30 + a)));
      end
      foreach (txns[k]) wait_done(txns[k]);
    endtask

    // a ReadUnique from the prober snoops exactly the expected agents
    task expect_snooped_by(int prober, line_t line, agent_mask_t targets, string what);
      nhn_tb_txn txn;
      mark_snoops(line);
      run(prober, REQ_READ_UNIQUE, line, txn);
      wait_cycles(20);
      expect_snoops(line, targets, what);
    endtask

    // flits from a disconnected agent are dropped and logged, and draw no answer
    task disconnected_flits(int a, line_t line);
      addr_t addr = {line, LineOffW'(0)};
      void'(env.agents[a].inject_request(REQ_READ_SHARED, addr, 1));
      wait_raw_sent(a);
      wait_cycles(20);
      expect_log("REQ from a disconnected agent", ERR_DISCONNECTED, a, ADDR_EXACT, addr, 1);
      env.agents[a].inject_rspi(rspi(RSPI_COMP_ACK, '0), 1);
      wait_raw_sent(a);
      env.agents[a].inject_dati(cancel_flit('0), 1);
      wait_raw_sent(a);
      wait_cycles(20);
      expect_log("flits from a disconnected agent", ERR_DISCONNECTED, a, ADDR_EXACT, addr, 3);
      wait_cycles(100);
      if (env.agents[a].rspo_q.size() != 0 || env.agents[a].dato_q.size() != 0)
        fail("disconnected agent received an answer");
      clear_log("flits from a disconnected agent");
    endtask

    // the specification's sequence for one agent, the sweep, and a reconnect
    task test_connect_sequence();
      nhn_tb_txn txn;
      line_t kept[$];
      line_t shared_line = line_at(90, 1);
      line_t dirty = line_at(91, 1);
      int leaving = 1;
      int partner = 0;
      int prober = 2;
      int third = 3;
      apb_data_t home;
      int unsigned waited;
      wait_init();
      set_irq_enable(1);
      apb_expect(RegHomeStatus, 32'h1, '1, "HOME_STATUS after the SF walk");

      // lines left listed: exclusive ones, one shared with the partner (a pair vector in the
      // large build), and a dirty one that is written back
      for (int k = 0; k < 4; k++) begin
        run(leaving, REQ_READ_SHARED, line_at(92 + k, 1), txn);
        kept.push_back(line_at(92 + k, 1));
      end
      run(partner, REQ_READ_SHARED, shared_line, txn);
      run(leaving, REQ_READ_SHARED, shared_line, txn);
      run(third, REQ_READ_SHARED, shared_line, txn);
      run(leaving, REQ_READ_UNIQUE, dirty, txn);
      void'(env.agents[leaving].store(dirty));
      quiesce(leaving, 1);

      // disconnect: busy from the write, a sweep in progress, then disconnected
      write_connect(mask(leaving), 0);
      apb_expect(RegConnectBusy, apb_data_t'(mask(leaving)), '1, "CONNECT_BUSY after the write");
      apb_expect(RegConnectStatus, '1, apb_data_t'(mask(leaving)), "CONNECT_STATUS after the write");
      apb_read(RegHomeStatus, home);
      if (!home[HomeSweepBit]) begin
        wait_cycles(50);
        apb_read(RegHomeStatus, home);
        if (!home[HomeSweepBit]) fail("HOME_STATUS shows no sweep after a disconnect");
      end
      wait_disconnected(mask(leaving), waited);
      $display("RESULT disconnect of one idle agent took %0d cycles", waited);
      apb_expect(RegHomeStatus, 32'h1, '1, "HOME_STATUS after the disconnect");
      expect_irq(0, "after a clean disconnect");

      // the sweep removed the agent: its lines miss or snoop only the others
      foreach (kept[k]) expect_snooped_by(prober, kept[k], '0, "line of a disconnected agent");
      expect_snooped_by(prober, shared_line, mask(partner, third),
                        "shared line of a disconnected agent");
      expect_snooped_by(third, dirty, '0, "written-back line of a disconnected agent");

      disconnected_flits(leaving, line_at(96, 1));

      // reconnect: each credit once, then traffic
      connect_agents(mask(leaving));
      exercise(mask(leaving), 97);
      setup_pools();
      traffic_knobs(5, 5, 90, 5);
      traffic_random = 1;
      wait_cycles(2000);
      finish_traffic();
      apb_expect(RegErrCount, 32'h0, '1, "traffic after a reconnect");
      expect_no_report("traffic after a reconnect");
      err_claimed = err_log.size();
    endtask

    // the mission case: an agent disconnects with a retried write-back and a snoop outstanding
    task test_connect_mission();
      nhn_tb_txn txn;
      nhn_tb_txn pins[$];
      nhn_tb_txn extra;
      nhn_tb_txn retried;
      nhn_tb_txn snooper;
      nhn_tb_txn refused;
      int unsigned pin_count = NumTrackers - EvictReserve - 1;
      int leaving = 1;
      int holder = 0;
      int pinner = 2;
      int other = 3;
      line_t dirty = line_at(120, 5);
      line_t clean = line_at(121, 5);
      line_data_t written;
      apb_data_t status;
      apb_data_t home;
      int unsigned waited;
      wait_init();
      set_irq_enable(1);

      // the leaving agent holds a dirty and a clean line
      run(leaving, REQ_READ_UNIQUE, dirty, txn);
      void'(env.agents[leaving].store(dirty));
      written = env.model.value(dirty);
      run(leaving, REQ_READ_SHARED, clean, txn);

      // a snoop to the leaving agent that it sits on
      env.agents[leaving].hold_snp = 1;
      snooper = issue(other, REQ_READ_SHARED, clean);
      wait_snoop(leaving, clean);
      if (!env.agents[leaving].drop(clean)) fail("setup: the clean line could not be dropped");

      // every tracker outside the eviction reserve held, so the write-back is retried
      for (int k = 0; k < int'(pin_count); k++)
        void'(issue(holder, REQ_READ_SHARED, line_at(1200 + k, 5)));
      wait_quiet_except(mask(leaving, other), 20000);
      env.agents[holder].hold_snp = 1;
      for (int k = 0; k < int'(pin_count); k++)
        pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(1200 + k, 5)));
      foreach (pins[k]) wait_sent(pins[k]);
      wait_cycles(100);
      env.agents[leaving].paused = 1;
      retried = issue(leaving, REQ_WRITE_BACK_FULL, dirty);
      wait_cycles(200);
      if (!retried.retried) fail("case not reached: the write-back was not retried");
      if (retried.done) fail("write-back completed with every tracker held");

      // disconnect with the retry owed and the snoop unanswered
      write_connect(mask(leaving), 0);
      refused = env.agents[leaving].inject_request(REQ_READ_SHARED, {line_at(122, 5), LineOffW'(0)}, 0);
      wait_error_comp(refused, "request without a grant from a disconnecting agent");
      wait_cycles(20);
      expect_log("request from a disconnecting agent", ERR_DISCONNECTED, leaving, ADDR_EXACT,
                 {line_at(122, 5), LineOffW'(0)}, 1);
      clear_log("request from a disconnecting agent");
      // no sweep starts while the retry and the snoop are owed
      for (int k = 0; k < 100; k++) begin
        apb_read(RegHomeStatus, home);
        if (home[HomeSweepBit]) fail("SF sweep started with a retried write-back and a snoop owed");
        apb_read(RegConnectStatus, status);
        if (!status[leaving]) fail("agent disconnected with a retried write-back and a snoop owed");
        wait_cycles(10);
      end
      apb_expect(RegConnectBusy, apb_data_t'(mask(leaving)), '1, "CONNECT_BUSY while work is owed");

      // the grant is still issued and honoured, and the snoop answered
      env.agents[holder].hold_snp = 0;
      wait_done(retried, 20000);
      if (!retried.granted) fail("write-back completed without its grant");
      wait_cycles(200);
      apb_read(RegConnectStatus, status);
      if (!status[leaving]) fail("agent disconnected while its snoop was unanswered");
      env.agents[leaving].hold_snp = 0;
      wait_done(snooper);
      foreach (pins[k]) wait_done(pins[k]);
      env.agents[leaving].paused = 1;
      quiesce(leaving, 1);
      wait_disconnected(mask(leaving), waited);
      $display("RESULT disconnect with work owed took %0d cycles after the release", waited);

      // the written line reached memory, and the agent is snooped no more
      mark_snoops(dirty);
      run(other, REQ_READ_SHARED, dirty, txn);
      if (txn.data != written) fail("line written back during a disconnect lost its data");
      expect_snooped_by(pinner, clean, mask(other), "line snooped during the disconnect");
      expect_snooped_by(holder, dirty, mask(other), "line written back during the disconnect");

      connect_agents(mask(leaving));
      exercise(mask(leaving), 123);
      finish_traffic();
      expect_irq(0, "after the mission case");
      err_claimed = err_log.size();
    endtask

    // like wait_quiet, for every agent outside the mask
    task wait_quiet_except(agent_mask_t skip, int unsigned limit);
      int unsigned waited = 0;
      forever begin
        bit quiet = 1;
        foreach (env.agents[a]) if (!skip[a] && !env.agents[a].idle()) quiet = 0;
        if (quiet) break;
        if (waited++ > limit) begin
          fail($sformatf("transactions still outstanding after %0d cycles", limit));
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    function agent_mask_t leaving_group();
      if (NumAgents > 4) return mask(2, 3, 5, 12);
      return mask(1, 2);
    endfunction

    // several agents leave in one write and come back in one, while the others run traffic
    task test_connect_many();
      agent_mask_t group = leaving_group();
      int unsigned waited;
      setup_pools();
      traffic_knobs(5, 5, 90, 5);
      wait_init();
      set_irq_enable(1);
      traffic_random = 1;
      wait_cycles(1500);

      foreach (env.agents[a]) if (group[a]) quiesce(a, a % 2 == 0);
      write_connect(group, 0);
      wait_disconnected(group, waited);
      $display("RESULT disconnect of %0d agents under traffic took %0d cycles",
               $countones(group), waited);
      wait_cycles(2000);

      connect_agents(group);
      wait_cycles(2000);

      // and a second round, with the agents leaving one write apart, so that each joins the
      // sweep at a different set
      foreach (env.agents[a]) if (group[a]) quiesce(a, 0);
      foreach (env.agents[a]) if (group[a]) write_connect(mask(a), 0);
      wait_disconnected(group, waited);
      $display("RESULT staggered disconnect of %0d agents under traffic took %0d cycles",
               $countones(group), waited);
      wait_cycles(500);
      connect_agents(group);
      wait_cycles(2000);
      finish_traffic();
      apb_expect(RegErrCount, 32'h0, '1, "connects under traffic");
      expect_irq(0, "connects under traffic");
      expect_no_report("connects under traffic");
    endtask

    // reset in mid-sweep, and CONNECT_CTRL written in the first cycle after each reset
    task test_connect_reset();
      apb_data_t home;
      apb_data_t value;
      bit slverr;
      int leaving = 1;
      int late = 2;
      int unsigned waited = 0;
      setup_pools();
      traffic_knobs(5, 5, 90, 5);
      wait_init();
      traffic_random = 1;
      wait_cycles(1000);
      quiesce(leaving, 1);
      write_connect(mask(leaving), 0);
      do begin
        apb_read(RegHomeStatus, home);
        waited++;
      end while (!home[HomeSweepBit] && waited < 2000);
      if (!home[HomeSweepBit]) fail("case not reached: no sweep seen after the disconnect");
      wait_cycles(SfSets / 4);
      apb_read(RegConnectStatus, value);
      if (!value[leaving]) fail("case not reached: the disconnect ended before the reset");

      // reset in mid-sweep, released with every agent requested connected
      traffic_random = 0;
      reset_with_access(8, 1'b1, RegConnectCtrl, '1, value, slverr);
      if (slverr) fail("CONNECT_CTRL write in the first cycle after reset got PSLVERR");
      connect_ctrl = agents_value();
      apb_expect(RegConnectStatus, agents_value(), '1, "CONNECT_STATUS after a reset in mid-sweep");
      apb_expect(RegConnectBusy, 32'h0, '1, "CONNECT_BUSY after a reset in mid-sweep");
      apb_expect(RegHomeStatus, 32'h0, 32'h2, "HOME_STATUS after a reset in mid-sweep");
      wait_init();
      expect_full_credits("after a reset in mid-sweep");
      exercise(mask(leaving), 130);
      traffic_random = 1;
      wait_cycles(1500);
      traffic_random = 0;

      // a disconnect written in the first cycle after reset, during the SF walk
      reset_with_access(8, 1'b1, RegConnectCtrl, ~apb_data_t'(mask(late)), value, slverr);
      if (slverr) fail("CONNECT_CTRL write in the first cycle after reset got PSLVERR");
      connect_ctrl = agents_value() & ~apb_data_t'(mask(late));
      env.agents[late].paused = 1;
      wait_disconnected(mask(late), waited);
      foreach (env.agents[a]) begin
        if (a == late) continue;
        while (env.agents[a].req_credit_total == 0) @(posedge vif.clk);
      end
      connect_agents(mask(late));
      exercise(mask(late), 140);
      traffic_random = 1;
      wait_cycles(1500);
      finish_traffic();
      expect_no_report("connects around resets");
    endtask

    // three sets with three times as many lines as they have ways, as the only random lines
    function void churn_pools(int unsigned first_set, output line_t lines[$]);
      lines.delete();
      for (int s = 0; s < 3; s++)
        for (int k = 0; k < 3 * SfWays; k++) lines.push_back(line_at(first_set + 7 * s, 60 + k));
      hot_lines = lines;
      hot_set_lines = lines;
      pool_lines = lines;
    endfunction

    function int unsigned snoops_since(int a, snp_op_e op, longint unsigned since);
      int unsigned count = 0;
      foreach (env.agents[a].snp_log[k])
        if (env.agents[a].snp_log[k].cycle >= since && env.agents[a].snp_log[k].flit.opcode == op)
          count++;
      return count;
    endfunction

    // Agent 0 leaves while the other agents keep missing in three sets, so eviction trackers
    // are taken and freed throughout its disconnect. With as_holder set, agent 0 first reads a
    // way of every set and drops the lines silently, so it is still listed and the
    // back-invalidations snoop it during its drain, which it answers late with a miss.
    task test_connect_evict_churn(bit as_holder);
      line_t lines[$];
      longint unsigned start;
      int unsigned evictions = 0;
      int unsigned own_snoops;
      int unsigned waited;
      nhn_tb_txn txn;
      wait_init();
      set_irq_enable(1);
      traffic_knobs(5, 5, 90, 5);
      churn_pools(SfSets - 40, lines);
      exercise(mask(0), 150);
      if (as_holder) begin
        foreach (lines[k]) begin
          if (k % (3 * SfWays) >= SfWays) continue;
          run(0, REQ_READ_SHARED, lines[k], txn);
          run(1, REQ_READ_SHARED, lines[k], txn);
        end
      end
      quiesce(0, as_holder);
      if (as_holder) env.agents[0].snp_delay = 40;

      traffic_random = 1;
      if (!as_holder) wait_cycles(1000);
      start = now;
      write_connect(mask(0), 0);
      if (as_holder) begin
        wait_cycles(500);
        $display("RESULT leaving agent back-invalidated %0d times in the first 500 cycles of its disconnect",
                 snoops_since(0, SNP_CLEAN_INVALID, start));
      end
      wait_disconnected(mask(0), waited);
      for (int a = 1; a < NumAgents; a++) evictions += snoops_since(a, SNP_CLEAN_INVALID, start);
      own_snoops = snoops_since(0, SNP_CLEAN_INVALID, start);
      $display("RESULT disconnect under evictions took %0d cycles, %0d back-invalidations of other agents, %0d of agent 0",
               waited, evictions, own_snoops);
      if (evictions < 20) fail("case not reached: too few back-invalidations during the disconnect");
      if (as_holder && own_snoops == 0)
        fail("case not reached: no back-invalidation snooped the leaving agent");
      env.agents[0].snp_delay = 0;

      wait_cycles(1000);
      connect_agents(mask(0));
      exercise(mask(0), 160);
      finish_traffic();
      apb_expect(RegErrCount, 32'h0, '1, "disconnect under evictions");
      expect_irq(0, "disconnect under evictions");
      expect_no_report("disconnect under evictions");
    endtask

    // A connected agent 0 sends a legal request to a line while an eviction tracker is
    // back-invalidating it, or in the cycles around the one in which the miss takes that tracker.
    // The request waits behind the eviction and is not a second request of agent 0, whatever
    // source the eviction tracker shows.
    task request_behind_eviction(req_op_e op, int gap, int unsigned set);
      nhn_tb_txn txn;
      nhn_tb_txn pins[$];
      nhn_tb_txn miss;
      nhn_tb_txn probe;
      int holder = 1;
      int pinner = 2;
      int requester = 3;
      line_t victim = line_at(set, SfWays);
      longint unsigned start;
      string what = $sformatf("opcode %0d of agent 0 %0d cycles after a miss that evicts its line",
                              op, gap);

      // every way but the victim's pinned by a held snoop response
      for (int way = 0; way < SfWays; way++) run(holder, REQ_READ_SHARED, line_at(set, 1 + way), txn);
      env.agents[holder].hold_snp_resp = 1;
      for (int way = 0; way < SfWays - 1; way++)
        pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(set, 1 + way)));
      foreach (pins[k]) wait_sent(pins[k]);
      wait_cycles(100);

      // the miss evicts the victim, whose holder sits on the SnpCleanInvalid
      mark_snoops(victim);
      start = now + 8;
      miss = issue_at(requester, REQ_READ_SHARED, line_at(set, 1 + SfWays), start);
      probe = issue_at(0, op, victim, start + longint'(gap));
      wait_sent(miss);
      wait_sent(probe);
      wait_cycles(100);
      if (gap > 0 && !snooped_with(holder, victim, SNP_CLEAN_INVALID, 0))
        fail($sformatf("case not reached: %s: the victim was not back-invalidated", what));
      if (gap >= 8 && probe.done) fail($sformatf("%s: completed while the eviction waited", what));

      env.agents[holder].hold_snp_resp = 0;
      wait_done(probe);
      wait_done(miss);
      foreach (pins[k]) wait_done(pins[k]);
      if (probe.err) fail($sformatf("%s: answered with an error", what));
      if (gap > 0 && op inside {REQ_READ_SHARED, REQ_READ_UNIQUE}) expect_grant(probe, CS_E, 1, what);
      wait_cycles(20);
      apb_expect(RegErrCount, 32'h0, '1, what);
      wait_quiet(20000);
    endtask

    task test_evict_request_no_error();
      req_op_e ops[3] = '{REQ_READ_UNIQUE, REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
      int gaps[10] = '{-2, -1, 0, 1, 2, 3, 4, 6, 8, 20};
      wait_init();
      set_irq_enable(1);
      foreach (gaps[k]) request_behind_eviction(REQ_READ_SHARED, gaps[k], 620 + k);
      foreach (ops[k]) request_behind_eviction(ops[k], 20, 640 + k);
      finish_traffic();
      expect_irq(0, "requests behind evictions");
      expect_no_report("requests behind evictions");
    endtask
