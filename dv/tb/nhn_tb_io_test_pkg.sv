package nhn_tb_io_test_pkg;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;
  import nhn_tb_test_pkg::*;
  import nhn_tb_dma_pkg::*;

  class nhn_tb_io_tests extends nhn_tb_tests;

    nhn_tb_dma dma;

    function new(virtual nhn_tb_ctrl_if vif, nhn_tb_env env, string test_name);
      super.new(vif, env, test_name);
      dma = io_master;
    endfunction

    virtual function int unsigned test_cycle_limit(string name);
      if (name.len() >= 9 && name.substr(0, 8) == "random_io") return 250000;
      if (name == "io_bandwidth" || name == "io_bursts") return 120000;
      if (is_top_test(name)) return top_cycle_limit(name);
      if (is_order_test(name)) return order_cycle_limit(name);
      if (is_io_reserve_test(name)) return io_reserve_cycle_limit(name);
      if (is_late_snoop_test(name)) return 60000;
      return super.test_cycle_limit(name);
    endfunction

    function addr_t line_addr(line_t line, int unsigned offset = 0);
      return {line, LineOffW'(offset)};
    endfunction

    function nhn_tb_io_burst io_send(bit write, io_id_t id, addr_t addr, int beats, int size = 4,
                                     logic [1:0] kind = BurstIncr, logic [3:0] qos = '0);
      nhn_tb_io_burst burst = dma.make(write, id, addr, beats, size, kind, qos);
      dma.send(burst);
      return burst;
    endfunction

    // full 64-byte line bursts of 16-byte beats
    function nhn_tb_io_burst io_lines(bit write, io_id_t id, line_t line, int lines = 1);
      return io_send(write, id, line_addr(line), 4 * lines, 4);
    endfunction

    function nhn_tb_io_burst io_partial(io_id_t id, line_t line, int unsigned offset, int beats);
      nhn_tb_io_burst burst = dma.make(1, id, line_addr(line, offset & ~32'hf), beats, 4);
      foreach (burst.wstrb[n]) begin
        do burst.wstrb[n] = io_strb_t'({$urandom, $urandom}); while (burst.wstrb[n] == '1);
      end
      burst.plan();
      dma.send(burst);
      return burst;
    endfunction

    task io_wait(nhn_tb_io_burst burst, int unsigned limit = 5000);
      int unsigned waited = 0;
      while (!burst.done) begin
        if (burst.aborted) begin
          fail($sformatf("I/O %s ended by a reset", burst.text()));
          return;
        end
        if (waited++ > limit) begin
          fail($sformatf("I/O %s not complete after %0d cycles", burst.text(), limit));
          finish_report();
        end
        @(posedge vif.clk);
      end
      @(posedge vif.clk);
    endtask

    task io_drain(int unsigned limit = 20000);
      int unsigned waited = 0;
      dma.random_on = 0;
      dma.hold_r = 0;
      dma.hold_b = 0;
      dma.hold_w = 0;
      dma.copy_mode = 0;
      while (!dma.idle()) begin
        if (waited++ > limit) begin
          fail($sformatf("I/O bursts still open after %0d cycles (%0d open)", limit, dma.open_count
               ));
          foreach (dma.read_open[i]) begin
            foreach (dma.read_open[i][k]) begin
              $display("  open %s, %0d beats seen", dma.read_open[i][k].text(),
                       dma.read_open[i][k].r_seen);
            end
          end
          foreach (dma.write_open[i]) begin
            foreach (dma.write_open[i][k]) begin
              $display("  open %s, %0d beats sent", dma.write_open[i][k].text(),
                       dma.write_open[i][k].w_sent);
            end
          end
          finish_report();
        end
        @(posedge vif.clk);
      end
    endtask

    // The specification gives the port no line rate under load, and one page-long INCR burst
    // holds its channel's in-order line stream for thousands of cycles. Random traffic
    // therefore runs on until enough bursts have completed instead of stopping at a fixed cycle.
    task io_run_until(int unsigned bursts, int unsigned stall_limit = 40000);
      int unsigned done = dma.bursts_done;
      int unsigned stalled = 0;
      while (dma.bursts_done < bursts) begin
        if (dma.bursts_done != done) begin
          done = dma.bursts_done;
          stalled = 0;
        end else if (stalled++ > stall_limit) begin
          fail($sformatf("no I/O burst completed in %0d cycles (%0d of %0d done, %0d open)",
                         stall_limit, done, bursts, dma.open_count));
          return;
        end
        @(posedge vif.clk);
      end
      $display("RESULT io_bursts %0d completed by cycle %0d", bursts, now);
    endtask

    task io_finish();
      io_drain();
      finish_traffic();
      if (dma.bursts_done == 0) fail("no I/O burst completed");
      $display("RESULT io_bursts done %0d lines read %0d written %0d slverr %0d open max %0d",
               dma.bursts_done, dma.read_lines_done, dma.write_lines_done, dma.slverr_seen,
               dma.open_max);
      $display("RESULT io_writes placed %0d, ahead of a MakeUnique %0d, order not yet seen %0d",
               env.model.io_placed, env.model.io_before_full, env.model.io_undecided);
    endtask

    function void expect_resp(nhn_tb_io_burst burst, logic [1:0] resp, string what);
      if (burst.resp != resp)
        fail($sformatf(
             "%s: %s ended with response %0d, expected %0d", what, burst.text(), burst.resp, resp));
    endfunction

    // the merge of a write burst into a line, worked out here from the burst alone
    function line_data_t merged(line_data_t base, nhn_tb_io_burst burst, line_t line);
      foreach (burst.segments[k]) begin
        if (burst.segments[k].line != line) continue;
        for (int b = 0; b < LineBytes; b++) begin
          if (burst.segments[k].strobe[b]) base[b*8+:8] = burst.segments[k].data[b*8+:8];
        end
      end
      return base;
    endfunction

    function line_data_t read_line(nhn_tb_io_burst burst, line_t line);
      line_data_t data = '0;
      foreach (burst.beat_addr[n]) begin
        if (addr_line(burst.beat_addr[n]) != line) continue;
        for (int k = 0; k < int'(IoBeatBytes); k++) begin
          data[((burst.beat_addr[n]%LineBytes)+k)*8+:8] = burst.rdata[n][k*8+:8];
        end
      end
      return data;
    endfunction

    function int unsigned aw_total(line_t line);
      return mem_aw_total.exists(line) ? mem_aw_total[line] : 0;
    endfunction

    function longint unsigned ar_cycle(line_t line);
      return mem_ar_cycle.exists(line) ? mem_ar_cycle[line] : 0;
    endfunction

    task dirty_at(int a, line_t line);
      nhn_tb_txn txn;
      run(a, REQ_READ_UNIQUE, line, txn);
      if (!env.agents[a].store(line)) fail("setup: store refused");
    endtask

    // every burst kind, written and read back, over lines in every agent state
    task test_io_bursts();
      nhn_tb_txn txn;
      nhn_tb_io_burst burst;
      line_t base = line_at(300, 5);
      addr_t page = {line_at(0, 9), LineOffW'(0)};
      wait_init();
      dirty_at(0, base);
      run(1, REQ_READ_SHARED, base + 1, txn);
      run(2, REQ_READ_SHARED, base + 1, txn);
      run(3, REQ_READ_UNIQUE, base + 2, txn);
      dirty_at(1, base + 3);
      run(2, REQ_READ_SHARED, base + 3, txn);

      // INCR of every size, aligned and unaligned
      for (int size = 0; size <= 4; size++) begin
        for (int unsigned offset = 0; offset < 64; offset += 13) begin
          burst = io_send(1, io_id_t'(size), line_addr(base, offset), 5 + size, size);
          dma.random_strobes(burst);
          io_wait(burst);
          expect_resp(burst, RespOkay, "INCR write");
          io_wait(io_send(0, io_id_t'(size), line_addr(base, offset), 5 + size, size));
        end
      end

      // WRAP of every length and size
      for (int size = 0; size <= 4; size++) begin
        for (int beats = 2; beats <= 16; beats *= 2) begin
          int unsigned nb = 1 << size;
          addr_t start = line_addr(base + 1, 0) + addr_t'(($urandom % 16) * nb);
          burst = io_send(1, 4'(beats), start, beats, size, BurstWrap);
          dma.random_strobes(burst);
          io_wait(burst);
          expect_resp(burst, RespOkay, "WRAP write");
          io_wait(io_send(0, 4'(beats), start, beats, size, BurstWrap));
        end
      end

      // the longest INCR, one ending exactly at a 4 KiB boundary, and one starting at it
      burst = io_send(1, 7, page, 256, 4);
      dma.random_strobes(burst);
      io_wait(burst);
      expect_resp(burst, RespOkay, "256-beat write");
      io_wait(io_send(0, 7, page, 256, 4));
      io_wait(io_send(0, 8, page + 4096 - 48, 3, 4));
      io_wait(io_send(1, 8, page + 4096 - 37, 37, 0));
      io_wait(io_send(0, 9, page + 4096, 4, 4));

      // many bursts on several IDs at once, with R and B backpressure
      dma.random_lines.delete();
      for (int k = 0; k < 4; k++) dma.random_lines.push_back(base + k);
      for (int k = 0; k < 8; k++) dma.random_lines.push_back(line_at(310 + k, 5));
      dma.rready_busy_pct = 30;
      dma.bready_busy_pct = 30;
      dma.valid_gap_pct = 20;
      dma.w_gap_pct = 20;
      dma.random_pct = 30;
      dma.random_on = 1;
      wait_cycles(20000);
      io_finish();
    endtask

    // an I/O partial write to a line owned dirty, owner in M and owner in O with other sharers
    task test_io_mission();
      nhn_tb_txn txn;
      nhn_tb_io_burst burst;
      line_t line;
      line_data_t owner_data;
      line_data_t expected;
      agent_mask_t holders;
      int x = SfPairVector ? 2 : 1;
      int y = SfPairVector ? 4 : 2;
      int unsigned writes_before;
      wait_init();

      // owner in M
      line = line_at(320, 3);
      dirty_at(0, line);
      owner_data = env.agents[0].cache[line].data;
      mark_snoops(line);
      burst = io_partial(0, line, 16, 2);
      io_wait(burst);
      expect_resp(burst, RespOkay, "partial write over M");
      expect_snoops(line, mask(0), "partial write over M");
      if (!snooped_with(0, line, SNP_UNIQUE, 0))
        fail("partial write over M: owner not sent SnpUnique");
      expect_state(0, line, CS_I, "partial write over M");
      expected = merged(owner_data, burst, line);
      wait_memory(100);
      if (mem_read(line) != expected) fail("partial write over M: memory is not the merged line");
      run(1, REQ_READ_SHARED, line, txn);
      if (txn.data != expected) fail("partial write over M: a later read misses the merge");
      io_wait(io_lines(0, 1, line));

      // owner in O with two other sharers (a pair vector in the large build)
      line = line_at(321, 3);
      dirty_at(0, line);
      run(x, REQ_READ_SHARED, line, txn);
      run(y, REQ_READ_SHARED, line, txn);
      expect_state(0, line, CS_O, "setup of O");
      owner_data = env.agents[0].cache[line].data;
      holders = SfPairVector ? mask(0, 1, 2, 3) | mask(4, 5) : mask(0, x, y);
      mark_snoops(line);
      burst = io_partial(2, line, 0, 4);
      io_wait(burst);
      expect_resp(burst, RespOkay, "partial write over O");
      expect_snoops(line, holders, "partial write over O");
      foreach (env.agents[a]) expect_state(a, line, CS_I, "partial write over O");
      expected = merged(owner_data, burst, line);
      wait_memory(100);
      if (mem_read(line) != expected) fail("partial write over O: memory is not the merged line");
      run(3, REQ_READ_UNIQUE, line, txn);
      if (txn.data != expected) fail("partial write over O: a later read misses the merge");

      // a full-line write over M drops the owner's data without a memory read
      line = line_at(322, 3);
      dirty_at(1, line);
      mark_snoops(line);
      burst = io_lines(1, 3, line);
      io_wait(burst);
      expect_resp(burst, RespOkay, "full write over M");
      if (!snooped_with(1, line, SNP_MAKE_INVALID, 0))
        fail("full write over M: owner not sent SnpMakeInvalid");
      if (ar_cycle(line) > mark_cycle) fail("full write over M: memory read");
      expect_state(1, line, CS_I, "full write over M");
      wait_memory(100);
      if (mem_read(line) != merged('0, burst, line)) fail("full write over M: memory not written");

      // a read from a dirty owner snoops it with SnpOnce and leaves it and memory alone
      line = line_at(323, 3);
      dirty_at(0, line);
      wait_memory(50);
      writes_before = aw_total(line);
      mark_snoops(line);
      burst = io_lines(0, 4, line);
      io_wait(burst);
      if (read_line(burst, line) != env.agents[0].cache[line].data)
        fail("read of M: data is not the owner's");
      if (!snooped_with(0, line, SNP_ONCE, 0)) fail("read of M: owner not sent SnpOnce");
      expect_state(0, line, CS_M, "read of M");
      run(x, REQ_READ_SHARED, line, txn);
      run(y, REQ_READ_SHARED, line, txn);
      burst = io_lines(0, 4, line);
      io_wait(burst);
      if (read_line(burst, line) != env.agents[0].cache[line].data)
        fail("read of O: data is not the owner's");
      expect_state(0, line, CS_O, "read of O");
      expect_state(x, line, CS_S, "read of O");
      expect_state(y, line, CS_S, "read of O");
      wait_memory(50);
      if (aw_total(line) != writes_before) fail("read of a dirty line wrote memory");

      // partial writes to a line held clean and to an uncached line merge with memory
      line = line_at(324, 3);
      run(0, REQ_READ_SHARED, line, txn);
      run(1, REQ_READ_SHARED, line, txn);
      expected = mem_read(line);
      burst = io_partial(5, line, 32, 1);
      io_wait(burst);
      expect_state(0, line, CS_I, "partial write over S");
      expect_state(1, line, CS_I, "partial write over S");
      wait_memory(100);
      if (mem_read(line) != merged(expected, burst, line)) fail("partial write over S: memory");
      line = line_at(325, 3);
      expected = mem_read(line);
      burst = io_partial(5, line, 48, 1);
      io_wait(burst);
      wait_memory(100);
      if (mem_read(line) != merged(expected, burst, line)) fail("partial write, uncached: memory");
      io_finish();
    endtask

    // bursts the port does not serve get SLVERR and change nothing
    task unserved_case(nhn_tb_io_burst burst, line_t lines[$], string what);
      int unsigned writes[$];
      int snoops[$];
      longint unsigned since = now;
      foreach (lines[k]) begin
        writes.push_back(aw_total(lines[k]));
        snoops.push_back(0);
        foreach (env.agents[a]) snoops[k] += env.agents[a].snoops_seen(lines[k]);
      end
      if (burst.served) fail($sformatf("%s: the testbench takes %s as legal", what, burst.text()));
      dma.send(burst);
      io_wait(burst);
      expect_resp(burst, RespSlverr, what);
      wait_cycles(200);
      foreach (lines[k]) begin
        int seen = 0;
        foreach (env.agents[a]) seen += env.agents[a].snoops_seen(lines[k]);
        if (seen != snoops[k]) fail($sformatf("%s: line %h snooped", what, lines[k]));
        if (ar_cycle(lines[k]) > since)
          fail($sformatf("%s: memory read of line %h", what, lines[k]));
        if (aw_total(lines[k]) != writes[k])
          fail($sformatf("%s: memory write of line %h", what, lines[k]));
      end
    endtask

    task test_io_unserved();
      nhn_tb_txn txn;
      line_t last = line_at(63, 11);
      line_t lines[$];
      addr_t page_end = {last, LineOffW'(0)} | 44'hfff;
      line_t first;
      wait_init();
      last  = addr_line(page_end);
      first = last + 1;
      lines = '{last, first};
      dirty_at(0, last);
      dirty_at(1, first);
      unserved_case(dma.make(0, 1, {last, 6'h10}, 4, 4, BurstFixed), lines, "FIXED read");
      unserved_case(dma.make(1, 1, {last, 6'h10}, 4, 4, BurstFixed), lines, "FIXED write");
      unserved_case(dma.make(0, 2, {last, 6'h30}, 4, 4), lines, "INCR read across 4 KiB");
      unserved_case(dma.make(1, 2, {last, 6'h30}, 4, 4), lines, "INCR write across 4 KiB");
      unserved_case(dma.make(1, 3, {last, 6'h3f}, 2, 0), lines, "byte INCR write across 4 KiB");
      unserved_case(dma.make(0, 3, {last, 6'h00}, 256, 4), lines, "256-beat read across 4 KiB");
      unserved_case(dma.make(0, 4, {last, 6'h00}, 2, 4, 2'd3), lines, "reserved burst read");
      unserved_case(dma.make(1, 4, {last, 6'h00}, 2, 4, 2'd3), lines, "reserved burst write");
      expect_state(0, last, CS_M, "after unserved bursts");
      expect_state(1, first, CS_M, "after unserved bursts");

      // a served burst on the same ID afterwards
      io_wait(io_lines(0, 1, last));
      io_finish();
    endtask

    // WRAP lengths and alignment, and sizes, that AXI does not allow
    task test_io_unserved_wrap();
      line_t line = line_at(64, 11);
      line_t lines[$] = '{line};
      wait_init();
      dirty_at(0, line);
      unserved_case(dma.make(0, 1, {line, 6'h00}, 3, 4, BurstWrap), lines, "WRAP of 3 beats");
      unserved_case(dma.make(1, 1, {line, 6'h00}, 5, 2, BurstWrap), lines, "WRAP of 5 beats");
      unserved_case(dma.make(0, 2, {line, 6'h04}, 4, 4, BurstWrap), lines, "unaligned WRAP read");
      unserved_case(dma.make(1, 2, {line, 6'h02}, 4, 2, BurstWrap), lines, "unaligned WRAP write");
      unserved_case(dma.make(0, 3, {line, 6'h00}, 2, 5), lines, "32-byte beats read");
      unserved_case(dma.make(1, 3, {line, 6'h00}, 2, 5), lines, "32-byte beats write");
      expect_state(0, line, CS_M, "after unserved WRAP bursts");
      io_finish();
    endtask

    // an access in the first cycle the port can accept one after reset
    task first_access(string what);
      nhn_tb_io_burst read;
      nhn_tb_io_burst write;
      longint unsigned credit_cycle;
      line_t line = line_at(77, 21);
      dma.rready_busy_pct = 0;
      dma.bready_busy_pct = 0;
      dma.valid_gap_pct = 0;
      dma.w_gap_pct = 0;
      read = io_lines(0, 2, line, 2);
      write = io_lines(1, 3, line + 2, 1);
      wait_init();
      credit_cycle = env.agents[0].first_credit_cycle;
      io_wait(read);
      io_wait(write);
      $display("RESULT %s first AR %0d AW %0d W %0d cycles after the first REQ credit", what,
               longint'(dma.first_ar_cycle) - longint'(credit_cycle),
               longint'(dma.first_aw_cycle) - longint'(credit_cycle),
               longint'(dma.first_w_cycle) - longint'(credit_cycle));
      if (dma.first_ar_cycle != credit_cycle || dma.first_aw_cycle != credit_cycle)
        fail($sformatf("%s: AR or AW not taken in the cycle of the first credit pulse", what));
      if (dma.first_w_cycle < credit_cycle)
        fail($sformatf("%s: W taken before the SF walk ended", what));
      expect_resp(read, RespOkay, what);
      expect_resp(write, RespOkay, what);
    endtask

    task test_io_first_access();
      nhn_tb_txn txn;
      first_access("first access");
      run(0, REQ_READ_SHARED, line_at(77, 21) + 2, txn);
      io_finish();
    endtask

    // memory read errors on I/O lines
    task test_io_err_mem_read();
      nhn_tb_io_burst burst;
      line_t line = line_at(90, 4);
      line_data_t old_data;
      int unsigned writes_before;
      wait_init();

      // a two-line read with an error on its first line
      mark_errors();
      mem_rerr_line[line] = 1;
      burst = dma.make(0, 1, line_addr(line), 8, 4);
      burst.err_allowed = 1;
      dma.send(burst);
      io_wait(burst);
      foreach (burst.rresp[n]) begin
        logic [1:0] want = (n < 4) ? RespSlverr : RespOkay;
        if (burst.rresp[n] != want)
          fail($sformatf("read error: beat %0d answered %0d, expected %0d", n, burst.rresp[n], want
               ));
      end
      wait_reports(200);
      expect_report("I/O read error", ERR_MEM_READ, IoSrc, ADDR_LINE_OR_BYTE, line_addr(line));

      // design review R8: a partial write to an uncached line whose read fails is not written
      line = line_at(91, 4);
      old_data = mem_read(line);
      writes_before = aw_total(line);
      mark_errors();
      mem_rerr_line[line] = 1;
      burst = dma.make(1, 2, line_addr(line, 16), 1, 4);
      burst.wstrb[0] = 16'h00f0;
      burst.plan();
      burst.err_allowed = 1;
      burst.segments[0].suppressed = 1;
      dma.send(burst);
      io_wait(burst);
      expect_resp(burst, RespSlverr, "merge read error");
      wait_memory(100);
      if (aw_total(line) != writes_before) fail("merge read error: the line was written");
      if (mem_read(line) != old_data) fail("merge read error: memory changed");
      wait_reports(200);
      expect_report("I/O merge read error", ERR_MEM_READ, IoSrc, ADDR_LINE_OR_BYTE, line_addr(line
                    ));

      // a two-line partial write with the error on its second line writes only the first
      line = line_at(92, 4);
      writes_before = aw_total(line + 1);
      mark_errors();
      mem_rerr_line[line+1] = 1;
      burst = dma.make(1, 3, line_addr(line, 48), 2, 4);
      burst.wstrb[0] = 16'h0ff0;
      burst.wstrb[1] = 16'h000f;
      burst.plan();
      burst.err_allowed = 1;
      burst.segments[1].suppressed = 1;
      old_data = mem_read(line);
      dma.send(burst);
      io_wait(burst);
      expect_resp(burst, RespSlverr, "merge read error on the second line");
      wait_memory(100);
      if (mem_read(line) != merged(old_data, burst, line))
        fail("merge read error on the second line: first line not written");
      if (aw_total(line + 1) != writes_before)
        fail("merge read error on the second line: second line written");
      wait_reports(200);
      expect_report("I/O merge read error, second line", ERR_MEM_READ, IoSrc, ADDR_LINE_OR_BYTE,
                    line_addr(line + 1));

      // the lines serve normally afterwards
      io_wait(io_lines(0, 4, line_at(90, 4), 4));
      io_finish();
      expect_no_report("traffic after I/O read errors");
    endtask

    // a memory write error gives SLVERR on B
    task test_io_err_mem_write();
      nhn_tb_io_burst burst;
      line_t line = line_at(93, 4);
      wait_init();
      mark_errors();
      mem_berr_line[line] = 1;
      burst = dma.make(1, 1, line_addr(line), 4, 4);
      burst.err_allowed = 1;
      dma.send(burst);
      io_wait(burst);
      expect_resp(burst, RespSlverr, "write error");
      wait_reports(200);
      expect_report("I/O write error", ERR_MEM_WRITE, IoSrc, ADDR_LINE_OR_BYTE, line_addr(line));

      // the error on the second line of a partial two-line write
      line = line_at(94, 4);
      mark_errors();
      mem_berr_line[line+1] = 1;
      burst = dma.make(1, 2, line_addr(line, 32), 4, 4);
      foreach (burst.wstrb[n]) burst.wstrb[n] = 16'h3cc3;
      burst.plan();
      burst.err_allowed = 1;
      dma.send(burst);
      io_wait(burst);
      expect_resp(burst, RespSlverr, "write error on the second line");
      wait_reports(200);
      expect_report("I/O write error, second line", ERR_MEM_WRITE, IoSrc, ADDR_LINE_OR_BYTE,
                    line_addr(line + 1));
      io_wait(io_lines(0, 5, line_at(93, 4), 3));
      io_finish();
      expect_no_report("traffic after I/O write errors");
    endtask

    // R backpressure never stops writes, and B backpressure never stops reads
    task test_io_bp_independence();
      nhn_tb_io_burst reads[$];
      nhn_tb_io_burst writes[$];
      int unsigned count = NumIoSlots;
      wait_init();
      dma.hold_r = 1;
      for (int k = 0; k < int'(2 * count); k++)
        reads.push_back(io_lines(0, io_id_t'(k % 4), line_at(400 + 2 * k, 6), 2));
      wait_cycles(600);
      for (int k = 0; k < int'(count); k++)
        writes.push_back(io_lines(1, io_id_t'(k % 4), line_at(400 + 2 * k, 7), 2));
      foreach (writes[k]) io_wait(writes[k], 8000);
      foreach (reads[k]) if (reads[k].done) fail("read done while RREADY was held low");
      dma.hold_r = 0;
      foreach (reads[k]) io_wait(reads[k], 8000);

      reads.delete();
      writes.delete();
      dma.hold_b = 1;
      for (int k = 0; k < int'(count); k++)
        writes.push_back(io_lines(1, io_id_t'(k % 4), line_at(440 + 2 * k, 6), 2));
      wait_cycles(600);
      for (int k = 0; k < int'(2 * count); k++)
        reads.push_back(io_lines(0, io_id_t'(k % 4), line_at(440 + 2 * k, 7), 2));
      foreach (reads[k]) io_wait(reads[k], 8000);
      foreach (writes[k]) if (writes[k].done) fail("write done while BREADY was held low");
      dma.hold_b = 0;
      foreach (writes[k]) io_wait(writes[k], 8000);
      io_finish();
    endtask

    // 16 reads and 16 writes outstanding at most, each direction on its own
    task test_io_outstanding();
      nhn_tb_io_burst reads[$];
      nhn_tb_io_burst writes[$];
      int unsigned limit = IoMaxOutstanding / 2;
      wait_init();
      dma.hold_r = 1;
      dma.hold_b = 1;
      for (int k = 0; k < int'(limit) + 2; k++) begin
        reads.push_back(io_lines(0, io_id_t'(k), line_at(460 + k, 5), 1));
        writes.push_back(io_lines(1, io_id_t'(k), line_at(460 + k, 6), 1));
      end
      wait_cycles(1500);
      if (dma.reads_open != limit || dma.writes_open != limit) begin
        fail($sformatf(
             "with R and B held, %0d reads and %0d writes taken, expected %0d each",
             dma.reads_open,
             dma.writes_open,
             limit
             ));
      end
      dma.hold_b = 0;
      foreach (writes[k]) io_wait(writes[k], 8000);
      if (dma.reads_open != limit) fail("reads taken beyond the limit while writes completed");
      dma.hold_r = 0;
      foreach (reads[k]) io_wait(reads[k], 8000);
      io_finish();
    endtask

    // design review S2: reads hold every slot while a write waits for its data
    task test_s2_io_write_slot();
      nhn_tb_io_burst reads[$];
      nhn_tb_io_burst writes[$];
      nhn_tb_io_burst check;
      int unsigned count = 2 * NumIoSlots + 2;
      wait_init();
      traffic_knobs(5, 5, 90, 5);
      setup_pools();
      traffic_random = 1;

      // copy mode: RREADY stays low until the DMA's own writes are out, and W data comes late
      dma.copy_mode = 1;
      dma.hold_w = 1;
      writes.push_back(io_lines(1, 0, line_at(500, 8), 2));
      wait_cycles(20);
      for (int k = 0; k < int'(count); k++)
        reads.push_back(io_lines(0, 0, line_at(520 + 2 * k, 8), 2));
      wait_cycles(400);
      dma.hold_w = 0;
      foreach (writes[k]) io_wait(writes[k], 8000);
      foreach (reads[k]) io_wait(reads[k], 8000);

      // a real copy: the read data written elsewhere and read back
      for (int k = 0; k < int'(count); k++) begin
        nhn_tb_io_burst copy = dma.make(1, 1, line_addr(line_at(560 + 2 * k, 8)), 8, 4);
        foreach (copy.wdata[n]) copy.wdata[n] = reads[k].rdata[n];
        copy.plan();
        dma.send(copy);
        writes.push_back(copy);
      end
      foreach (writes[k]) io_wait(writes[k], 8000);
      for (int k = 0; k < int'(count); k++) begin
        check = io_lines(0, 2, line_at(560 + 2 * k, 8), 2);
        io_wait(check);
        foreach (check.rdata[n]) begin
          if (check.rdata[n] != reads[k].rdata[n]) fail("copy: destination differs from source");
        end
      end
      dma.copy_mode = 0;
      io_finish();
    endtask

    // design review S5: same-line I/O operations keep their order through retries and classes
    task test_s5_io_same_line();
      nhn_tb_io_burst first;
      nhn_tb_io_burst second;
      nhn_tb_io_burst read;
      line_data_t expected;
      line_t line;
      wait_init();
      traffic_knobs(5, 5, 90, 5);
      stream_sets = SfSets;
      stream_tag_base = 40;
      traffic_stream = 1;
      wait_cycles(500);
      for (int k = 0; k < 24; k++) begin
        line = line_at(600 + k, 9);
        expected = mem_read(line);
        first = dma.make(1, io_id_t'(k % 2), line_addr(line), 4, 4, BurstIncr, 4'h0);
        second = dma.make(1, io_id_t'(k % 3 == 0 ? k % 2 : 2), line_addr(line, 16), 2, 4, BurstIncr,
                          4'hf);
        dma.random_strobes(first);
        dma.send(first);
        dma.send(second);
        if (k % 2 == 1) read = io_lines(0, 3, line);
        io_wait(first);
        io_wait(second);
        expected = merged(merged(expected, first, line), second, line);
        if (k % 2 == 1) io_wait(read);
        read = io_lines(0, 3, line);
        io_wait(read);
        if (read_line(read, line) != expected)
          fail($sformatf("line %h: same-line writes applied out of order", line));
      end
      traffic_stream = 0;
      io_finish();
    endtask

    // design review R3: a two-line read with one ID whose second line comes first from memory
    task test_r3_io_read_order();
      nhn_tb_txn txn;
      nhn_tb_txn others[$];
      nhn_tb_io_burst burst;
      nhn_tb_io_burst tail;
      nhn_tb_io_burst many[$];
      line_t line = line_at(700, 10);
      wait_init();
      dirty_at(0, line);
      env.agents[0].hold_snp = 1;
      burst = io_lines(0, 5, line, 2);
      tail = io_lines(0, 5, line + 8, 1);
      wait_snoop(0, line);
      for (int a = 1; a < NumAgents; a++)
        for (int k = 0; k < 3; k++)
          others.push_back(issue(a, REQ_READ_SHARED, line_at(710 + k, a)));
      foreach (others[k]) wait_done(others[k], 3000);
      if (burst.done || tail.done) fail("R3: I/O read done while the owner held its snoop");
      if (burst.r_seen != 0) fail("R3: R beats sent before the owner answered its snoop");
      env.agents[0].hold_snp = 0;
      io_wait(burst);
      io_wait(tail);
      if (read_line(burst, line) != env.agents[0].cache[line].data)
        fail("R3: first line is not the owner's data");
      if (tail.done_cycle < burst.done_cycle) fail("R3: same-ID bursts completed out of order");

      // I/O reads stalled by RREADY hold no buffer that the agents need
      dma.hold_r = 1;
      for (int k = 0; k < NumDataBufs + 4; k++)
        many.push_back(io_lines(0, io_id_t'(k % 4), line_at(720 + k, 10), 1));
      wait_cycles(500);
      others.delete();
      for (int a = 1; a < NumAgents; a++) begin
        dirty_at(a, line_at(740 + a, 10));
        others.push_back(issue(a, REQ_WRITE_BACK_FULL, line_at(740 + a, 10)));
        others.push_back(issue(a, REQ_READ_SHARED, line_at(750 + a, 10)));
      end
      foreach (others[k]) wait_done(others[k], 3000);
      dma.hold_r = 0;
      foreach (many[k]) io_wait(many[k], 8000);
      io_finish();
    endtask

    // design review R5 for I/O: a write held at AW is not answered and its line not read past it
    task test_r5_io_write_held();
      nhn_tb_txn txn;
      nhn_tb_txn reader;
      nhn_tb_io_burst write;
      nhn_tb_io_burst read;
      line_t line = line_at(800, 12);
      longint unsigned held_from;
      int snoops;
      wait_init();
      run(2, REQ_READ_SHARED, line, txn);
      mem_hold_aw = 1;
      held_from = now;
      snoops = env.agents[2].snoops_seen(line);
      write = io_lines(1, 1, line);

      // the SnpMakeInvalid shows that the write has entered the home
      while (env.agents[2].snoops_seen(
          line
      ) == snoops) begin
        if (now > held_from + 3000) begin
          fail("R5: the I/O write never snooped the sharer");
          finish_report();
        end
        @(posedge vif.clk);
      end
      reader = issue(1, REQ_READ_SHARED, line);
      wait_cycles(300);
      if (write.done) fail("R5: I/O B sent while its memory write was held at AW");
      if (reader.done) fail("R5: ReadShared completed while the I/O write of its line was held");
      if (ar_cycle(line) > held_from) fail("R5: AR issued while the write was held");
      mem_hold_aw = 0;
      io_wait(write);
      expect_resp(write, RespOkay, "R5");
      wait_done(reader);
      if (reader.data != merged('0, write, line)) fail("R5: the read misses the I/O write");

      // a read whose AR follows the B sees the write
      read = io_lines(0, 2, line);
      io_wait(read);
      if (read_line(read, line) != merged('0, write, line))
        fail("R5: the I/O read misses the write");
      io_finish();
    endtask

    // line-read and line-write bandwidth against the fixed 120-cycle memory
    task test_io_bandwidth();
      nhn_tb_io_burst bursts[$];
      int unsigned lines_per_burst = 4;
      int unsigned count = 64;
      longint unsigned start;
      longint unsigned last;
      real rate;
      mem_fixed = 1;
      wait_init();
      dma.rready_busy_pct = 0;
      dma.bready_busy_pct = 0;

      start = now;
      for (int k = 0; k < int'(count); k++)
        bursts.push_back(
            io_lines(
            0, io_id_t'(k % IoIds), line_at(1000 + k * lines_per_burst, 13), lines_per_burst));
      foreach (bursts[k]) io_wait(bursts[k], 20000);
      last = 0;
      foreach (bursts[k]) if (bursts[k].done_cycle > last) last = bursts[k].done_cycle;
      rate = real'(count * lines_per_burst) / real'(last - start);
      $display("RESULT io_read_lines_per_cycle %0.3f (%0d lines in %0d-line bursts, 16 IDs)", rate,
               count * lines_per_burst, lines_per_burst);

      bursts.delete();
      start = now;
      for (int k = 0; k < int'(count); k++)
        bursts.push_back(
            io_lines(
            1, io_id_t'(k % IoIds), line_at(1400 + k * lines_per_burst, 13), lines_per_burst));
      foreach (bursts[k]) io_wait(bursts[k], 20000);
      last = 0;
      foreach (bursts[k]) if (bursts[k].done_cycle > last) last = bursts[k].done_cycle;
      rate = real'(count * lines_per_burst) / real'(last - start);
      $display("RESULT io_write_lines_per_cycle %0.3f (%0d lines in %0d-line bursts, 16 IDs)",
               rate, count * lines_per_burst, lines_per_burst);
      $display("RESULT io_bursts_open_max %0d", dma.open_max);
      io_finish();
    endtask

    // random agent traffic with I/O bursts on the same lines
    task test_random_io(bit backpressure, bit with_reset, bit slow_snoops = 0);
      int unsigned length = (NumAgents > 4) ? 6000 : 8000;
      setup_pools();
      if (backpressure) begin
        traffic_knobs(40, 40, 50, 40);
        mem_lat_max = 150;
        dma.rready_busy_pct = 40;
        dma.bready_busy_pct = 40;
        dma.valid_gap_pct = 30;
        dma.w_gap_pct = 30;
      end else begin
        traffic_knobs(5, 5, 90, 5);
      end
      dma.random_lines = {hot_lines, hot_set_lines, pool_lines};
      for (int k = 0; k < int'(IoIds); k++) dma.random_ids.push_back(io_id_t'(k));
      dma.random_unserved_pct = 3;
      if (slow_snoops) slow_snoop_knobs();
      wait_init();
      traffic_random = 1;
      dma.random_on  = 1;
      wait_cycles(length);
      if (with_reset) begin
        @(posedge vif.clk);
        #2;
        if (dma.open_count == 0) fail("reset in mid-traffic found no I/O burst open");
        vif.rst_n = 1'b0;
        env.model.clear();
        traffic_random = 0;
        dma.random_on  = 0;
        wait_cycles(3 + $urandom % 12);
        @(negedge vif.clk);
        vif.rst_n = 1'b1;
        first_access("first access after reset");
        if (backpressure) begin
          dma.rready_busy_pct = 40;
          dma.bready_busy_pct = 40;
          dma.valid_gap_pct = 30;
          dma.w_gap_pct = 30;
        end
        traffic_random = 1;
        dma.random_on  = 1;
        wait_cycles(length / 2);
      end
      io_run_until(slow_snoops ? SlowSnoopBursts : 50);
      io_drain(40000);
      io_finish();
      if (slow_snoops) slow_snoop_report();
    endtask

    localparam int unsigned SlowSnoopGroups = 6;
    localparam int unsigned SlowSnoopBursts = 200;
    localparam int unsigned SlowSnoopFloor = 20;

    // Each agent holds its own share of snoops for a long random time, and the I/O port and the
    // agents work on a few groups of four consecutive lines, so that many line writes, also of
    // multi-line bursts, reach B only after a late answer to their SnpMakeInvalid.
    task slow_snoop_knobs();
      pool_lines.delete();
      for (int k = 0; k < int'(SlowSnoopGroups); k++) begin
        line_t base = line_at(($urandom % SfSets) & ~32'h3, 100 + ($urandom % 64));
        for (int n = 0; n < 4; n++) pool_lines.push_back(base + line_t'(n));
      end
      foreach (env.agents[a]) begin
        env.agents[a].snp_slow_pct = pick(10, 50);
        env.agents[a].snp_slow_min = pick(50, 150);
        env.agents[a].snp_slow_max = pick(env.agents[a].snp_slow_min + 100, 400);
        $display("RESULT agent %0d holds %0d%% of its snoops for %0d to %0d cycles", a,
                 env.agents[a].snp_slow_pct, env.agents[a].snp_slow_min,
                 env.agents[a].snp_slow_max);
      end
      dma.random_lines = {hot_lines, pool_lines};
      dma.random_write_pct = 60;
      dma.random_line_pct = 70;
      dma.random_max_beats = 16;
      dma.held_min = mem_lat_max;
    endtask

    // A line write counts when an answer to its invalidation came at least mem_lat_max cycles
    // after the snoop, which is twice the longest memory write response, so its B would have
    // come before the answer had the home not waited for it.
    task slow_snoop_report();
      int unsigned held = 0;
      foreach (env.agents[a]) held += env.agents[a].snp_slow_count;
      $display("RESULT slow_snoops held %0d, line writes answered late %0d in %0d bursts (at least %0d cycles, longest %0d)",
               held, dma.held_lines, dma.held_bursts, dma.held_min, dma.held_max);
      if (dma.held_lines < SlowSnoopFloor)
        fail($sformatf("case not reached: %0d line writes had an invalidation answered %0d or more cycles late, fewer than %0d",
                       dma.held_lines, dma.held_min, SlowSnoopFloor));
    endtask

    // random agent and I/O traffic with memory read and write errors
    task test_random_io_err();
      int unsigned length = (NumAgents > 4) ? 6000 : 8000;
      int unsigned seen = 0;
      int unsigned reports = 0;
      setup_pools();
      traffic_knobs(5, 5, 90, 5);
      mem_rerr_pct = 4;
      mem_berr_pct = 4;
      dma.errors_random = 1;
      dma.random_lines = {hot_lines, hot_set_lines, pool_lines};
      for (int k = 0; k < int'(IoIds); k++) dma.random_ids.push_back(io_id_t'(k));
      dma.random_unserved_pct = 3;
      wait_init();
      traffic_random = 1;
      dma.random_on  = 1;
      wait_cycles(length);
      io_drain(40000);
      io_finish();

      // every read error reaches an agent's CompData or an I/O line's R beats
      foreach (env.agents[a]) seen += env.agents[a].err_data_count;
      $display("RESULT read_errors injected %0d delivered to agents %0d and on I/O lines %0d",
               mem_rerr_count, seen, dma.read_error_lines);
      if (mem_rerr_count == 0) fail("no read error was injected");
      if (seen + dma.read_error_lines != mem_rerr_count) fail("read errors lost or invented");
      foreach (err_log[k]) if (err_log[k].kind == ERR_MEM_WRITE) reports++;
      $display("RESULT write_errors injected %0d reported %0d", mem_berr_count, reports);
      if (reports != mem_berr_count)
        fail($sformatf("%0d write errors injected, %0d reported", mem_berr_count, reports));
      foreach (err_log[k]) if (err_log[k].kind inside {ERR_MEM_WRITE, ERR_MEM_READ}) err_claimed++;
    endtask

    `include "nhn_tb_top_tests.svh"
    `include "nhn_tb_order_tests.svh"
    `include "nhn_tb_io_reserve_tests.svh"
    `include "nhn_tb_io_late_snoop_tests.svh"

    virtual task run_test(string name);
      bit found;
      run_top_test(name, found);
      if (!found) run_order_test(name, found);
      if (!found) run_io_reserve_test(name, found);
      if (!found) run_late_snoop_test(name, found);
      if (found) return;
      case (name)
        "io_bursts": test_io_bursts();
        "io_mission": test_io_mission();
        "io_unserved": test_io_unserved();
        "io_unserved_wrap": test_io_unserved_wrap();
        "io_first_access": test_io_first_access();
        "io_err_mem_read": test_io_err_mem_read();
        "io_err_mem_write": test_io_err_mem_write();
        "io_bp_independence": test_io_bp_independence();
        "io_outstanding": test_io_outstanding();
        "s2_io_write_slot": test_s2_io_write_slot();
        "s5_io_same_line": test_s5_io_same_line();
        "r3_io_read_order": test_r3_io_read_order();
        "r5_io_write_held": test_r5_io_write_held();
        "io_bandwidth": test_io_bandwidth();
        "random_io": test_random_io(0, 0);
        "random_io_bp": test_random_io(1, 0);
        "random_io_reset": test_random_io(1, 1);
        "random_io_err": test_random_io_err();
        "random_io_slow_snoop": test_random_io(0, 0, 1);
        default: super.run_test(name);
      endcase
    endtask

  endclass

endpackage
