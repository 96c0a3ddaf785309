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
  bit granted_now[NumAgents][NumClasses];
  longint unsigned owed_from[NumAgents][NumClasses];

  // The round robin bound is checked in every test for an agent that sank its RSP_OUT
  // traffic while it was owed. An agent that stalls RSP_OUT marks its current wait.
  bit withheld[NumAgents][NumClasses];
  bit passed_now[NumAgents][NumClasses];

  // requests last sent with granted set, by agent and txn_id
  bit sent_granted[NumAgents][int];
  bit trace;

  // Port view of the class reservations. Every accepted request that was not retried is
  // taken to hold a tracker of its class from the REQ until EndMargin cycles after its end,
  // which bounds each class's holding from above. Reads whose CompData or Comp has gone out
  // and whose CompAck has not come back certainly hold a tracker, which bounds the free
  // trackers from above.
  typedef struct {
    class_t          qos;
    req_op_e         op;
    int              trk;
    longint unsigned sent;
    longint unsigned ended;
  } live_req_t;
  localparam longint unsigned EndMargin = 256;
  live_req_t live_reqs[NumAgents][int];
  int unsigned class_reserve[NumClasses];
  int unsigned grants_now[NumClasses];

  // CreditGrant cycles of each class over the last TurnLag cycles
  localparam longint unsigned TurnLag = 3;
  longint unsigned recent_grants[NumClasses][$];

  // CLASS_RESERVE as written over APB, with the lower of the old and new values used until
  // the new one has surely taken effect
  int unsigned reserve_next[NumClasses];
  longint unsigned reserve_at;

  // I/O bursts of each class in flight, each counted as the lines it can cover
  int unsigned io_lines[NumClasses];

  // AGING_THRESHOLD as written over APB, with the old value kept until the new one has
  // surely taken effect
  int unsigned aging[NumClasses];
  int unsigned aging_old[NumClasses];
  longint unsigned aging_at;

  // Every wait for a CreditGrant is kept with what decides its bound: whether an I/O burst of
  // its class was in flight, the highest T and lowest R in force, and whether the agent
  // stalled its RSP_OUT traffic. hold_run and resend_run are H and S of the whole run,
  // measured at the ports from above.
  typedef enum {
    WAIT_GRANTED,
    WAIT_CUT,
    WAIT_OPEN
  } wait_end_e;
  typedef struct {
    int              agent;
    class_t          qos;
    longint unsigned start;
    longint unsigned length;
    wait_end_e       ending;
    bit              io;
    bit              withheld;
    int unsigned     aging;
    int unsigned     reserve;
  } grant_wait_t;
  grant_wait_t waits[$];
  bit wait_io[NumAgents][NumClasses];
  int unsigned wait_aging[NumAgents][NumClasses];
  int unsigned wait_reserve[NumAgents][NumClasses];
  longint unsigned hold_run;
  longint unsigned resend_run;

  // While a class owes grants, marks holds the cycle it started to owe and its grants since.
  // span_one is the longest gap between two marks, span_reserve the longest time over which
  // the class received fewer grants than its reservation.
  int unsigned reserve[NumClasses];
  int unsigned owed_total[NumClasses];
  longint unsigned marks[NumClasses][$];
  longint unsigned span_one[NumClasses];
  longint unsigned span_reserve[NumClasses];

  function void clear();
    close_waits(WAIT_CUT, now);
    foreach (retries[a, c]) begin
      retries[a][c] = 0;
      grants[a][c] = 0;
      resends[a][c] = 0;
      owed_since[a][c].delete();
      granted_at[a][c].delete();
      higher_at_retry[a][c].delete();
      others_since[a][c] = 0;
      granted_now[a][c] = 0;
      withheld[a][c] = 0;
      last_grant[a][c] = 0;
      owed_from[a][c] = 0;
    end
    foreach (sent_granted[a]) sent_granted[a].delete();
    foreach (live_reqs[a]) live_reqs[a].delete();
    foreach (recent_grants[c]) recent_grants[c].delete();
    foreach (class_reserve[c]) begin
      class_reserve[c] = ClassReserveDefault;
      aging[c] = nhn_ctrl_pkg::AgingDefault;
      io_lines[c] = 0;
    end
    reserve_at = 0;
    aging_at = 0;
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

  // a request resent with a grant is never refused again
  function void retry(int a, class_t c, longint unsigned cycle, int txn);
    if (sent_granted[a].exists(txn) && sent_granted[a][txn])
      fail($sformatf("agent %0d: RetryAck in cycle %0d for txn %0d, which was sent with granted set",
                     a, cycle, txn));
    live_reqs[a].delete(txn);
    retries[a][c]++;
    if (owed_since[a][c].size() == 0) begin
      others_since[a][c] = 0;
      withheld[a][c] = 0;
      owed_from[a][c] = cycle;
      wait_begin(a, c);
    end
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
    wait_fold(a, c);
    keep_wait(a, c, cycle - waited, waited, WAIT_GRANTED);

    // Round robin over the agents owed a grant of the class. Grants of one cycle do not
    // count against each other, and the count is judged at the end of the cycle.
    // A CreditGrant leaves two cycles after its choice, so one that leaves in the cycle after an
    // agent's RetryAck was chosen before that agent was owed and does not count against it.
    foreach (others_since[b]) begin
      if (b == a || owed_since[b][c].size() == 0 || granted_now[b][c]) continue;
      if (cycle <= owed_from[b][c] + 1) continue;
      others_since[b][c]++;
      passed_now[b][c] = 1;
    end
    granted_now[a][c] = 1;
    grants_now[c]++;
    recent_grants[c].push_back(cycle);

    if (cycle - marks[c][$] > span_one[c]) span_one[c] = cycle - marks[c][$];
    if (reserve[c] > 0 && marks[c].size() >= reserve[c] &&
        cycle - marks[c][marks[c].size()-reserve[c]] > span_reserve[c])
      span_reserve[c] = cycle - marks[c][marks[c].size()-reserve[c]];
    marks[c].push_back(cycle);
    while (marks[c].size() > reserve[c] + 1) void'(marks[c].pop_front());
    owed_total[c]--;
    if (owed_total[c] == 0) marks[c].delete();
  endfunction

  function void cycle_begin(longint unsigned cycle);
    foreach (granted_now[a, c]) begin
      granted_now[a][c] = 0;
      passed_now[a][c] = 0;
    end
    foreach (grants_now[c]) grants_now[c] = 0;
  endfunction

  function void cycle_end(longint unsigned cycle);
    bit any = 0;
    check_reserve(cycle);
    foreach (granted_now[a, c]) begin
      if (granted_now[a][c]) begin
        others_since[a][c] = 0;
        withheld[a][c] = 0;
        wait_begin(a, c);
        any = 1;
      end
    end
    foreach (owed_since[a, c]) if (owed_since[a][c].size() > 0) wait_fold(a, c);
    foreach (others_since[a, c]) begin
      if (owed_since[a][c].size() == 0) continue;
      if (others_since[a][c] > others_max[c]) others_max[c] = others_since[a][c];
      if (trace && any && others_since[a][c] > 0)
        $display("GRANT %0d agent %0d class %0d owed, %0d grants to other agents since its wait began",
                 cycle, a, c, others_since[a][c]);
      if (!passed_now[a][c] || withheld[a][c] || others_since[a][c] != NumAgents) continue;
      fail($sformatf("agent %0d: %0d class %0d CreditGrants to other agents by cycle %0d while it was owed one, bound %0d",
                     a, NumAgents, c, cycle, NumAgents - 1));
    end
  endfunction

  // an agent that stalls its RSP_OUT sink or credits loses the bound for its current waits
  function void rspo_withheld(int a);
    for (int c = 0; c < NumClasses; c++) if (owed_since[a][c].size() > 0) withheld[a][c] = 1;
  endfunction

  function void request(int a, int txn, bit granted, class_t c, req_op_e op,
                        longint unsigned cycle);
    live_req_t req;
    sent_granted[a][txn] = granted;
    req.qos = c;
    req.op = op;
    req.trk = -1;
    req.sent = cycle;
    req.ended = 0;
    live_reqs[a][txn] = req;
  endfunction

  // responses that name a live request's tracker or end it
  function void response(int a, int txn, int trk, rspo_op_e kind, bit data, bit err,
                         longint unsigned cycle);
    req_op_e op;
    bit ends;
    if (!live_reqs[a].exists(txn) || live_reqs[a][txn].ended != 0) return;
    op = live_reqs[a][txn].op;
    live_reqs[a][txn].trk = trk;
    if (data) ends = err || !is_read(op);
    else if (kind == RSPO_COMP) ends = err || !is_read(op);
    else ends = err;
    if (ends) end_hold(a, txn, cycle);
  endfunction

  // A line operation holds its tracker within its burst, from the AR or AW handshake to the
  // last R beat or the B.
  function void io_hold(longint unsigned cycles);
    if (cycles > hold_run) hold_run = cycles;
  endfunction

  function void end_hold(int a, int txn, longint unsigned cycle);
    live_reqs[a][txn].ended = cycle;
    if (cycle - live_reqs[a][txn].sent > hold_run) hold_run = cycle - live_reqs[a][txn].sent;
  endfunction

  // a CompAck ends a read, and copy-back data or its cancel ends a write-back
  function void tracker_end(int a, int trk, bit ack, longint unsigned cycle);
    foreach (live_reqs[a][txn]) begin
      live_req_t req = live_reqs[a][txn];
      if (req.trk != trk || req.ended != 0) continue;
      if (ack ? !is_read(req.op) : !(req.op inside {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL}))
        continue;
      end_hold(a, txn, cycle);
      return;
    end
  endfunction

  static function bit is_read(req_op_e op);
    return op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
  endfunction

  function void write_reserve(logic [31:0] data, logic [3:0] strobe, longint unsigned cycle);
    foreach (reserve_next[c]) begin
      reserve_next[c] = strobe[c] ? int'(data[8*c+:8]) : class_reserve[c];
      if (reserve_next[c] < class_reserve[c]) class_reserve[c] = reserve_next[c];
    end
    reserve_at = cycle + 2;
  endfunction

  function void reserve_tick(longint unsigned cycle);
    if (reserve_at != 0 && cycle >= reserve_at) begin
      class_reserve = reserve_next;
      reserve_at = 0;
    end
    if (aging_at != 0 && cycle >= aging_at) aging_at = 0;
  endfunction

  function void write_aging(logic [31:0] data, logic [3:0] strobe, longint unsigned cycle);
    foreach (aging[c]) begin
      if (aging_at == 0 || aging[c] > aging_old[c]) aging_old[c] = aging[c];
      if (strobe[c]) aging[c] = int'(data[8*c+:8]);
    end
    aging_at = cycle + 2;
  endfunction

  function int unsigned aging_in_force(class_t c);
    return (aging_at != 0 && aging_old[c] > aging[c]) ? aging_old[c] : aging[c];
  endfunction

  // While a class owes a grant and holds fewer trackers than its reservation, a grant to
  // another class must leave that shortfall to free trackers beyond the eviction reserve.
  // Every term is bounded so that the check errs toward passing. A class that may have been
  // short within the turn lag may have had the turn, which lets it be granted against the
  // eviction reserve alone, so its grants are not judged.
  function void check_reserve(longint unsigned cycle);
    int unsigned held_most[NumClasses];
    int held_least[NumClasses];
    int unsigned owed[NumClasses];
    int unsigned short_least[NumClasses];
    int unsigned certain = 0;
    int free_most;
    bit any = 0;
    foreach (grants_now[c]) if (grants_now[c] > 0) any = 1;
    if (!any) return;

    foreach (held_most[c]) begin
      held_most[c] = 0;
      held_least[c] = 0;
      owed[c] = 0;
      while (recent_grants[c].size() > 0 && recent_grants[c][0] + TurnLag < cycle)
        void'(recent_grants[c].pop_front());
      held_least[c] -= recent_grants[c].size();
    end
    foreach (owed_since[a, c]) begin
      owed[c] += owed_since[a][c].size();
      held_most[c] += grants[a][c] - resends[a][c];
      held_least[c] += grants[a][c] - resends[a][c];
    end
    foreach (live_reqs[a]) begin
      int old[$];
      foreach (live_reqs[a][txn]) begin
        live_req_t req = live_reqs[a][txn];
        if (req.ended == 0 || cycle < req.ended + EndMargin) held_most[req.qos]++;
        else old.push_back(txn);
        if (req.ended == 0 && req.trk >= 0 && is_read(req.op)) begin
          certain++;
          held_least[req.qos]++;
        end
      end
      foreach (old[k]) live_reqs[a].delete(old[k]);
    end
    foreach (io_lines[c]) held_most[c] += io_lines[c];
    free_most = int'(NumTrackers) - int'(EvictReserve) - int'(certain);
    foreach (short_least[c])
      short_least[c] = (owed[c] > 0 && class_reserve[c] > held_most[c]) ?
          class_reserve[c] - held_most[c] : 0;

    foreach (grants_now[d]) begin
      int unsigned others = 0;
      if (grants_now[d] == 0 || held_least[d] < int'(class_reserve[d])) continue;
      foreach (short_least[c]) if (c != d) others += short_least[c];
      if (others == 0 || free_most >= int'(others)) continue;
      for (int c = 0; c < NumClasses; c++) begin
        if (c == d || short_least[c] == 0) continue;
        fail($sformatf("class %0d CreditGrant in cycle %0d while class %0d owed a grant and held at most %0d of its %0d reserved trackers, with at most %0d trackers free beyond the eviction reserve",
                       d, cycle, c, held_most[c], class_reserve[c], free_most));
      end
    end
  endfunction

  function void resend(int a, class_t c, longint unsigned cycle);
    if (resends[a][c] >= grants[a][c] || granted_at[a][c].size() == 0) begin
      fail($sformatf("agent %0d: class %0d request resent with granted set and no grant", a, c));
      return;
    end
    resends[a][c]++;
    if (cycle - granted_at[a][c][0] > resend_max) resend_max = cycle - granted_at[a][c][0];
    if (resend_max > resend_run) resend_run = resend_max;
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

  // grant waits
  function void wait_begin(int a, class_t c);
    wait_io[a][c] = io_lines[c] > 0;
    wait_aging[a][c] = aging_in_force(c);
    wait_reserve[a][c] = class_reserve[c];
  endfunction

  function void wait_fold(int a, class_t c);
    if (io_lines[c] > 0) wait_io[a][c] = 1;
    if (aging_in_force(c) > wait_aging[a][c]) wait_aging[a][c] = aging_in_force(c);
    if (class_reserve[c] < wait_reserve[a][c]) wait_reserve[a][c] = class_reserve[c];
  endfunction

  function void keep_wait(int a, class_t c, longint unsigned start, longint unsigned length,
                          wait_end_e ending);
    grant_wait_t wait_rec;
    wait_rec.agent = a;
    wait_rec.qos = c;
    wait_rec.start = start;
    wait_rec.length = length;
    wait_rec.ending = ending;
    wait_rec.io = wait_io[a][c];
    wait_rec.withheld = withheld[a][c];
    wait_rec.aging = wait_aging[a][c];
    wait_rec.reserve = wait_reserve[a][c];
    waits.push_back(wait_rec);
  endfunction

  // the oldest owed grant of each agent and class, cut by a reset or still open at the end
  function void close_waits(wait_end_e ending, longint unsigned cycle);
    foreach (owed_since[a, c]) begin
      longint unsigned start;
      if (owed_since[a][c].size() == 0) continue;
      start = owed_since[a][c][0];
      if (last_grant[a][c] > start) start = last_grant[a][c];
      wait_fold(a, class_t'(c));
      keep_wait(a, class_t'(c), start, cycle - start, ending);
    end
  endfunction

  // B of the specification, with the factor 2 N while an I/O burst of the class was in flight
  function longint unsigned wait_bound(grant_wait_t wait_rec);
    longint unsigned hs = hold_run + resend_run;
    longint unsigned share = wait_rec.io ? 2 * NumAgents : NumAgents;
    longint unsigned aged = share * (wait_rec.aging + 2 * hs);
    longint unsigned reserved;
    if (wait_rec.reserve == 0) return aged;
    reserved = 2 * ((share + wait_rec.reserve - 1) / wait_rec.reserve) * hs;
    return (reserved < aged) ? reserved : aged;
  endfunction

  // Every wait is judged once the run's H and S are known. A wait cut by a reset or still
  // open counts with the cycles it has lasted, which its bound must also cover.
  bit reported;

  function void report();
    if (reported) return;
    reported = 1;
    close_waits(WAIT_OPEN, now);
    $display("RESULT grant waits H %0d S %0d", hold_run, resend_run);
    for (int c = 0; c < NumClasses; c++) begin
      int unsigned checked = 0;
      int unsigned with_io = 0;
      int unsigned unstated = 0;
      int unsigned cut = 0;
      int unsigned open = 0;
      longint unsigned longest = 0;
      longint unsigned longest_bound = 0;
      longint unsigned unstated_longest = 0;
      longint margin = 0;
      foreach (waits[k]) begin
        grant_wait_t wait_rec = waits[k];
        longint unsigned bound;
        if (int'(wait_rec.qos) != c) continue;
        if (wait_rec.ending == WAIT_CUT) cut++;
        if (wait_rec.ending == WAIT_OPEN) open++;
        if (wait_rec.withheld) begin
          unstated++;
          if (wait_rec.length > unstated_longest) unstated_longest = wait_rec.length;
          continue;
        end
        bound = wait_bound(wait_rec);
        if (checked == 0 || longint'(bound) - longint'(wait_rec.length) < margin)
          margin = longint'(bound) - longint'(wait_rec.length);
        checked++;
        if (wait_rec.io) with_io++;
        if (wait_rec.length >= longest) begin
          longest = wait_rec.length;
          longest_bound = bound;
        end
        if (wait_rec.length > bound) begin
          string ended = (wait_rec.ending == WAIT_GRANTED) ? "" : " without a CreditGrant";
          string io = wait_rec.io ? ", I/O burst of the class in flight" : "";
          fail($sformatf("agent %0d: class %0d grant owed from cycle %0d for %0d cycles%s, bound %0d (T %0d, R %0d, H %0d, S %0d%s)",
                         wait_rec.agent, c, wait_rec.start, wait_rec.length, ended, bound,
                         wait_rec.aging, wait_rec.reserve, hold_run, resend_run, io));
        end
      end
      $display("RESULT grant waits class %0d: %0d checked (%0d with I/O in flight), longest %0d bound %0d, least margin %0d; %0d without a stated bound (agent stalled RSP_OUT), longest %0d; %0d cut by reset, %0d open at the end",
               c, checked, with_io, longest, longest_bound, margin, unstated, unstated_longest,
               cut, open);
    end
  endfunction

  function int unsigned class_retries(class_t c);
    int unsigned total = 0;
    foreach (retries[a]) total += retries[a][c];
    return total;
  endfunction
endclass
