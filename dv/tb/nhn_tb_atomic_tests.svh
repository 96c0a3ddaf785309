int unsigned atomic_pct;

word_t edge_words[6] = '{
    64'h0,
    64'h1,
    64'hffff_ffff_ffff_ffff,
    64'h7fff_ffff_ffff_ffff,
    64'h8000_0000_0000_0000,
    64'h0000_0000_ffff_ffff
};

req_op_e atomic_ops[7] = '{
    REQ_ATOMIC_ADD,
    REQ_ATOMIC_SWAP,
    REQ_ATOMIC_COMPARE,
    REQ_ATOMIC_SMAX,
    REQ_ATOMIC_SMIN,
    REQ_ATOMIC_UMAX,
    REQ_ATOMIC_UMIN
};

function word_t random_word();
  if (chance(30)) return edge_words[$urandom%$size(edge_words)];
  return {$urandom, $urandom};
endfunction

// operands for a random atomic, a compare that mostly hits the current word
function void random_operands(nhn_tb_txn txn);
  txn.op = atomic_ops[$urandom%$size(atomic_ops)];
  txn.offset = LineOffW'(($urandom % 8) * 8);
  txn.operand = random_word();
  if (chance(60)) txn.compare = line_word(env.model.value(txn.line), txn.offset);
  else txn.compare = random_word();
endfunction

