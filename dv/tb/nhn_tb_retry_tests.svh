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
    "retry_aging_long": foreach (cfg.aging[c]) cfg.aging[c] = 200;
    default: ;
  endcase
  return cfg;
endfunction

// values other than the reset values need CLASS_RESERVE and AGING_THRESHOLD on APB
task program_retry(retry_cfg_t cfg);
  retry_cfg_t reset_values = retry_defaults();
  retry_cfg = cfg;
  if (cfg != reset_values) begin
    fail("CLASS_RESERVE and AGING_THRESHOLD cannot be written: the register unit is not built");
    finish_report();
  end
endtask

// Longest wait from RetryAck to CreditGrant for class c while the higher classes flood.
// A grant goes to the class once it has waited past its threshold, and the tracker it
// names frees within one tracker hold time, so the bound adds the two.
function longint unsigned retry_wait_bound(int c, int unsigned hold);
  return longint'(retry_cfg.aging[c]) + longint'(hold) + 64;
endfunction

int unsigned flood_depth;
int unsigned flood_class_of[NumAgents];
bit flood_mixed;
bit flood_on[NumAgents];
nhn_tb_txn flood_txns[$];

// every agent keeps flood_depth ReadShared misses to fresh lines outstanding
task flood_cycle();
  foreach (env.agents[a]) begin
    nhn_tb_agent agent = env.agents[a];
    class_t c;
    if (!flood_on[a] || agent.outstanding() + agent.commit_q.size() >= int'(flood_depth)) continue;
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
  wait_quiet(30000);
  wait_cycles(20);
endtask

// cycles a miss holds its tracker with the fixed memory, less the time to CompAck
function int unsigned tracker_hold();
  return mem_fixed_latency + 20;
endfunction

function void report_waits(string what);
  for (int c = 0; c < NumClasses; c++) begin
    $display("RESULT %s class %0d RetryAck %0d grant wait max %0d mean %0d", what, c,
             retry_stats.class_retries(c), retry_stats.wait_max[c],
             retry_stats.wait_count[c] ? retry_stats.wait_sum[c] / retry_stats.wait_count[c] : 0);
  end
endfunction

function void clear_waits();
  foreach (retry_stats.wait_max[c]) begin
    retry_stats.wait_max[c] = 0;
    retry_stats.wait_sum[c] = 0;
    retry_stats.wait_count[c] = 0;
    retry_stats.overtaken_max[c] = 0;
  end
endfunction

function void expect_waits(string what, bit classes[NumClasses]);
  for (int c = 0; c < NumClasses; c++) begin
    if (!classes[c]) continue;
    if (retry_stats.wait_count[c] == 0)
      fail($sformatf("%s: class %0d was never retried, so the case was not reached", what, c));
    else if (retry_stats.wait_max[c] > retry_wait_bound(c, tracker_hold()))
      fail($sformatf(
           "%s: class %0d waited %0d cycles for a grant, bound %0d",
           what,
           c,
           retry_stats.wait_max[c],
           retry_wait_bound(
               c, tracker_hold()
           )
           ));
  end
endfunction

// a grant still owed past the bound is a starving class, seen before the traffic stops
task watch_owed(int unsigned cycles, string what);
  longint unsigned limit = retry_wait_bound(0, tracker_hold());
  longint unsigned oldest = 0;
  for (int c = 1; c < NumClasses; c++)
    if (retry_wait_bound(c, tracker_hold()) > limit) limit = retry_wait_bound(c, tracker_hold());
  repeat (cycles) begin
    flood_cycle();
    if (retry_stats.oldest_owed(now) > oldest) oldest = retry_stats.oldest_owed(now);
    @(posedge vif.clk);
  end
  $display("RESULT %s: longest grant owed %0d cycles", what, oldest);
  if (oldest > limit)
    fail($sformatf("%s: a grant owed for %0d cycles, bound %0d", what, oldest, limit));
endtask

// A granted request finds its tracker held for it, or freeing within one hold time, and
// then takes one hold time to complete.
function void expect_resend_latency(string what);
  longint unsigned worst = 0;
  int unsigned resent = 0;
  foreach (flood_txns[k]) begin
    nhn_tb_txn txn = flood_txns[k];
    if (!txn.retried || !txn.done) continue;
    resent++;
    if (txn.done_cycle - txn.send_cycle > worst) worst = txn.done_cycle - txn.send_cycle;
  end
  $display("RESULT %s: %0d granted resends, longest resend to completion %0d cycles", what, resent,
           worst);
  if (worst > 2 * tracker_hold())
    fail($sformatf("%s: a granted request took %0d cycles to complete, bound %0d", what, worst,
                   2 * tracker_hold()));
endfunction

task retry_setup(string name);
  program_retry(retry_settings(name));
  mem_fixed = 1;
  stream_sets = SfSets;
  stream_tag_base = 500;
  flood_depth = (NumAgents > 4) ? 12 : 16;
  wait_init();
endtask

// far more requests than trackers, in all four classes from every agent
task test_retry_fair(string name);
  bit every[NumClasses] = '{1, 1, 1, 1};
  int unsigned done[NumClasses];
  retry_setup(name);
  flood_mixed = 1;
  foreach (flood_on[a]) flood_on[a] = 1;
  clear_waits();
  watch_owed(6000, "mixed classes");
  flood_stop();
  report_waits("mixed classes");
  expect_waits("mixed classes", every);
  expect_resend_latency("mixed classes");
  foreach (done[c]) done[c] = 0;
  foreach (flood_txns[k]) if (flood_txns[k].done) done[flood_txns[k].qos]++;
  foreach (done[c]) if (done[c] == 0) fail($sformatf("class %0d completed nothing", c));
  retry_stats.check_settled("mixed classes");
  mem_fixed = 0;
  finish_traffic();
endtask

// class 3 floods alone, then class 0 joins from one agent: the reservations take no
// tracker without demand, and class 0 is served while class 3 stays busy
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
    fail($sformatf(
         "class 3 alone: fewest free trackers %0d, expected the eviction reserve %0d",
         retry_stats.free_min,
         EvictReserve
         ));

  flood_on[0] = 1;
  flood_class_of[0] = 0;
  clear_waits();
  watch_owed(5000, "class 0 under a class 3 flood");
  foreach (flood_txns[k]) if (flood_txns[k].agent == 0 && flood_txns[k].done) low_done++;
  $display("RESULT class 0 under a class 3 flood: %0d done", low_done);
  if (low_done == 0) fail("class 0 under a class 3 flood completed nothing");
  flood_stop();
  report_waits("class 0 under a class 3 flood");
  expect_waits("class 0 under a class 3 flood", low_only);
  expect_resend_latency("class 0 under a class 3 flood");

  // With a reservation, class 3 cannot take the tracker that frees next while class 0 is
  // owed a grant. Two grants are allowed past, for those decided before the RetryAck.
  $display(
      "RESULT class 0 under a class 3 flood: at most %0d class 3 grants passed a class 0 grant",
      retry_stats.overtaken_max[0]);
  if (retry_cfg.reserve[0] > 0 && retry_stats.overtaken_max[0] > 2)
    fail($sformatf(
         "class 0 reservation did not bind under demand: %0d class 3 grants passed",
         retry_stats.overtaken_max[0]
         ));
  retry_stats.check_settled("class 0 under a class 3 flood");
  mem_fixed = 0;
  finish_traffic();
endtask

task run_retry_test(string name, output bit found);
  found = 1;
  case (name)
    "retry_fair", "retry_aging_short", "retry_aging_long": test_retry_fair(name);
    "retry_starve", "retry_reserve_zero", "retry_reserve_two": test_retry_starve(name);
    default: found = 0;
  endcase
endtask
