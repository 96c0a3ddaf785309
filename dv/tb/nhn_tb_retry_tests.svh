// class reservations and aging thresholds of a retry test
typedef struct {
  int unsigned reserve[NumClasses];
  int unsigned aging[NumClasses];
} retry_cfg_t;

retry_cfg_t retry_cfg;

function retry_cfg_t retry_defaults();
  retry_cfg_t cfg;
  foreach (cfg.reserve[c]) begin
    cfg.reserve[c] = ClassReserveDefault;
    cfg.aging[c]   = 64;
  end
  return cfg;
endfunction

function retry_cfg_t retry_settings(string name);
  retry_cfg_t cfg = retry_defaults();
  case (name)
    "retry_reserve_zero": foreach (cfg.reserve[c]) cfg.reserve[c] = 0;
    "retry_reserve_two": foreach (cfg.reserve[c]) cfg.reserve[c] = 2;
    "retry_aging_short": foreach (cfg.aging[c]) cfg.aging[c] = 16;
    "retry_aging_long", "retry_starve_aging_long": foreach (cfg.aging[c]) cfg.aging[c] = 200;
    default: ;
  endcase
  return cfg;
endfunction

// values other than the reset values are written over APB and read back
task program_retry(retry_cfg_t cfg);
  retry_cfg_t reset_values = retry_defaults();
  apb_data_t reserve_word = '0;
  apb_data_t aging_word = '0;
  retry_cfg = cfg;
  foreach (cfg.reserve[c]) begin
    retry_stats.reserve[c] = cfg.reserve[c];
    reserve_word[8*c+:8] = 8'(cfg.reserve[c]);
    aging_word[8*c+:8] = 8'(cfg.aging[c]);
  end
  if (cfg == reset_values) return;
  apb_write(RegClassReserve, reserve_word);
  apb_write(RegAgingThreshold, aging_word);
  apb_expect(RegClassReserve, reserve_word, '1, "CLASS_RESERVE");
  apb_expect(RegAgingThreshold, aging_word, '1, "AGING_THRESHOLD");
endtask

int unsigned flood_depth;
int unsigned flood_class_of[NumAgents];
bit flood_mixed;
bit flood_on[NumAgents];
nhn_tb_txn flood_txns[$];

// Every agent keeps flood_depth ReadShared misses to fresh lines outstanding. With
// flood_prompt set, a new request waits while the agent holds an unused grant or an unsent
// request, so that resends go out first.
bit flood_prompt;

task flood_cycle();
  foreach (env.agents[a]) begin
    nhn_tb_agent agent = env.agents[a];
    class_t c;
    bit held = agent.wire_q.size() > 0;
    foreach (agent.grants[k]) if (agent.grants[k] > 0) held = 1;
    if (!flood_on[a] || agent.outstanding() + agent.commit_q.size() >= int'(flood_depth) ||
        (flood_prompt && held))
      continue;
    c = flood_mixed ? class_t'($urandom % NumClasses) : class_t'(flood_class_of[a]);
    flood_txns.push_back(agent.request(REQ_READ_SHARED, stream_line(a), c));
  end
endtask

task flood(int unsigned cycles);
  repeat (cycles) begin
    flood_cycle();
    @(posedge vif.clk);
  end
endtask

task flood_stop();
  foreach (flood_on[a]) flood_on[a] = 0;
  wait_quiet(60000);
  wait_cycles(20);
endtask

// the CompAck that ends a read, which leaves after its CompData
function longint unsigned ack_cycle(nhn_tb_txn txn);
  foreach (env.agents[txn.agent].rspi_log[k]) begin
    rspi_rec_t rec = env.agents[txn.agent].rspi_log[k];
    if (rec.cycle >= txn.done_cycle && rec.flit.opcode == RSPI_COMP_ACK && rec.flit.trk == txn.trk)
      return rec.cycle;
  end
  return 0;
endfunction

// the grant bound of the specification, from the run's H and S
longint unsigned hold_max;
longint unsigned bound_hs;

function void measure_hold();
  hold_max = 0;
  foreach (flood_txns[k]) begin
    nhn_tb_txn txn = flood_txns[k];
    longint unsigned ack;
    if (!txn.done) continue;
    ack = ack_cycle(txn);
    if (ack == 0) fail($sformatf("agent %0d txn %0d: no CompAck found", txn.agent, txn.id));
    else if (ack - txn.send_cycle > hold_max) hold_max = ack - txn.send_cycle;
  end
  bound_hs = hold_max + retry_stats.resend_max;
  $display("RESULT retry H %0d S %0d", hold_max, retry_stats.resend_max);
endfunction

// G and B of the specification for class c
function longint unsigned class_bound(int c);
  return retry_cfg.aging[c] + 2 * bound_hs;
endfunction

function longint unsigned grant_bound(int c);
  longint unsigned aged = NumAgents * class_bound(c);
  longint unsigned reserved;
  if (retry_cfg.reserve[c] == 0) return aged;
  reserved = 2 * ((NumAgents + retry_cfg.reserve[c] - 1) / retry_cfg.reserve[c]) * bound_hs;
  return (reserved < aged) ? reserved : aged;
endfunction

// Every rule of the grant bound, for the classes the case retried. H and S are those of the
// run unless given.
function void expect_bound(string what, bit classes[NumClasses], longint unsigned hold = 0,
                           longint unsigned resend = 0);
  longint unsigned worst[NumClasses];
  longint unsigned done_bound;
  string done_note = "";
  bit given = hold != 0;
  measure_hold();
  done_bound = given ? resend + 2 * hold : retry_stats.resend_max + 2 * hold_max;
  if (!given) done_note = " unchecked";
  if (given) begin
    bound_hs = hold + resend;
    $display("RESULT %s bound from H %0d S %0d", what, hold, resend);
  end
  foreach (worst[c]) worst[c] = 0;
  foreach (flood_txns[k]) begin
    nhn_tb_txn txn = flood_txns[k];
    longint unsigned granted;
    if (!txn.retried || !txn.done) continue;
    if (!retry_stats.grant_of_resend.exists(txn.agent) ||
        !retry_stats.grant_of_resend[txn.agent].exists(txn.send_cycle)) begin
      fail($sformatf("agent %0d txn %0d: resend without a matching CreditGrant", txn.agent, txn.id));
      continue;
    end
    granted = retry_stats.grant_of_resend[txn.agent][txn.send_cycle];
    if (ack_cycle(txn) - granted > worst[txn.qos]) worst[txn.qos] = ack_cycle(txn) - granted;
  end
  // A granted request completes within S + H of its CreditGrant by the definitions of S and
  // H, since H includes the time it waits in its slot, so the S + 2H rule is judged only
  // against a given H and S.
  for (int c = 0; c < NumClasses; c++) begin
    $display(
        "RESULT %s class %0d RetryAck %0d grant wait max %0d mean %0d bound %0d, done after CreditGrant max %0d bound %0d%s, class gap %0d bound %0d, reservation span %0d bound %0d, other agents first %0d",
        what, c, retry_stats.class_retries(c), retry_stats.wait_max[c],
        retry_stats.wait_count[c] ? retry_stats.wait_sum[c] / retry_stats.wait_count[c] : 0,
        grant_bound(c), worst[c], done_bound, done_note, retry_stats.span_one[c],
        class_bound(c), retry_stats.span_reserve[c], 2 * bound_hs, retry_stats.others_max[c]);
    if (!classes[c]) continue;
    if (retry_stats.wait_count[c] == 0)
      fail($sformatf("%s: class %0d was never retried, so the case was not reached", what, c));
    if (given && worst[c] > done_bound)
      fail($sformatf("%s: a class %0d granted request completed %0d cycles after its CreditGrant, bound %0d",
                     what, c, worst[c], done_bound));
    if (retry_stats.wait_max[c] > grant_bound(c))
      fail($sformatf("%s: class %0d waited %0d cycles for a grant, bound %0d", what, c,
                     retry_stats.wait_max[c], grant_bound(c)));
    if (retry_stats.others_max[c] > NumAgents - 1)
      fail($sformatf("%s: %0d class %0d grants went to other agents while one was owed", what,
                     retry_stats.others_max[c], c));
    if (retry_stats.span_one[c] > class_bound(c))
      fail($sformatf("%s: class %0d owed a grant for %0d cycles without one, bound %0d", what, c,
                     retry_stats.span_one[c], class_bound(c)));
    if (retry_cfg.reserve[c] > 0 && retry_stats.span_reserve[c] > 2 * bound_hs)
      fail($sformatf("%s: class %0d received fewer than %0d grants in %0d cycles, bound %0d", what,
                     c, retry_cfg.reserve[c], retry_stats.span_reserve[c], 2 * bound_hs));
  end
endfunction

task retry_setup(string name);
  retry_stats.mark_free();
  mem_fixed = 1;
  stream_sets = SfSets;
  stream_tag_base = 500;
  flood_depth = (NumAgents > 4) ? 12 : 16;
  flood_prompt = name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_prompt";
  wait_init();
  program_retry(retry_settings(name));
endtask

// far more requests than trackers, in all four classes from every agent
task test_retry_fair(string name);
  bit every[NumClasses] = '{1, 1, 1, 1};
  int unsigned done[NumClasses];
  retry_setup(name);
  flood_mixed = 1;
  foreach (flood_on[a]) flood_on[a] = 1;
  flood(6000);
  flood_stop();
  expect_bound("mixed classes", every);
  foreach (done[c]) done[c] = 0;
  foreach (flood_txns[k]) if (flood_txns[k].done) done[flood_txns[k].qos]++;
  foreach (done[c]) if (done[c] == 0) fail($sformatf("class %0d completed nothing", c));
  retry_stats.check_settled("mixed classes");
  mem_fixed = 0;
  finish_traffic();
endtask

// class 3 floods alone, then class 0 joins from one agent: a class busy alone holds every
// tracker outside the eviction reserve, and class 0 is served while class 3 stays busy
task test_retry_starve(string name);
  bit low_only[NumClasses] = '{1, 0, 0, 0};
  int unsigned low_done = 0;
  retry_setup(name);
  flood_mixed = 0;
  foreach (flood_on[a]) begin
    flood_on[a] = 1;
    flood_class_of[a] = 3;
  end
  flood_on[0] = 0;
  flood(1500);
  retry_stats.mark_free();
  flood(2000);
  $display("RESULT class 3 alone: fewest free trackers %0d", retry_stats.free_min);
  if (retry_stats.class_retries(3) == 0) fail("class 3 alone: no RetryAck, so no contention");
  if (retry_stats.free_min != EvictReserve)
    fail($sformatf("class 3 alone: fewest free trackers %0d, expected the eviction reserve %0d",
                   retry_stats.free_min, EvictReserve));

  flood_on[0] = 1;
  flood_class_of[0] = 0;
  flood(5000);
  foreach (flood_txns[k]) if (flood_txns[k].agent == 0 && flood_txns[k].done) low_done++;
  $display("RESULT class 0 under a class 3 flood: %0d done, at most %0d class 3 grants passed one",
           low_done, retry_stats.overtaken_max[0]);
  if (low_done == 0) fail("class 0 under a class 3 flood completed nothing");
  flood_stop();
  expect_bound("class 0 under a class 3 flood", low_only);
  retry_stats.check_settled("class 0 under a class 3 flood");
  mem_fixed = 0;
  finish_traffic();
endtask

// An Evict that must chain while every tracker is busy is bounced and retried. Its granted
// resend finds every tracker still busy, so it is bounced again and stays in its slot without
// a second RetryAck, and it completes once trackers free. The evictions of EvictReserve misses
// into full sets, held by their holder, take the eviction reserve.
task test_evict_grant_bounce_full();
  int evicter = 3;
  int pinner = 2;
  int filler = 1;
  int requester = 0;
  int unsigned pin_count = NumTrackers - 2 * EvictReserve;
  int unsigned bounced;
  int unsigned waited = 0;
  line_t line = line_at(70, 40);
  nhn_tb_txn pins[$];
  nhn_tb_txn misses[$];
  nhn_tb_txn evict;
  nhn_tb_txn txn;
  wait_init();
  run(evicter, REQ_READ_SHARED, line, txn);
  for (int unsigned set = 0; set < EvictReserve; set++) begin
    for (int way = 0; way < SfWays; way++)
      void'(issue(filler, REQ_READ_SHARED, line_at(80 + set, 41 + way)));
  end
  wait_quiet(20000);

  // trackers held by CompAcks, the first on the Evict's line
  env.agents[filler].hold_snp = 1;
  env.agents[pinner].hold_ack = 1;
  env.agents[requester].hold_ack = 1;
  pins.push_back(issue(pinner, REQ_READ_SHARED, line));
  for (int k = 1; k < int'(pin_count); k++)
    pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(1400 + k, 40)));
  foreach (pins[k]) wait_done(pins[k]);
  for (int unsigned set = 0; set < EvictReserve; set++) begin
    misses.push_back(issue(requester, REQ_READ_SHARED, line_at(80 + set, 41 + SfWays)));
    wait_done(misses[set]);
  end
  retry_stats.mark_free();
  wait_cycles(20);
  if (retry_stats.free_min != 0)
    fail($sformatf("setup: %0d trackers free, expected none", retry_stats.free_min));
  foreach (pins[k]) if (pins[k].retried) fail($sformatf("setup: pin %0d was retried", k));
  foreach (misses[k]) if (misses[k].retried) fail($sformatf("setup: miss %0d was retried", k));

  // refused once, then bounced again with its grant
  evict = issue(evicter, REQ_EVICT, line);
  while (!(evict.granted && evict.sent)) begin
    if (waited++ > 3000) begin
      fail("the Evict was not retried and resent with a grant");
      finish_report();
    end
    @(posedge vif.clk);
  end
  bounced = stat_evict_bounce[evicter];
  wait_cycles(200);
  if (stat_evict_bounce[evicter] == bounced)
    fail("case not reached: the granted Evict was not bounced again");
  if (evict.done) fail("the granted Evict completed while its line's tracker was held");

  // the evictions end first, so the Evict chains behind the held read
  env.agents[filler].hold_snp = 0;
  wait_cycles(300);
  if (evict.done) fail("the granted Evict completed before the read of its line");
  foreach (env.agents[a]) env.agents[a].hold_ack = 0;
  wait_done(evict);
  expect_state(evicter, line, CS_I, "after the granted Evict");
  foreach (pins[k]) wait_done(pins[k]);
  foreach (misses[k]) wait_done(misses[k]);
  wait_quiet(20000);
  foreach (env.agents[a]) env.agents[a].ack_release.delete();
  finish_traffic();
endtask

// Every tracker outside the eviction reserve is held by a class 2 read of the pinner that
// waits only for its CompAck.
task pin_trackers(int pinner, int unsigned tag, output nhn_tb_txn pins[$]);
  env.agents[pinner].hold_ack = 1;
  for (int k = 0; k < int'(NumTrackers - EvictReserve); k++)
    pins.push_back(issue(pinner, REQ_READ_SHARED, line_at(1500 + k, tag), class_t'(2)));
  foreach (pins[k]) wait_done(pins[k]);
  retry_stats.mark_free();
  wait_cycles(20);
  if (retry_stats.free_min != EvictReserve)
    fail($sformatf("setup: %0d trackers free, expected the eviction reserve %0d",
                   retry_stats.free_min, EvictReserve));
  foreach (pins[k]) if (pins[k].retried) fail($sformatf("setup: pin %0d was retried", k));
endtask

// Every tracker outside the eviction reserve waits only for its CompAck and class 0 reserves
// one. A request of each class is refused, class 0 from the last agent so that its RetryAck is
// not first. While class 0 waits with no tracker, a draining tracker may back a grant of
// another class only if a free tracker covers class 0, and none is free.
task test_retry_drain_reserve();
  retry_cfg_t cfg = retry_defaults();
  int pinner = 2;
  int unsigned waited = 0;
  bit all_granted = 0;
  longint unsigned first_sent[NumClasses];
  longint unsigned grant_cycle[NumClasses];
  nhn_tb_txn pins[$];
  nhn_tb_txn refused[NumClasses];
  nhn_tb_txn first;
  foreach (cfg.reserve[c]) cfg.reserve[c] = (c == 0) ? 1 : 0;
  retry_stats.mark_free();
  wait_init();
  program_retry(cfg);

  pin_trackers(pinner, 42, pins);

  // one request per class, all in the same cycle
  foreach (refused[c])
    refused[c] = issue(NumAgents - 1 - c, REQ_READ_SHARED, line_at(1600 + c, 42), class_t'(c));
  foreach (first_sent[c]) first_sent[c] = 0;
  while (!all_granted) begin
    if (waited++ > 3000) begin
      fail("the refused requests were not all retried and resent with a grant");
      finish_report();
    end
    @(posedge vif.clk);
    all_granted = 1;
    foreach (refused[c]) begin
      if (refused[c].sent && first_sent[c] == 0) first_sent[c] = refused[c].send_cycle;
      if (!(refused[c].granted && refused[c].sent)) all_granted = 0;
    end
  end
  wait_cycles(20);
  foreach (refused[c]) begin
    if (!refused[c].retried) fail($sformatf("class %0d request was not refused", c));
    if (refused[c].done) fail($sformatf("class %0d request completed before a tracker freed", c));
    grant_cycle[c] = 0;
    if (!retry_stats.grant_of_resend.exists(NumAgents - 1 - c) ||
        !retry_stats.grant_of_resend[NumAgents-1-c].exists(refused[c].send_cycle))
      fail($sformatf("class %0d request: resend without a matching CreditGrant", c));
    else grant_cycle[c] = retry_stats.grant_of_resend[NumAgents-1-c][refused[c].send_cycle];
  end
  $display("RESULT drained trackers: class 0 sent in cycle %0d, CreditGrant cycles %0d %0d %0d %0d",
           first_sent[0], grant_cycle[0], grant_cycle[1], grant_cycle[2], grant_cycle[3]);
  for (int c = 1; c < NumClasses; c++) begin
    if (grant_cycle[c] < grant_cycle[0] && first_sent[0] < grant_cycle[c])
      fail($sformatf("class %0d granted in cycle %0d, before class 0 in cycle %0d, while class 0 was below its reservation with no free tracker",
                     c, grant_cycle[c], grant_cycle[0]));
  end

  // one tracker frees
  env.agents[pinner].ack_release[pins[0].trk] = now + 1;
  waited = 0;
  while (first == null) begin
    if (waited++ > 3000) begin
      fail("no granted request completed after a tracker freed");
      finish_report();
    end
    @(posedge vif.clk);
    foreach (refused[c]) if (first == null && refused[c].done) first = refused[c];
  end
  $display("RESULT drained trackers: class %0d took the first freed tracker", first.qos);

  env.agents[pinner].hold_ack = 0;
  foreach (pins[k]) wait_done(pins[k]);
  foreach (refused[c]) wait_done(refused[c]);
  wait_quiet(20000);
  foreach (env.agents[a]) env.agents[a].ack_release.delete();
  finish_traffic();
endtask

// CreditGrants of the given classes seen so far
function int unsigned class_grants(bit classes[NumClasses]);
  int unsigned total = 0;
  foreach (retry_stats.grants[a, c]) if (classes[c]) total += retry_stats.grants[a][c];
  return total;
endfunction

// Every tracker outside the eviction reserve is held by class 2 and waits only for its
// CompAck, and classes 0, 1 and 3 are refused with their default reservation of one unmet.
// With three classes short and no tracker spare they are served in turn. The draining
// trackers outnumber the grants held, so the class whose turn it is is granted at once and
// the turn passes in class order, and the last short class is granted by the reservation
// rule. Each class receives exactly one grant, in class order from wherever the turn stood,
// before any pin frees.
typedef struct {
  int qos;
  longint unsigned cycle;
} class_grant_t;

task test_retry_reserve_classes();
  int pinner = 2;
  int short_agent[3] = '{3, 1, 0};
  int short_class[3] = '{0, 1, 3};
  bit every[NumClasses] = '{1, 1, 1, 1};
  int unsigned waited = 0;
  bit all_refused = 0;
  class_grant_t order[$];
  string seen = "";
  nhn_tb_txn pins[$];
  nhn_tb_txn refused[3];
  wait_init();
  program_retry(retry_defaults());

  pin_trackers(pinner, 43, pins);

  // three short classes refused in the same cycle
  for (int k = 0; k < 3; k++)
    refused[k] = issue(short_agent[k], REQ_READ_SHARED, line_at(1600 + k, 43),
                       class_t'(short_class[k]));
  while (!all_refused) begin
    if (waited++ > 3000) begin
      fail("the requests of classes 0, 1 and 3 were not all refused");
      finish_report();
    end
    @(posedge vif.clk);
    all_refused = 1;
    foreach (refused[k]) if (!refused[k].retried) all_refused = 0;
  end
  wait_cycles(200);

  // one grant per class, in class order
  for (int k = 0; k < 3; k++) begin
    int a = short_agent[k];
    int c = short_class[k];
    if (retry_stats.grants[a][c] != 1) begin
      fail($sformatf("class %0d received %0d CreditGrants while every tracker was held, expected one in its turn",
                     c, retry_stats.grants[a][c]));
      continue;
    end
    order.push_back('{c, retry_stats.last_grant[a][c]});
  end
  order.sort(grant) with (grant.cycle);
  foreach (order[n])
    seen = {seen, (n == 0) ? "" : ", ", $sformatf("%0d in %0d", order[n].qos, order[n].cycle)};
  $display("RESULT reserve classes: CreditGrants by class and cycle %s, %0d in all", seen,
           class_grants(every));
  if (class_grants(every) != 3)
    fail($sformatf("%0d CreditGrants while every tracker was held, expected one to each of classes 0, 1 and 3",
                   class_grants(every)));
  for (int n = 1; n < order.size(); n++) begin
    int expected = short_class[0];
    foreach (short_class[k]) if (short_class[k] == order[n-1].qos) expected = short_class[(k + 1) % 3];
    if (order[n].cycle == order[n-1].cycle || order[n].qos != expected)
      fail($sformatf("class %0d granted in cycle %0d after class %0d in cycle %0d, expected class %0d next in class order",
                     order[n].qos, order[n].cycle, order[n-1].qos, order[n-1].cycle, expected));
  end

  // the pins free, and each refused request completes with its grant
  env.agents[pinner].hold_ack = 0;
  foreach (pins[k]) wait_done(pins[k]);
  foreach (refused[k]) wait_done(refused[k]);
  wait_quiet(20000);
  foreach (refused[k])
    if (!refused[k].granted) fail($sformatf("class %0d request completed without a grant", refused[k].qos));
  retry_stats.check_settled("reserve classes");
  foreach (env.agents[a]) env.agents[a].ack_release.delete();
  finish_traffic();
endtask

task run_retry_test(string name, output bit found);
  found = 1;
  case (name)
    "retry_fair", "retry_fair_prompt", "retry_aging_short", "retry_aging_long":
    test_retry_fair(name);
    "retry_starve", "retry_starve_prompt", "retry_reserve_zero", "retry_reserve_two",
        "retry_starve_aging_long":
    test_retry_starve(name);
    "evict_grant_bounce_full": test_evict_grant_bounce_full();
    "retry_drain_reserve": test_retry_drain_reserve();
    "retry_reserve_classes": test_retry_reserve_classes();
    default: found = 0;
  endcase
endtask