function nhn_tb_txn issue_atomic(int a, req_op_e op, line_t line, int word, word_t operand,
                                 word_t compare = '0);
  nhn_tb_txn txn = issue(a, op, line);
  txn.offset  = LineOffW'(word * 8);
  txn.operand = operand;
  txn.compare = compare;
  return txn;
endfunction

task run_atomic(int a, req_op_e op, line_t line, int word, word_t operand, word_t compare,
                output nhn_tb_txn txn);
  txn = issue_atomic(a, op, line, word, operand, compare);
  wait_done(txn);
  if (txn.err) fail($sformatf("atomic opcode %0d on line %h completed with err", op, line));
endtask

function void expect_old(nhn_tb_txn txn, word_t old, string what);
  if (txn.old_value != old)
    fail($sformatf("%s: atomic returned %h, expected %h", what, txn.old_value, old));
endfunction

// the line as memory will hold it once every write has landed
function void expect_memory_word(line_t line, int word, word_t value, string what);
  word_t seen = line_word(mem_read(line), LineOffW'(word * 8));
  if (seen != value)
    fail($sformatf(
         "%s: memory word %0d of line %h is %h, expected %h", what, word, line, seen, value));
endfunction

// no AR for the line since the cycle
function void expect_no_read(line_t line, longint unsigned since, string what);
  if (mem_ar_cycle.exists(line) && mem_ar_cycle[line] >= since)
    fail($sformatf("%s: memory read of line %h at cycle %0d", what, line, mem_ar_cycle[line]));
endfunction

// owner in O and two sharers
task dirty_shared_line(line_t line, int owner_agent, int sharer_a, int sharer_b);
  nhn_tb_txn txn;
  run(owner_agent, REQ_READ_UNIQUE, line, txn);
  if (!env.agents[owner_agent].store(line)) fail("setup: store into the line refused");
  run(sharer_a, REQ_READ_SHARED, line, txn);
  run(sharer_b, REQ_READ_SHARED, line, txn);
  expect_state(owner_agent, line, CS_O, "setup owner");
  expect_state(sharer_a, line, CS_S, "setup sharer");
  expect_state(sharer_b, line, CS_S, "setup sharer");
endtask

task atomic_on_dirty(line_t line, int requester, int owner_agent, int sharer_a, int sharer_b,
                     agent_mask_t targets, string what);
  nhn_tb_txn txn;
  line_data_t prior;
  line_data_t expected;
  word_t operand = 64'h0123_4567_89ab_cdef;
  longint unsigned start;
  int word = 5;
  logic [LineOffW-1:0] offset = LineOffW'(word * 8);
  dirty_shared_line(line, owner_agent, sharer_a, sharer_b);
  prior = env.model.value(line);
  expected = with_word(prior, offset, line_word(prior, offset) + operand);
  mark_snoops(line);
  start = now;
  run_atomic(requester, REQ_ATOMIC_ADD, line, word, operand, '0, txn);
  expect_old(txn, line_word(prior, offset), what);
  expect_snoops(line, targets, what);
  foreach (targets[a]) begin
    if (targets[a] && !snooped_with(a, line, SNP_UNIQUE, 0))
      fail($sformatf("%s: agent %0d not sent SnpUnique without forward", what, a));
  end
  expect_no_read(line, start, what);
  expect_state(owner_agent, line, CS_I, what);
  expect_state(sharer_a, line, CS_I, what);
  expect_state(sharer_b, line, CS_I, what);
  expect_state(requester, line, CS_I, what);

  wait_memory(100);
  expect_memory_word(line, word, line_word(expected, offset), what);
  if (mem_read(line) != expected)
    fail($sformatf("%s: memory line %h differs outside the atomic word", what, line));
endtask

// an atomic to a line held dirty, under a pair vector or an exact vector
task test_atomic_dirty_owner();
  wait_init();
  if (SfPairVector) begin
    // owner 0 in O, sharers 2 and 4 in pairs 1 and 2, requester outside or beside them
    atomic_on_dirty(line_at(60, 5), 6, 0, 2, 4, mask(0, 1, 2, 3) | mask(4, 5),
                    "atomic from a fourth pair");
    atomic_on_dirty(line_at(61, 5), 1, 0, 2, 4, mask(0, 2, 3, 4) | mask(5),
                    "atomic from the owner's pair");
    atomic_on_dirty(line_at(62, 5), 9, 12, 6, 14, mask(6, 7, 12, 13) | mask(14, 15),
                    "atomic with the owner in a high pair");
  end else begin
    atomic_on_dirty(line_at(60, 5), 3, 0, 1, 2, mask(0, 1, 2), "atomic under the exact vector");
    atomic_on_dirty(line_at(61, 5), 0, 2, 3, 1, mask(1, 2, 3), "atomic from agent 0");
  end
  finish_traffic();
endtask

typedef struct {
  req_op_e op;
  word_t   old;
  word_t   operand;
  word_t   compare;
  word_t   result;
} atomic_case_t;

// results worked out by hand
atomic_case_t atomic_cases[] = '{
    '{REQ_ATOMIC_ADD, 64'hffff_ffff_ffff_ffff, 64'h1, 64'h0, 64'h0},
    '{REQ_ATOMIC_ADD, 64'h7fff_ffff_ffff_ffff, 64'h1, 64'h0, 64'h8000_0000_0000_0000},
    '{REQ_ATOMIC_ADD, 64'h0000_0000_ffff_ffff, 64'h1, 64'h0, 64'h0000_0001_0000_0000},
    '{REQ_ATOMIC_ADD, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'h0, 64'h0},
    '{
        REQ_ATOMIC_SWAP,
        64'h1234_5678_9abc_def0,
        64'h0fed_cba9_8765_4321,
        64'h0,
        64'h0fed_cba9_8765_4321
    },
    '{
        REQ_ATOMIC_COMPARE,
        64'h1111_2222_3333_4444,
        64'h5555_6666_7777_8888,
        64'h1111_2222_3333_4444,
        64'h5555_6666_7777_8888
    },
    '{
        REQ_ATOMIC_COMPARE,
        64'h1111_2222_3333_4444,
        64'h5555_6666_7777_8888,
        64'h1111_2222_3333_4445,
        64'h1111_2222_3333_4444
    },
    '{
        REQ_ATOMIC_COMPARE,
        64'h8000_0000_0000_0000,
        64'h0,
        64'h0000_0000_0000_0000,
        64'h8000_0000_0000_0000
    },
    '{
        REQ_ATOMIC_SMAX,
        64'h8000_0000_0000_0000,
        64'h7fff_ffff_ffff_ffff,
        64'h0,
        64'h7fff_ffff_ffff_ffff
    },
    '{REQ_ATOMIC_SMAX, 64'hffff_ffff_ffff_ffff, 64'h1, 64'h0, 64'h1},
    '{REQ_ATOMIC_SMAX, 64'h1, 64'hffff_ffff_ffff_ffff, 64'h0, 64'h1},
    '{
        REQ_ATOMIC_SMAX,
        64'hffff_ffff_ffff_fffe,
        64'hffff_ffff_ffff_ffff,
        64'h0,
        64'hffff_ffff_ffff_ffff
    },
    '{REQ_ATOMIC_SMIN, 64'hffff_ffff_ffff_ffff, 64'h1, 64'h0, 64'hffff_ffff_ffff_ffff},
    '{
        REQ_ATOMIC_SMIN,
        64'h7fff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'h0,
        64'h8000_0000_0000_0000
    },
    '{REQ_ATOMIC_SMIN, 64'h0, 64'h0, 64'h0, 64'h0},
    '{REQ_ATOMIC_UMAX, 64'hffff_ffff_ffff_ffff, 64'h1, 64'h0, 64'hffff_ffff_ffff_ffff},
    '{
        REQ_ATOMIC_UMAX,
        64'h7fff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'h0,
        64'h8000_0000_0000_0000
    },
    '{REQ_ATOMIC_UMAX, 64'h0, 64'h0, 64'h0, 64'h0},
    '{REQ_ATOMIC_UMIN, 64'hffff_ffff_ffff_ffff, 64'h1, 64'h0, 64'h1},
    '{
        REQ_ATOMIC_UMIN,
        64'h8000_0000_0000_0000,
        64'h7fff_ffff_ffff_ffff,
        64'h0,
        64'h7fff_ffff_ffff_ffff
    },
    '{REQ_ATOMIC_UMIN, 64'h0, 64'hffff_ffff_ffff_ffff, 64'h0, 64'h0}
};

