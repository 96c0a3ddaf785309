function bit is_cover_test(string name);
  case (name)
    "connect_snoop_in_sweep", "wb_crossing_late_snoop", "err_dat_opcode": return 1;
    default: return 0;
  endcase
endfunction

task run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "connect_snoop_in_sweep": test_connect_snoop_in_sweep();
    "wb_crossing_late_snoop": test_wb_crossing_late_snoop();
    "err_dat_opcode": test_err_dat_opcode();
    default: found = 0;
  endcase
endtask

// A snoop reaches a leaving agent during its sweep and is held past the end of the sweep. The
// disconnect must wait for the response, and new snoops must leave the agent out meanwhile.
task test_connect_snoop_in_sweep();
  nhn_tb_txn txn;
  nhn_tb_txn probes[$];
  line_t lines[$];
  line_t pair_lines[2];
  int leaving = 1;
  int partner = 0;
  int prober = 2;
  int third = 3;
  int held;
  apb_data_t home;
  apb_data_t status;
  int unsigned waited = 0;
  longint unsigned released;
  wait_init();
  set_irq_enable(1);

  // clean lines spread over the SF, shared with a third agent and then dropped silently, so the
  // SF lists the leaving agent until the sweep reaches their sets
  for (int k = 0; k < 8; k++) begin
    line_t line = line_at(k * (SfSets / 8) + 5, 40);
    run(leaving, REQ_READ_SHARED, line, txn);
    run(third, REQ_READ_SHARED, line, txn);
    lines.push_back(line);
  end

  // pair-vector lines that keep covering the leaving agent while its partner is connected
  if (SfPairVector) begin
    pair_lines = '{line_at(17, 41), line_at(18, 41)};
    foreach (pair_lines[k]) begin
      run(partner, REQ_READ_SHARED, pair_lines[k], txn);
      run(third, REQ_READ_SHARED, pair_lines[k], txn);
      run(4, REQ_READ_SHARED, pair_lines[k], txn);
    end
  end
  quiesce(leaving, 1);

  // snoops issued once the sweep runs are sunk but not answered
  env.agents[leaving].hold_snp = 1;
  write_connect(mask(leaving), 0);
  do begin
    apb_read(RegHomeStatus, home);
    waited++;
  end while (!home[HomeSweepBit] && waited < 2000);
  if (!home[HomeSweepBit]) fail("case not reached: no sweep seen after the disconnect");
  // the pair-vector probe goes first, so that its snoop takes one of the agent's SNP credits
  if (SfPairVector) probes.push_back(issue(prober, REQ_READ_UNIQUE, pair_lines[0]));
  foreach (lines[k]) probes.push_back(issue(prober, REQ_READ_UNIQUE, lines[k]));
  wait_cycles(200);
  held = env.agents[leaving].snp_q.size();
  if (held == 0) fail("case not reached: no snoop reached the leaving agent during its sweep");
  if (SfPairVector && !env.agents[leaving].snoop_pending(pair_lines[0], 0))
    fail("the leaving agent was not snooped for a pair-vector line during its sweep");

  // the sweep ends, and the agent stays connected while its snoops are unanswered
  for (int k = 0; k < int'(SfSets) / 16 + 50; k++) begin
    apb_read(RegConnectStatus, status);
    if (!status[leaving]) begin
      fail("agent disconnected while snoops to it were unanswered");
      break;
    end
    wait_cycles(60);
  end
  apb_expect(RegConnectBusy, apb_data_t'(mask(leaving)), '1, "CONNECT_BUSY while a snoop is held");
  apb_expect(RegHomeStatus, 32'h3, '1, "HOME_STATUS while a snoop is held");

  // new snoops leave the agent out, even where its pair bit is still set
  if (SfPairVector) begin
    mark_snoops(pair_lines[1]);
    run(prober, REQ_READ_UNIQUE, pair_lines[1], txn);
    wait_cycles(20);
    expect_snoops(pair_lines[1], mask(partner, 3, 4) | mask(5),
                  "pair-vector line after the leaving agent was masked");
  end

  // the held snoops are answered with misses, and the disconnect completes
  env.agents[leaving].hold_snp = 0;
  released = now;
  foreach (probes[k]) wait_done(probes[k], 20000);
  foreach (probes[k]) expect_grant(probes[k], CS_E, 1, "ReadUnique snooping the leaving agent");
  wait_disconnected(mask(leaving), waited);
  $display(
      "RESULT disconnect with %0d snoops held through the sweep ended %0d cycles after the release",
      held, now - released);
  apb_expect(RegHomeStatus, 32'h1, '1, "HOME_STATUS after the disconnect");
  foreach (lines[k]) begin
    expect_state(third, lines[k], CS_I, "sharer after the ReadUnique");
    expect_snooped_by(third, lines[k], mask(prober), "line read during the sweep");
  end

  connect_agents(mask(leaving));
  exercise(mask(leaving), 150);
  finish_traffic();
  apb_expect(RegErrCount, 32'h0, '1, "snoops held through a sweep");
  expect_irq(0, "snoops held through a sweep");
  expect_no_report("snoops held through a sweep");
endtask

// The SnpUnique for a line leaves the home after the owner has sent its WriteBackFull, because
// earlier snoops hold the owner's SNP credits. The owner answers from its copy-back buffer.
task test_wb_crossing_late_snoop();
  nhn_tb_txn txn;
  nhn_tb_txn fills[$];
  nhn_tb_txn reader;
  nhn_tb_txn copy_txn;
  line_t line = line_at(64, 2);
  line_data_t written;
  int owner = 0;
  int unsigned waited = 0;
  longint unsigned snoop_cycle = 0;
  wait_init();
  mark_errors();

  run(owner, REQ_READ_UNIQUE, line, txn);
  if (!env.agents[owner].store(line)) fail("setup: store refused");
  written = env.model.value(line);
  for (int k = 0; k < int'(env.agents[owner].snp_slots); k++)
    run(owner, REQ_READ_SHARED, line_at(65 + k, 2), txn);

  // the owner sits on snoops for other lines until it has no SNP credit left
  env.agents[owner].hold_snp = 1;
  for (int k = 0; k < int'(env.agents[owner].snp_slots); k++)
    fills.push_back(issue(2, REQ_READ_SHARED, line_at(65 + k, 2)));
  while (env.agents[owner].snp_q.size() < int'(env.agents[owner].snp_slots) && waited < 3000) begin
    @(posedge vif.clk);
    waited++;
  end
  if (env.agents[owner].snp_q.size() < int'(env.agents[owner].snp_slots))
    fail("case not reached: the owner's SNP credits were not used up");

  // the ReadUnique executes, and its SnpUnique waits in the home for a credit
  mark_snoops(line);
  reader = issue(1, REQ_READ_UNIQUE, line);
  wait_cycles(40);
  if (env.agents[owner].snoops_seen(line) != snoop_mark[owner])
    fail("case not reached: the SnpUnique reached the owner without a credit");
  copy_txn = issue(owner, REQ_WRITE_BACK_FULL, line);
  while (!copy_txn.sent) @(posedge vif.clk);
  wait_cycles(4);
  env.agents[owner].hold_snp = 0;

  wait_done(reader);
  wait_done(copy_txn);
  foreach (fills[k]) wait_done(fills[k]);
  foreach (env.agents[owner].snp_log[k]) begin
    snp_rec_t rec = env.agents[owner].snp_log[k];
    if (rec.flit.line == line && rec.flit.opcode == SNP_UNIQUE) snoop_cycle = rec.cycle;
  end
  if (snoop_cycle == 0) fail("the owner was not sent SnpUnique");
  else if (snoop_cycle <= copy_txn.send_cycle)
    fail("case not reached: the SnpUnique arrived before the WriteBackFull was sent");
  expect_grant(reader, CS_M, 1, "ReadUnique crossing a WriteBackFull");
  if (reader.data != written) fail("ReadUnique crossing a WriteBackFull: not the owner's data");
  expect_state(owner, line, CS_I, "owner after the crossing");
  wait_memory(100);
  if (mem_aw_total.exists(line))
    fail("WriteBackFull crossing SnpUnique: cancelled copy-back was written");

  // the SF lists the reader alone
  mark_snoops(line);
  run(3, REQ_READ_SHARED, line, txn);
  expect_snoops(line, mask(1), "ReadShared after the crossing");
  finish_traffic();
  expect_no_report("WriteBackFull crossing a late SnpUnique");
endtask

// DAT_IN flits with an undefined opcode that name a live tracker are dropped and logged, and the
// tracker still waits for its own message
task test_err_dat_opcode();
  nhn_tb_txn txn;
  nhn_tb_txn next;
  line_t line = line_at(48, 3);
  wait_init();
  mark_errors();

  env.agents[1].hold_ack = 1;
  run(1, REQ_READ_SHARED, line, txn);
  for (int opcode = 5; opcode < 8; opcode++) begin
    string what = $sformatf("DAT_IN opcode %0d", opcode);
    dati_flit_t flit = cancel_flit(txn.trk);
    flit.opcode = dati_op_e'(opcode);
    flit.data   = {BeatW / 32{$urandom}};
    env.agents[1].inject_dati(flit, 0);
    wait_raw_sent(1);
    wait_reports(200);
    expect_report(what, ERR_BAD_OPCODE, 1);
  end
  next = issue(2, REQ_READ_UNIQUE, line);
  wait_cycles(300);
  if (next.done) fail("the line was released by data with an undefined opcode");
  env.agents[1].hold_ack = 0;
  wait_done(next);
  expect_state(1, line, CS_I, "ReadUnique after the CompAck");
  expect_full_credits("after undefined DAT_IN opcodes");
  finish_traffic();
  expect_no_report("traffic after undefined DAT_IN opcodes");
endtask

