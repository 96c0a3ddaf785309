// RetryAck, CreditGrant and granted resends counted per agent and class at the ports
class nhn_tb_retry_stats;
  int unsigned retries[NumAgents][NumClasses];
  int unsigned grants[NumAgents][NumClasses];
  int unsigned resends[NumAgents][NumClasses];
  longint unsigned owed_since[NumAgents][NumClasses][$];
  longint unsigned granted_at[NumAgents][NumClasses][$];
  longint unsigned last_grant[NumAgents][NumClasses];
  longint unsigned grant_of_resend[int][longint unsigned];
  int unsigned higher_at_retry[NumAgents][NumClasses][$];
  int unsigned higher_grants[NumClasses];
  int unsigned overtaken_max[NumClasses];
  longint unsigned wait_max[NumClasses];
  longint unsigned wait_sum[NumClasses];
  int unsigned wait_count[NumClasses];
  longint unsigned resend_max;
  int unsigned free_min;

  // grants to other agents while one agent of the class is owed
  int unsigned others_since[NumAgents][NumClasses];
  int unsigned others_max[NumClasses];

  // While a class owes grants, marks holds the cycle it started to owe and its grants since.
  // span_one is the longest gap between two marks, span_reserve the longest time over which
  // the class received fewer grants than its reservation.
  int unsigned reserve[NumClasses];
  int unsigned owed_total[NumClasses];
  longint unsigned marks[NumClasses][$];
  longint unsigned span_one[NumClasses];
  longint unsigned span_reserve[NumClasses];

  function void clear();
    foreach (retries[a, c]) begin
      retries[a][c] = 0;
      grants[a][c] = 0;
      resends[a][c] = 0;
      owed_since[a][c].delete();
      granted_at[a][c].delete();
      higher_at_retry[a][c].delete();
      others_since[a][c] = 0;
      last_grant[a][c] = 0;
    end
    grant_of_resend.delete();
    foreach (wait_max[c]) begin
      wait_max[c] = 0;
      wait_sum[c] = 0;
      wait_count[c] = 0;
      higher_grants[c] = 0;
      overtaken_max[c] = 0;
      others_max[c] = 0;
      owed_total[c] = 0;
      marks[c].delete();
      span_one[c] = 0;
      span_reserve[c] = 0;
    end
    resend_max = 0;
  endfunction

  // fewest free trackers since the last mark, sampled inside the home
  function void mark_free();
    free_min = NumTrackers;
  endfunction

  function void sample_free(int unsigned free);
    if (free < free_min) free_min = free;
  endfunction

  function void retry(int a, class_t c, longint unsigned cycle);
    retries[a][c]++;
    if (owed_since[a][c].size() == 0) others_since[a][c] = 0;
    owed_since[a][c].push_back(cycle);
    higher_at_retry[a][c].push_back(higher_grants[c]);
    if (owed_total[c] == 0) begin
      marks[c].delete();
      marks[c].push_back(cycle);
    end
    owed_total[c]++;
  endfunction

  // grants of one class reach an agent in the order of its RetryAcks
  function void grant(int a, class_t c, longint unsigned cycle);
    longint unsigned waited;
    int unsigned passed;
    if (owed_since[a][c].size() == 0) begin
      fail($sformatf("agent %0d: CreditGrant of class %0d with no grant owed", a, c));
      return;
    end
    grants[a][c]++;
    granted_at[a][c].push_back(cycle);

    // measured from the later of the RetryAck and the agent's previous grant of the class
    waited = cycle - owed_since[a][c][0];
    if (cycle - last_grant[a][c] < waited) waited = cycle - last_grant[a][c];
    void'(owed_since[a][c].pop_front());
    last_grant[a][c] = cycle;
    passed = higher_grants[c] - higher_at_retry[a][c].pop_front();
    if (passed > overtaken_max[c]) overtaken_max[c] = passed;
    if (verbose)
      $display("%0d agent %0d class %0d grant after %0d cycles, %0d higher grants passed", cycle, a,
               c, waited, passed);
    for (int lower = 0; lower < int'(c); lower++) higher_grants[lower]++;
    if (waited > wait_max[c]) wait_max[c] = waited;
    wait_sum[c] += waited;
    wait_count[c]++;

    // round robin over the agents owed a grant of the class
    foreach (others_since[b]) begin
      if (b == a || owed_since[b][c].size() == 0) continue;
      others_since[b][c]++;
      if (others_since[b][c] > others_max[c]) others_max[c] = others_since[b][c];
    end
    others_since[a][c] = 0;

    if (cycle - marks[c][$] > span_one[c]) span_one[c] = cycle - marks[c][$];
    if (reserve[c] > 0 && marks[c].size() >= reserve[c] &&
        cycle - marks[c][marks[c].size()-reserve[c]] > span_reserve[c])
      span_reserve[c] = cycle - marks[c][marks[c].size()-reserve[c]];
    marks[c].push_back(cycle);
    while (marks[c].size() > reserve[c] + 1) void'(marks[c].pop_front());
    owed_total[c]--;
    if (owed_total[c] == 0) marks[c].delete();
  endfunction

  function void resend(int a, class_t c, longint unsigned cycle);
    if (resends[a][c] >= grants[a][c] || granted_at[a][c].size() == 0) begin
      fail($sformatf("agent %0d: class %0d request resent with granted set and no grant", a, c));
      return;
    end
    resends[a][c]++;
    if (cycle - granted_at[a][c][0] > resend_max) resend_max = cycle - granted_at[a][c][0];
    grant_of_resend[a][cycle] = granted_at[a][c][0];
    void'(granted_at[a][c].pop_front());
  endfunction

  function longint unsigned oldest_owed(longint unsigned cycle);
    longint unsigned oldest = 0;
    foreach (owed_since[a, c]) begin
      if (owed_since[a][c].size() > 0 && cycle - owed_since[a][c][0] > oldest)
        oldest = cycle - owed_since[a][c][0];
    end
    return oldest;
  endfunction

  // once traffic is quiet every RetryAck has had its grant and its resend
  function void check_settled(string what);
    foreach (retries[a, c]) begin
      if (retries[a][c] != grants[a][c] || grants[a][c] != resends[a][c]) begin
        fail($sformatf("%s: agent %0d class %0d has %0d RetryAck, %0d CreditGrant, %0d resends",
                       what, a, c, retries[a][c], grants[a][c], resends[a][c]));
      end
    end
  endfunction

  function int unsigned class_retries(class_t c);
    int unsigned total = 0;
    foreach (retries[a]) total += retries[a][c];
    return total;
  endfunction
endclass