// every operation at its boundaries: a swap sets the old word, the operation runs, a swap
// reads the result back
task test_atomic_edges();
  nhn_tb_txn txn;
  line_t line = line_at(64, 9);
  int agent_count = (NumAgents > 4) ? 4 : NumAgents;
  wait_init();
  foreach (atomic_cases[k]) begin
    atomic_case_t c = atomic_cases[k];
    int word = k % 8;
    string what = $sformatf("case %0d (%s)", k, c.op.name());
    if (atomic_result(c.op, c.old, c.operand, c.compare) != c.result)
      fail($sformatf(
           "%s: reference model computes %h, expected %h",
           what,
           atomic_result(
               c.op, c.old, c.operand, c.compare
           ),
           c.result
           ));
    run_atomic(k % agent_count, REQ_ATOMIC_SWAP, line, word, c.old, '0, txn);
    run_atomic((k + 1) % agent_count, c.op, line, word, c.operand, c.compare, txn);
    expect_old(txn, c.old, what);
    run_atomic((k + 2) % agent_count, REQ_ATOMIC_SWAP, line, word, c.old, '0, txn);
    expect_old(txn, c.result, what);
  end

  // the rest of the line is untouched and reads back through the SF
  run(0, REQ_READ_SHARED, line, txn);
  finish_traffic();
endtask

// an atomic against each SF state, with the holders left as the table says
task test_atomic_states();
  nhn_tb_txn txn;
  line_data_t prior;
  int requester = NumAgents - 1;
  line_t lines[5];
  string names[5] = '{"no holder", "E holder", "M holder", "two sharers", "O with a sharer"};
  wait_init();
  foreach (lines[k]) lines[k] = line_at(70 + k, 3);
  run(0, REQ_READ_SHARED, lines[1], txn);
  run(0, REQ_READ_UNIQUE, lines[2], txn);
  void'(env.agents[0].store(lines[2]));
  run(0, REQ_READ_SHARED, lines[3], txn);
  run(1, REQ_READ_SHARED, lines[3], txn);
  run(0, REQ_READ_UNIQUE, lines[4], txn);
  void'(env.agents[0].store(lines[4]));
  run(1, REQ_READ_SHARED, lines[4], txn);
  expect_state(0, lines[1], CS_E, "setup");
  expect_state(0, lines[3], CS_S, "setup");
  expect_state(0, lines[4], CS_O, "setup");

  foreach (lines[k]) begin
    longint unsigned start = now;
    prior = env.model.value(lines[k]);
    mark_snoops(lines[k]);
    run_atomic(requester, REQ_ATOMIC_UMAX, lines[k], k, 64'hffff_ffff_ffff_fff0, '0, txn);
    expect_old(txn, line_word(prior, LineOffW'(k * 8)), names[k]);
    expect_snoops(lines[k], (k == 0) ? '0 : (k >= 3 ? mask(0, 1) : mask(0)), names[k]);
    if (k == 2 || k == 4) expect_no_read(lines[k], start, names[k]);
    expect_state(0, lines[k], CS_I, names[k]);
    expect_state(1, lines[k], CS_I, names[k]);
    run(1, REQ_READ_SHARED, lines[k], txn);
    expect_grant(txn, CS_E, 1, $sformatf("%s, read after the atomic", names[k]));
  end
  finish_traffic();
endtask

// atomics to different lines overlap, so the unit is not one at a time
task test_atomic_in_flight();
  nhn_tb_txn txns[$];
  int unsigned peak = 0;
  int unsigned per_agent = (NumAgents > 4) ? 2 : 4;
  int unsigned waited = 0;
  wait_init();
  mem_fixed = 1;
  foreach (env.agents[a]) begin
    for (int k = 0; k < int'(per_agent); k++) begin
      txns.push_back(issue_atomic(
                     a,
                     atomic_ops[(a+k)%7],
                     line_at(
                         80 + a * 8 + k, 4 + k
                     ),
                     (a + k) % 8,
                     {
                       $urandom, $urandom
                     },
                     {
                       $urandom, $urandom
                     }
                     ));
    end
  end
  forever begin
    int unsigned open = 0;
    int unsigned done = 0;
    foreach (txns[k]) begin
      if (txns[k].operand_sent && !txns[k].done) open++;
      if (txns[k].done) done++;
    end
    if (open > peak) peak = open;
    if (done == txns.size()) break;
    if (waited++ > 20000) begin
      fail($sformatf("%0d of %0d atomics done after 20000 cycles", done, txns.size()));
      break;
    end
    @(posedge vif.clk);
  end
  $display("RESULT atomics_in_flight peak %0d of %0d", peak, txns.size());
  if (peak < 3) fail($sformatf("at most %0d atomics in flight at once", peak));
  foreach (txns[k]) if (txns[k].err) fail("atomic completed with err");
  mem_fixed = 0;
  finish_traffic();
endtask

// every agent adds to one counter while the memory holds AW, so each atomic must read the
// line after the previous one's write (design review R5)
task test_atomic_counter_held();
  nhn_tb_txn txns[$];
  line_t line = line_at(90, 2);
  int word = 3;
  int unsigned rounds = (NumAgents > 4) ? 2 : 6;
  word_t start_value = 64'hffff_ffff_ffff_fff8;
  bit seen[word_t];
  nhn_tb_txn txn;
  wait_init();
  run_atomic(0, REQ_ATOMIC_SWAP, line, word, start_value, '0, txn);
  wait_memory(50);
  for (int round = 0; round < int'(rounds); round++) begin
    txns.delete();
    mem_hold_aw = 1;
    foreach (env.agents[a]) txns.push_back(issue_atomic(a, REQ_ATOMIC_ADD, line, word, 64'h1));
    wait_cycles(400);
    mem_hold_aw = 0;
    foreach (txns[k]) wait_done(txns[k], 20000);
    foreach (txns[k]) begin
      word_t old = txns[k].old_value;
      if (old - start_value >= word_t'(NumAgents * (round + 1)) ||
          old - start_value < word_t'(NumAgents * round))
        fail($sformatf("round %0d: agent %0d read %h, outside the round", round, k, old));
      else if (seen.exists(old)) fail($sformatf("round %0d: %h returned twice", round, old));
      seen[old] = 1;
    end
  end
  wait_memory(100);
  expect_memory_word(line, word, start_value + word_t'(NumAgents * rounds), "counter");
  finish_traffic();
endtask

// a memory read error ends the atomic with err and no write (design review R8)
task test_atomic_mem_error();
  nhn_tb_txn txn;
  line_t line = line_at(95, 6);
  line_t dirty = line_at(96, 6);
  line_data_t prior;
  int unsigned writes;
  wait_init();
  prior  = env.model.value(line);
  writes = mem_aw_total.exists(line) ? mem_aw_total[line] : 0;
  mark_errors();
  mem_rerr_line[line] = 1;
  txn = issue_atomic(1, REQ_ATOMIC_ADD, line, 2, 64'h55);
  wait_done(txn);
  if (mem_rerr_count != 1) fail("the R error was not injected");
  if (!txn.err) fail("atomic after an R error completed without err");
  wait_memory(100);
  if ((mem_aw_total.exists(line) ? mem_aw_total[line] : 0) != writes)
    fail("atomic with an R error wrote memory");
  if (mem_read(line) != prior) fail("atomic with an R error changed memory");
  wait_reports(100);
  expect_report("R error in an atomic", ERR_MEM_READ, -1, ADDR_LINE_OR_BYTE, {line, LineOffW'(0)});

  // the line is unchanged and serves the next atomic
  run_atomic(2, REQ_ATOMIC_ADD, line, 2, 64'h55, '0, txn);
  expect_old(txn, line_word(prior, LineOffW'(16)), "atomic after the R error");

  // dirty data from a holder needs no memory read, so an error armed for the line stays unused
  dirty_line(dirty);
  prior = env.model.value(dirty);
  mem_rerr_line[dirty] = 1;
  run_atomic(1, REQ_ATOMIC_SWAP, dirty, 7, 64'h77, '0, txn);
  expect_old(txn, line_word(prior, LineOffW'(56)), "atomic on a dirty line with an R error armed");
  mem_rerr_line.delete(dirty);
  finish_traffic();
  expect_no_report("traffic after the R error");
endtask

// misaligned atomics end with an error Comp and change nothing
task test_atomic_misaligned();
  nhn_tb_txn txn;
  line_t line = line_at(98, 2);
  line_t idle_line = line_at(99, 2);
  logic [LineOffW-1:0] offsets[4] = '{LineOffW'(1), LineOffW'(12), LineOffW'(36), LineOffW'(63)};
  req_op_e ops[4] = '{REQ_ATOMIC_SWAP, REQ_ATOMIC_UMIN, REQ_ATOMIC_SMAX, REQ_ATOMIC_COMPARE};
  line_data_t prior;
  int unsigned writes;
  wait_init();
  dirty_line(line);
  prior = env.model.value(line);
  mark_snoops(line);
  mark_errors();
  writes = mem_aw_count;
  foreach (offsets[k]) begin
    line_t target = (k % 2) ? idle_line : line;
    addr_t addr = {target, offsets[k]};
    string what = $sformatf("%s at offset %0d", ops[k].name(), offsets[k]);
    txn = env.agents[1].inject_request(ops[k], addr, 0);
    wait_error_comp(txn, what);
    wait_reports(200);
    expect_report(what, ERR_MISALIGNED, 1, ADDR_EXACT, addr);
  end
  wait_cycles(100);
  if (mem_aw_count != writes) fail("misaligned atomics wrote memory");
  expect_snoops(line, '0, "misaligned atomics");
  foreach (env.agents[a]) begin
    if (env.agents[a].snoops_seen(idle_line) != 0)
      fail($sformatf("misaligned atomics: agent %0d snooped for an idle line", a));
  end
  expect_state(0, line, CS_M, "misaligned atomics");

  run_atomic(1, REQ_ATOMIC_SWAP, line, 1, 64'h99, '0, txn);
  expect_old(txn, line_word(prior, LineOffW'(8)), "aligned atomic after misaligned ones");
  finish_traffic();
  expect_no_report("traffic after misaligned atomics");
endtask

task run_atomic_test(string name, output bit found);
  found = 1;
  case (name)
    "atomic_dirty_owner": test_atomic_dirty_owner();
    "atomic_edges": test_atomic_edges();
    "atomic_states": test_atomic_states();
    "atomic_in_flight": test_atomic_in_flight();
    "atomic_counter_held": test_atomic_counter_held();
    "atomic_mem_error": test_atomic_mem_error();
    "atomic_misaligned": test_atomic_misaligned();
    "random_atomic", "random_atomic_bp", "random_atomic_err", "random_atomic_reset": begin
      atomic_pct = 15;
      test_random(name == "random_atomic_bp" || name == "random_atomic_reset",
                  name == "random_atomic_err", name == "random_atomic_reset");
      $display(
          "RESULT atomics completed %0d (applied at the write %0d, at CompData %0d, errors %0d)",
          atomic_ref.completed, atomic_ref.applied_at_write, atomic_ref.applied_at_data,
          atomic_ref.errors);
      if (atomic_ref.completed == 0) fail("random traffic completed no atomic");
      foreach (atomic_ops[k]) begin
        if (!atomic_ref.op_count.exists(atomic_ops[k]))
          fail($sformatf("random traffic completed no %s", atomic_ops[k].name()));
      end
    end
    default: found = 0;
  endcase
endtask
