// RetryAck, CreditGrant and granted resends counted per agent and class at the ports
class nhn_tb_retry_stats;
  int unsigned retries[NumAgents][NumClasses];
  int unsigned grants[NumAgents][NumClasses];
  int unsigned resends[NumAgents][NumClasses];
  longint unsigned owed_since[NumAgents][NumClasses][$];
  int unsigned higher_at_retry[NumAgents][NumClasses][$];
  int unsigned higher_grants[NumClasses];
  int unsigned overtaken_max[NumClasses];
  longint unsigned wait_max[NumClasses];
  longint unsigned wait_sum[NumClasses];
  int unsigned wait_count[NumClasses];
  int unsigned free_min;

  function void clear();
    foreach (retries[a, c]) begin
      retries[a][c] = 0;
      grants[a][c]  = 0;
      resends[a][c] = 0;
      owed_since[a][c].delete();
      higher_at_retry[a][c].delete();
    end
    foreach (wait_max[c]) begin
      wait_max[c] = 0;
      wait_sum[c] = 0;
      wait_count[c] = 0;
      higher_grants[c] = 0;
      overtaken_max[c] = 0;
    end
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
    owed_since[a][c].push_back(cycle);
    higher_at_retry[a][c].push_back(higher_grants[c]);
  endfunction

  // grants of one class come in the order of the agent's RetryAcks
  function void grant(int a, class_t c, longint unsigned cycle);
    longint unsigned waited;
    if (owed_since[a][c].size() == 0) begin
      fail($sformatf("agent %0d: CreditGrant of class %0d with no grant owed", a, c));
      return;
    end
    grants[a][c]++;
    waited = cycle - owed_since[a][c].pop_front();
    if (higher_grants[c] - higher_at_retry[a][c][0] > overtaken_max[c])
      overtaken_max[c] = higher_grants[c] - higher_at_retry[a][c][0];
    if (verbose)
      $display(
          "%0d agent %0d class %0d grant after %0d cycles, %0d higher grants passed",
          cycle,
          a,
          c,
          waited,
          higher_grants[c] - higher_at_retry[a][c][0]
      );
    void'(higher_at_retry[a][c].pop_front());
    for (int lower = 0; lower < int'(c); lower++) higher_grants[lower]++;
    if (waited > wait_max[c]) wait_max[c] = waited;
    wait_sum[c] += waited;
    wait_count[c]++;
  endfunction

  function void resend(int a, class_t c);
    if (resends[a][c] >= grants[a][c])
      fail($sformatf("agent %0d: class %0d request resent with granted set and no grant", a, c));
    resends[a][c]++;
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
        fail($sformatf(
             "%s: agent %0d class %0d has %0d RetryAck, %0d CreditGrant, %0d resends",
             what,
             a,
             c,
             retries[a][c],
             grants[a][c],
             resends[a][c]
             ));
      end
    end
  endfunction

  function int unsigned class_retries(class_t c);
    int unsigned total = 0;
    foreach (retries[a]) total += retries[a][c];
    return total;
  endfunction
endclass
