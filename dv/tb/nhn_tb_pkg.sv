package nhn_tb_pkg;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;

  typedef logic [2*BeatW-1:0] line_data_t;

  // run state shared by the models
  longint unsigned now;
  int unsigned error_count;
  string first_error = "";
  bit verbose;

  function automatic void fail(string msg);
    error_count++;
    if (error_count == 1) first_error = msg;
    if (error_count <= 20 || verbose) $display("ERROR cycle %0d: %s", now, msg);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // memory image, written only when a write gets its B response
  line_data_t mem_data[line_t];

  function automatic line_data_t initial_data(line_t line);
    line_data_t data;
    for (int word = 0; word < 16; word++) begin
      data[word*32+:32] = 32'(line) * 32'h9e37_79b1 ^ 32'(line >> 32) ^ (32'(word) << 24) ^ 32'h5a5a_0000;
    end
    return data;
  endfunction

  function automatic line_data_t mem_read(line_t line);
    return mem_data.exists(line) ? mem_data[line] : initial_data(line);
  endfunction

  // The last write of each line taken at the AXI port and not yet answered with B. The home
  // keeps one write per line in flight and orders later reads behind it, so this is the
  // line's memory value in the home's order, which the image above reaches only at B.
  line_data_t mem_issued[line_t];

  function automatic line_data_t mem_ordered(line_t line);
    return mem_issued.exists(line) ? mem_issued[line] : mem_read(line);
  endfunction

  function automatic line_data_t fresh_data();
    line_data_t data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  // memory model knobs
  bit mem_fixed;
  int unsigned mem_fixed_latency = 120;
  int unsigned mem_fixed_write_latency = 120;
  int unsigned mem_lat_min = 4;
  int unsigned mem_lat_max = 60;
  int unsigned mem_ready_pct = 100;
  int unsigned mem_rgap_pct = 0;
  int unsigned mem_rerr_pct = 0;
  int unsigned mem_berr_pct = 0;
  bit mem_hold_aw;
  bit mem_hold_b;
  int unsigned mem_rerr_count;
  int unsigned mem_berr_count;
  bit mem_rerr_line[line_t];
  bit mem_berr_line[line_t];
  longint unsigned mem_rerr_cycle[line_t];
  longint unsigned mem_berr_cycle[line_t];
  int unsigned mem_ar_count;
  int unsigned mem_aw_count;
  int unsigned mem_writes_pending;
  int unsigned mem_writes_pending_max;
  int unsigned mem_fixed_slips;
  longint unsigned mem_ar_cycle[line_t];
  int unsigned mem_aw_lines[line_t];
  int unsigned mem_aw_total[line_t];

  // reset knobs: valid flits and credits driven into a held reset, readies checked low
  bit reset_noise;
  bit reset_strict;

  // error reports seen inside the home
  typedef struct {
    err_kind_e kind;
    src_t src;
    addr_t addr;
    int unit_index;
    longint unsigned cycle;
  } err_rec_t;

  err_rec_t err_log[$];

  // white-box occupancy counters for the throughput reports, until the register unit has
  // event counters: summed every cycle from the top's tracker counts and pipeline passes
  longint unsigned stat_trk_busy_sum;
  longint unsigned stat_trk_evict_sum;
  longint unsigned stat_pass_sum;
  // Evicts bounced at P4 for lack of a tracker, per agent
  int unsigned stat_evict_bounce[NumAgents];
  string err_units[6] = '{"ingress", "trk", "snp", "rsp_in", "data", "mem"};

  function automatic string err_text(err_rec_t rec);
    return $sformatf("%s (%0d) from source %0d, address %h, unit %s, cycle %0d", rec.kind.name(),
                     rec.kind, rec.src, rec.addr, err_units[rec.unit_index], rec.cycle);
  endfunction

  // stall cycles seen per channel
  int unsigned stall_count[string];

  function automatic void stall(string channel);
    if (stall_count.exists(channel)) stall_count[channel]++;
    else stall_count[channel] = 1;
  endfunction

  function automatic string state_name(cstate_e st);
    case (st)
      CS_I: return "I";
      CS_S: return "S";
      CS_E: return "E";
      CS_O: return "O";
      CS_M: return "M";
      default: return "?";
    endcase
  endfunction

  function automatic bit is_valid_state(cstate_e st);
    return st != CS_I;
  endfunction

  function automatic bit is_dirty_state(cstate_e st);
    return st inside {CS_M, CS_O};
  endfunction

  function automatic bit is_invalidating(snp_op_e op);
    return op inside {SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID};
  endfunction

  typedef logic [LineBytes-1:0] line_strb_t;

  // one line's share of an I/O write burst
  typedef struct {
    line_data_t data;
    line_strb_t strobe;
    int unsigned tag;
    longint unsigned accepted;
    longint unsigned ready;
    bit placed;
    longint unsigned held;
  } io_write_t;

  // a SnpMakeInvalid that only an I/O write can have sent, the cycle its response reached the
  // home (0 while unanswered), and the tag of the line write it is taken to belong to (-1 if none)
  typedef struct {
    int agent;
    trk_t trk;
    line_t line;
    longint unsigned arrived;
    longint unsigned answered;
    int tag;
  } io_inval_t;

  // a MakeUnique completed while an I/O write of the line could already be at the home
  typedef struct {
    longint unsigned cycle;
    line_data_t prior;
    trk_t trk;
    bit acked;
  } full_write_t;

  typedef class nhn_tb_atomic_ref;
  nhn_tb_atomic_ref atomic_ref;
  typedef class nhn_tb_retry_stats;
  nhn_tb_retry_stats retry_stats;

  // the latest value of every line
  class nhn_tb_ref;
    line_data_t latest[line_t];

    // I/O writes taken by the port and not yet answered with B, oldest first
    io_write_t io_pending[line_t][$];

    // every value a line has had, for reads that span a change
    line_data_t history[line_t][$];
    longint unsigned history_cycle[line_t][$];

    // values still possible where the ports have not yet shown the order
    line_data_t alternatives[line_t][$];
    line_data_t undecided[line_t];
    longint unsigned agent_change[line_t];

    // SnpMakeInvalid that dropped an M or O copy, by cycle
    longint unsigned dirty_dropped[line_t];

    // MakeUniques that an I/O write of the line may precede
    full_write_t full_writes[line_t][$];

    // copies held at or before this cycle wait for the invalidation of an I/O write placed then
    longint unsigned doomed[line_t];

    // last SnpMakeInvalid of the line that only an I/O write can have sent
    longint unsigned io_snoop[line_t];

    // such SnpMakeInvalid snoops, kept until a few cycles after their response
    io_inval_t io_invals[$];

    int unsigned io_placed;
    int unsigned io_before_full;
    int unsigned io_undecided;

    function line_data_t value(line_t line);
      return latest.exists(line) ? latest[line] : mem_ordered(line);
    endfunction

    function void store(line_t line, line_data_t data);
      first_note(line);
      latest[line] = data;
      alternatives.delete(line);
      if (undecided.exists(line)) alternatives[line].push_back(undecided[line]);
      agent_change[line] = now;
      note(line);
    endfunction

    // the whole line written after a MakeUnique
    function void full_store(line_t line, line_data_t data, trk_t trk);
      bit waiting = 0;
      if (io_pending.exists(line))
        foreach (io_pending[line][k])
          if (!io_pending[line][k].placed && io_pending[line][k].ready != 0) waiting = 1;
      if (waiting)
        full_writes[line].push_back('{cycle: now, prior: value(line), trk: trk, acked: 0});
      store(line, data);
    endfunction

    function void full_store_acked(line_t line, trk_t trk);
      if (!full_writes.exists(line)) return;
      foreach (full_writes[line][k])
        if (full_writes[line][k].trk == trk) full_writes[line][k].acked = 1;
    endfunction

    // A SnpMakeInvalid that reaches a holder while no agent has a request to the line at the
    // home comes from an IoWriteFull, which is then ordered after every change seen so far.
    function void io_snooped(line_t line);
      io_snoop[line] = now;
      if (!undecided.exists(line)) return;
      settle(line, undecided[line]);
      doomed[line] = now;
    endfunction

    // The line write that sent it belongs to a burst still waiting for B, because B waits for
    // every answer to the line's invalidation.
    function void io_invalidation(line_t line, int agent, trk_t trk);
      bit waiting = 0;
      if (io_pending.exists(line))
        foreach (io_pending[line][k]) if (io_pending[line][k].ready != 0) waiting = 1;
      if (!waiting)
        fail($sformatf("agent %0d got a SnpMakeInvalid of line %h after the B of every I/O write to it",
                       agent, line));
      io_invals.push_back('{agent: agent, trk: trk, line: line, arrived: now, answered: 0,
                            tag: io_executing(line)});
    endfunction

    // The port sends a line's writes one at a time in AW order, each after the memory write of
    // the one before, so the write at the home is the oldest one with its data in and no memory
    // write seen.
    function int io_executing(line_t line);
      if (io_pending.exists(line))
        foreach (io_pending[line][k])
          if (!io_pending[line][k].placed && io_pending[line][k].ready != 0)
            return int'(io_pending[line][k].tag);
      return -1;
    endfunction

    // cycles the slowest answer to the write's invalidations took
    function longint unsigned io_write_held(line_t line, int unsigned tag);
      if (io_pending.exists(line))
        foreach (io_pending[line][k]) if (io_pending[line][k].tag == tag) return io_pending[line][k].held;
      return 0;
    endfunction

    function void io_answered(int agent, trk_t trk, longint unsigned cycle);
      foreach (io_invals[k]) begin
        if (io_invals[k].agent == agent && io_invals[k].trk == trk && io_invals[k].answered == 0) begin
          line_t line = io_invals[k].line;
          longint unsigned held = cycle - io_invals[k].arrived;
          io_invals[k].answered = cycle;
          if (io_pending.exists(line))
            foreach (io_pending[line][n])
              if (int'(io_pending[line][n].tag) == io_invals[k].tag &&
                  io_pending[line][n].held < held)
                io_pending[line][n].held = held;
          break;
        end
      end
      for (int k = io_invals.size() - 1; k >= 0; k--)
        if (io_invals[k].answered != 0 && io_invals[k].answered + 4 < cycle) io_invals.delete(k);
    endfunction

    // An I/O B seen in this cycle for the write of the line with this tag. A SnpMakeInvalid
    // still unanswered was sent for this write or an older one, which had to complete first,
    // unless a younger write of the line has its data in and may already be at the home.
    function string io_b_early(line_t line, int unsigned tag, longint unsigned cycle);
      if (io_pending.exists(line))
        foreach (io_pending[line][k])
          if (io_pending[line][k].tag > tag && io_pending[line][k].ready != 0) return "";
      foreach (io_invals[k]) begin
        if (io_invals[k].line != line) continue;
        if (io_invals[k].answered == 0)
          return $sformatf("agent %0d has not answered the SnpMakeInvalid (tracker %0d) it got in cycle %0d",
                           io_invals[k].agent, io_invals[k].trk, io_invals[k].arrived);
        if (io_invals[k].answered >= cycle)
          return $sformatf("agent %0d answers the SnpMakeInvalid (tracker %0d) it got in cycle %0d only in cycle %0d",
                           io_invals[k].agent, io_invals[k].trk, io_invals[k].arrived,
                           io_invals[k].answered);
      end
      return "";
    endfunction

    function bit live(line_t line, longint unsigned since);
      return !(doomed.exists(line) && since <= doomed[line]);
    endfunction

    // A MakeInvalid that dropped a dirty copy leaves memory as the value, and the line follows
    // the memory writes of requests ordered ahead of it that the memory port has not yet issued.
    // Without a dirty copy memory already holds the latest value.
    function void forget(line_t line, longint unsigned since);
      bit dropped = dirty_dropped.exists(line) && dirty_dropped[line] >= since;
      dirty_dropped.delete(line);
      if (!dropped) return;
      first_note(line);
      if (latest.exists(line)) latest.delete(line);
      alternatives.delete(line);
      undecided.delete(line);
      agent_change[line] = now;
      note(line);
    endfunction

    function void clear();
      latest.delete();
      io_pending.delete();
      history.delete();
      history_cycle.delete();
      alternatives.delete();
      undecided.delete();
      agent_change.delete();
      dirty_dropped.delete();
      full_writes.delete();
      doomed.delete();
      io_snoop.delete();
      io_invals.delete();
      if (atomic_ref != null) atomic_ref.clear();
    endfunction

    function void first_note(line_t line);
      if (history.exists(line)) return;
      history[line].push_back(value(line));
      history_cycle[line].push_back(0);
    endfunction

    function void note(line_t line);
      history[line].push_back(value(line));
      history_cycle[line].push_back(now);
      if (verbose)
        $display("%0d model line %h %h, %0d alternatives", now, line, value(line),
                 alternatives.exists(line) ? alternatives[line].size() : 0);
    endfunction

    function line_data_t merge(line_data_t base, line_data_t data, line_strb_t strobe);
      for (int b = 0; b < LineBytes; b++) if (strobe[b]) base[b*8+:8] = data[b*8+:8];
      return base;
    endfunction

    function bit same(line_data_t a, line_data_t b, line_strb_t mask);
      for (int k = 0; k < LineBytes; k++) if (mask[k] && a[k*8+:8] != b[k*8+:8]) return 0;
      return 1;
    endfunction

    function void io_write(line_t line, line_data_t data, line_strb_t strobe, int unsigned tag);
      io_pending[line].push_back('{data: data, strobe: strobe, tag: tag, accepted: now, ready: 0,
                                   placed: 0, held: 0});
    endfunction

    // the last W beat of the write's line, before which it cannot reach the home
    function void io_ready(line_t line, int unsigned tag);
      if (!io_pending.exists(line)) return;
      foreach (io_pending[line][k])
        if (io_pending[line][k].tag == tag) io_pending[line][k].ready = now;
    endfunction

    // the latest value or one still possible
    function bit possible(line_t line, line_data_t data, line_strb_t mask = '1);
      if (same(value(line), data, mask)) return 1;
      if (alternatives.exists(line))
        foreach (alternatives[line][k]) if (same(alternatives[line][k], data, mask)) return 1;
      return 0;
    endfunction

    // A memory write of a line, seen before the memory port takes it. The port keeps the writes
    // of a line in the home's order and sends a later read only after B, so every write seen
    // while an I/O write is unplaced belongs to a request ordered ahead of it, and the first
    // write that merges the I/O write into the line is its own.
    function bit io_observe(line_t line, line_data_t data, bit atomic_open);
      if (io_pending.exists(line))
        foreach (io_pending[line][k]) begin
          if (io_pending[line][k].placed || io_pending[line][k].ready == 0) continue;
          if (io_place(line, k, data, atomic_open)) return 1;
        end
      passed(line, data);
      return 0;
    endfunction

    // A write carrying a value the line took after a MakeUnique comes from a request ordered
    // after that MakeUnique, so no unplaced I/O write precedes it.
    function void passed(line_t line, line_data_t data);
      int last = -1;
      if (!full_writes.exists(line) || !history.exists(line)) return;
      foreach (full_writes[line][f])
        foreach (history[line][h])
          if (history_cycle[line][h] >= full_writes[line][f].cycle && history[line][h] == data)
            last = f;
      repeat (last + 1) void'(full_writes[line].pop_front());
      if (full_writes[line].size() == 0) full_writes.delete(line);
    endfunction

    // The write is placed after every change seen so far, or just ahead of a MakeUnique that
    // completed while its memory write was still queued at the home. No other change can come
    // between, because after an I/O write the line has no holder and every read of it waits
    // for the write's B. A MakeUnique whose CompAck was not yet sent cannot precede it.
    function bit io_place(line_t line, int k, line_data_t data, bit atomic_open);
      io_write_t write = io_pending[line][k];
      line_data_t bases[$];
      bit at_end = 0;
      int ahead = -1;
      line_data_t kept;
      bases.push_back(value(line));
      if (alternatives.exists(line))
        foreach (alternatives[line][b]) bases.push_back(alternatives[line][b]);
      if (!atomic_open)
        foreach (bases[b]) if (merge(bases[b], write.data, write.strobe) == data) at_end = 1;
      if (full_writes.exists(line))
        foreach (full_writes[line][f])
          if (ahead < 0 && full_writes[line][f].cycle >= write.ready &&
              !(io_snoop.exists(line) && io_snoop[line] >= full_writes[line][f].cycle) &&
              merge(full_writes[line][f].prior, write.data, write.strobe) == data)
            ahead = f;
      if (!at_end && ahead < 0) return 0;
      if (at_end && ahead >= 0 && !full_writes[line][ahead].acked) at_end = 0;

      io_pending[line][k].placed = 1;
      first_note(line);
      kept = latest.exists(line) ? latest[line] : data;
      if (at_end && ahead >= 0 && kept != data) begin
        if (verbose)
          $display("%0d model line %h I/O write %0d before or after a MakeUnique", now, line,
                   write.tag);
        alternatives[line].push_back(data);
        undecided[line] = data;
        io_undecided++;
      end else if (at_end) begin
        latest[line] = data;
        alternatives.delete(line);
        undecided.delete(line);
        doomed[line] = now;
        io_placed++;
      end else begin
        // the MakeUnique replaced the whole line, unless a MakeInvalid dropped its copy since
        latest[line] = kept;
        io_before_full++;
      end
      agent_change[line] = now;
      full_writes.delete(line);
      note(line);
      return 1;
    endfunction

    // B for the burst: its write is placed, or its merge was suppressed
    function void io_commit(line_t line, int unsigned tag, bit suppressed = 0);
      int index = -1;
      if (!io_pending.exists(line)) return;
      foreach (io_pending[line][k]) if (index < 0 && io_pending[line][k].tag == tag) index = k;
      if (index < 0) return;
      if (!io_pending[line][index].placed && !suppressed)
        fail($sformatf("I/O write to line %h answered with B before its memory write was seen",
                       line));
      if (io_pending[line][index].placed && suppressed)
        fail($sformatf("I/O write to line %h was suppressed but written to memory", line));
      io_pending[line].delete(index);
      if (io_pending[line].size() == 0) io_pending.delete(line);
    endfunction

    // read data is the latest value or one still possible, and a single match settles the line
    function bit read_ok(line_t line, line_data_t data, line_strb_t mask = '1, bit settles = 1);
      line_data_t bases[$];
      int hits = 0;
      int hit = -1;
      bases.push_back(value(line));
      if (alternatives.exists(line)) begin
        foreach (alternatives[line][k]) bases.push_back(alternatives[line][k]);
      end
      foreach (bases[b]) begin
        if (same(bases[b], data, mask)) begin
          hits++;
          if (hit < 0) hit = b;
        end
      end
      if (hits == 0) return 0;
      if (hits == 1 && settles) settle(line, bases[hit]);
      return 1;
    endfunction

    // a transfer showed which of the possible values the line holds
    function void settle(line_t line, line_data_t data);
      if (!alternatives.exists(line)) return;
      alternatives.delete(line);
      undecided.delete(line);
      if (data != value(line)) begin
        latest[line] = data;
        note(line);
      end
    endfunction

    // An I/O read may also return any value the line had since its burst was accepted. Its
    // place in the line's order lies anywhere between acceptance and its last beat, so it
    // settles nothing.
    function bit io_read_ok(line_t line, line_data_t data, line_strb_t mask,
                            longint unsigned since);
      int first = 0;
      if (read_ok(line, data, mask, 0)) return 1;
      if (!history.exists(line)) return 0;
      foreach (history_cycle[line][k]) if (history_cycle[line][k] <= since) first = k;
      for (int k = first; k < history[line].size(); k++)
        if (same(history[line][k], data, mask)) return 1;
      return 0;
    endfunction
  endclass

  class nhn_tb_txn;
    int agent;
    req_op_e op;
    line_t line;
    txn_t id;
    class_t qos;
    bit hold;
    bit sent;
    bit done;
    bit dropped;
    bit retried;
    bit granted;
    bit got_data;
    bit err;
    bit bad;
    // a bad request the home may also execute, because the specification lets its check miss
    bit may_pass;
    bit data_dirty;
    cstate_e grant;
    cstate_e state_before;
    trk_t trk;
    int beats;
    line_data_t data;
    longint unsigned commit_cycle;
    longint unsigned send_cycle;
    longint unsigned send_at;
    longint unsigned done_cycle;
    // first CompData beat at the agent's DAT_OUT port
    longint unsigned data_cycle;
    logic [LineOffW-1:0] offset;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [63:0] old_value;
    bit operand_sent;
    longint unsigned retry_cycle;
  endclass

  typedef struct {
    cstate_e st;
    line_data_t data;
    longint unsigned since;
  } cline_t;

  // pending WriteBackFull: the line lives here until its data is sent
  typedef struct {
    cstate_e st;
    line_data_t data;
    bit was_dirty;
  } copy_back_t;

  typedef struct {
    snp_flit_t flit;
    longint unsigned cycle;
  } snp_rec_t;

  typedef struct {
    rspi_flit_t flit;
    longint unsigned cycle;
  } rspi_rec_t;

  typedef class nhn_tb_env;

  class nhn_tb_agent;
    int id;
    nhn_tb_ref model;

    cline_t cache[line_t];
    copy_back_t copy_back[line_t];
    bit clean_pending[line_t];
    bit clean_was_dirty[line_t];
    nhn_tb_txn busy[line_t];
    // a line stays outstanding until its CompAck has left, so no request follows it earlier
    line_t ack_line[trk_t];
    int unsigned acks_unsent[line_t];
    nhn_tb_txn by_id[txn_t];
    nhn_tb_txn commit_q[$];
    nhn_tb_txn wire_q[$];
    nhn_tb_txn retry_q[$];
    int unsigned grants[NumClasses];
    txn_t next_id;
    line_t fill_order[$];

    // inbound buffers and the credits handed to the home
    int unsigned snp_slots = 4;
    int unsigned rspo_slots = 4;
    int unsigned dato_slots = 4;
    snp_flit_t snp_q[$];
    longint unsigned snp_arrival[$];
    int unsigned snp_extra[$];
    rspo_flit_t rspo_q[$];
    dato_flit_t dato_q[$];
    int snp_given;
    int rspo_given;
    int dato_given;
    int snp_owed;
    int rspo_owed;
    int dato_owed;

    // outbound flits and the credits held for them
    rspi_flit_t rspi_out[$];
    bit rspi_is_snp[$];
    dati_flit_t dati_out[$];
    int req_credits;
    int rspi_credits;
    int dati_credits;
    int unsigned req_credit_total;

    // raw flits for error injection, sent ahead of the model's own traffic
    req_flit_t raw_req[$];
    bit raw_req_no_credit[$];
    rspi_flit_t raw_rspi[$];
    bit raw_rspi_no_credit[$];
    dati_flit_t raw_dati[$];
    bit raw_dati_no_credit[$];

    // knobs
    int unsigned snp_busy_pct;
    int unsigned rspo_busy_pct;
    int unsigned dato_busy_pct;
    int unsigned credit_busy_pct;
    int unsigned send_busy_pct;
    bit hold_snp;
    // cycles from a snoop's arrival until it is taken
    int unsigned snp_delay;
    // share of snoops held for a further snp_slow_min to snp_slow_max cycles
    int unsigned snp_slow_pct;
    int unsigned snp_slow_min;
    int unsigned snp_slow_max;
    int unsigned snp_slow_count;
    bit hold_snp_resp;
    longint unsigned snp_resp_release;
    bit hold_ack;
    longint unsigned ack_release[trk_t];
    int unsigned capacity;
    // a granted resend goes ahead of the requests already waiting for a REQ credit
    bit resend_first;

    // connection state: a disconnected agent holds no credit, and after a connect it offers its
    // own credits once the home has offered one
    bit disconnected;
    bit connect_wait;
    bit paused;

    // logs
    snp_rec_t snp_log[$];
    rspi_rec_t rspi_log[$];
    int unsigned rspo_seen;
    int unsigned dato_seen;
    int unsigned err_data_count;
    longint unsigned first_credit_cycle;
    int unsigned fills;
    longint unsigned fill_cycles[$];

    // outputs for the next cycle
    bit req_valid;
    req_flit_t req_flit;
    bit rspi_valid;
    rspi_flit_t rspi_flit;
    bit dati_valid;
    dati_flit_t dati_flit;
    bit snp_credit;
    bit rspo_credit;
    bit dato_credit;
    bit req_forced;
    bit rspi_forced;
    bit dati_forced;

    function new(int id, nhn_tb_ref model);
      this.id = id;
      this.model = model;
      reset();
    endfunction

    function void reset();
      cache.delete();
      copy_back.delete();
      clean_pending.delete();
      clean_was_dirty.delete();
      busy.delete();
      ack_line.delete();
      acks_unsent.delete();
      by_id.delete();
      commit_q.delete();
      wire_q.delete();
      retry_q.delete();
      foreach (grants[k]) grants[k] = 0;
      fill_order.delete();
      snp_q.delete();
      snp_arrival.delete();
      snp_extra.delete();
      rspo_q.delete();
      dato_q.delete();
      rspi_out.delete();
      rspi_is_snp.delete();
      dati_out.delete();
      snp_given = 0;
      rspo_given = 0;
      dato_given = 0;
      snp_owed = int'(snp_slots);
      rspo_owed = int'(rspo_slots);
      dato_owed = int'(dato_slots);
      req_credits = 0;
      req_credit_total = 0;
      rspi_credits = 0;
      dati_credits = 0;
      hold_snp = 0;
      hold_snp_resp = 0;
      snp_resp_release = 0;
      hold_ack = 0;
      ack_release.delete();
      raw_req.delete();
      raw_req_no_credit.delete();
      raw_rspi.delete();
      raw_rspi_no_credit.delete();
      raw_dati.delete();
      raw_dati_no_credit.delete();
      disconnected = 0;
      connect_wait = 0;
      paused = 0;
      clear_outputs();
    endfunction

    // the home reports the agent disconnected, so every counter of its own is cleared
    function void disconnect();
      if (!idle() || copy_back.size() != 0 || cache.size() != 0)
        fail($sformatf("%s: disconnected with work or lines left", name()));
      disconnected = 1;
      connect_wait = 0;
      req_credits = 0;
      rspi_credits = 0;
      dati_credits = 0;
      snp_given = 0;
      rspo_given = 0;
      dato_given = 0;
      snp_owed = 0;
      rspo_owed = 0;
      dato_owed = 0;
      foreach (grants[k]) grants[k] = 0;
    endfunction

    function void connect();
      connect_wait = 1;
    endfunction

    function void clear_outputs();
      req_valid = 0;
      req_flit = '0;
      rspi_valid = 0;
      rspi_flit = '0;
      dati_valid = 0;
      dati_flit = '0;
      snp_credit = 0;
      rspo_credit = 0;
      dato_credit = 0;
      req_forced = 0;
      rspi_forced = 0;
      dati_forced = 0;
    endfunction

    function string name();
      return $sformatf("agent %0d", id);
    endfunction

    function cstate_e state(line_t line);
      return cache.exists(line) ? cache[line].st : CS_I;
    endfunction

    function bit line_busy(line_t line);
      return busy.exists(line) || acks_unsent.exists(line);
    endfunction

    function int outstanding();
      return busy.size();
    endfunction

    function bit idle();
      return busy.size() == 0 && commit_q.size() == 0 && rspi_out.size() == 0 &&
          dati_out.size() == 0 && snp_q.size() == 0 && rspo_q.size() == 0 && dato_q.size() == 0 &&
          raw_req.size() == 0 && raw_rspi.size() == 0 && raw_dati.size() == 0;
    endfunction

    function bit snoop_pending(line_t line, bit invalidating_only);
      foreach (snp_q[k]) begin
        if (snp_q[k].line == line && (!invalidating_only || is_invalidating(snp_q[k].opcode)))
          return 1;
      end
      return 0;
    endfunction

    function int snoops_seen(line_t line);
      int count = 0;
      foreach (snp_log[k]) if (snp_log[k].flit.line == line) count++;
      return count;
    endfunction

    // backdoor preload, used only where the home was told the same by a real read
    function void set_line(line_t line, cstate_e st, line_data_t data);
      owner.touch(line);
      if (st == CS_I) cache.delete(line);
      else cache[line] = '{st: st, data: data, since: now};
    endfunction

    function void install(line_t line, cstate_e st, line_data_t data);
      owner.touch(line);
      cache[line] = '{st: st, data: data, since: now};
      fill_order.push_back(line);
      fills++;
      fill_cycles.push_back(now);
    endfunction

    // local store into a line held in M or E
    function bit store(line_t line);
      line_data_t data;
      if (!cache.exists(line) || !(cache[line].st inside {CS_M, CS_E}) || busy.exists(line))
        return 0;
      data = fresh_data();
      owner.touch(line);
      cache[line].data = data;
      cache[line].st   = CS_M;
      if (model.live(line, cache[line].since)) model.store(line, data);
      return 1;
    endfunction

    // silent drop of a clean line
    function bit drop(line_t line);
      if (!cache.exists(line) || !(cache[line].st inside {CS_E, CS_S}) || busy.exists(line))
        return 0;
      owner.touch(line);
      cache.delete(line);
      return 1;
    endfunction

    function bit legal(req_op_e op, cstate_e st);
      case (op)
        REQ_READ_SHARED: return st == CS_I;
        REQ_READ_UNIQUE: return st inside {CS_I, CS_S};
        REQ_CLEAN_UNIQUE: return st inside {CS_S, CS_O};
        REQ_MAKE_UNIQUE: return st inside {CS_I, CS_S, CS_O};
        REQ_WRITE_BACK_FULL: return st inside {CS_M, CS_O, CS_E};
        REQ_WRITE_CLEAN_FULL: return st inside {CS_M, CS_O};
        REQ_EVICT: return st inside {CS_E, CS_S};
        REQ_CLEAN_SHARED: return st inside {CS_I, CS_S, CS_E};
        REQ_CLEAN_INVALID: return st == CS_I;
        REQ_MAKE_INVALID: return st == CS_I;
        default: return is_atomic(op) && st == CS_I;
      endcase
    endfunction

    function nhn_tb_txn request(req_op_e op, line_t line, class_t qos = '0, bit hold = 0);
      nhn_tb_txn txn = new();
      txn.agent = id;
      txn.op = op;
      txn.line = line;
      txn.qos = qos;
      txn.hold = hold;
      commit_q.push_back(txn);
      return txn;
    endfunction

    // a request that breaks the protocol, sent as given and answered only by an error Comp
    function nhn_tb_txn inject_request(logic [4:0] opcode, addr_t addr, bit no_credit);
      nhn_tb_txn txn = new();
      req_flit_t flit = '0;
      while (by_id.exists(next_id)) next_id++;
      txn.agent = id;
      txn.op = req_op_e'(opcode);
      txn.line = addr_line(addr);
      txn.id = next_id;
      txn.bad = 1;
      txn.sent = 1;
      next_id++;
      if (!no_credit) by_id[txn.id] = txn;
      flit.opcode = req_op_e'(opcode);
      flit.addr = addr;
      flit.txn_id = txn.id;
      raw_req.push_back(flit);
      raw_req_no_credit.push_back(no_credit);
      return txn;
    endfunction

    function void inject_rspi(rspi_flit_t flit, bit no_credit);
      raw_rspi.push_back(flit);
      raw_rspi_no_credit.push_back(no_credit);
    endfunction

    function void inject_dati(dati_flit_t flit, bit no_credit);
      raw_dati.push_back(flit);
      raw_dati_no_credit.push_back(no_credit);
    endfunction

    // commit: the rules are checked and the local state changes
    function bit commit(nhn_tb_txn txn, output bit drop_it);
      cstate_e st;
      drop_it = 0;
      if (line_busy(txn.line)) return 0;
      if (by_id.exists(next_id)) return 0;
      st = state(txn.line);
      if (!legal(txn.op, st)) begin
        drop_it = 1;
        return 0;
      end
      txn.state_before = st;
      txn.id = next_id;
      next_id++;
      txn.commit_cycle = now;
      busy[txn.line] = txn;
      by_id[txn.id] = txn;
      owner.touch(txn.line);
      case (txn.op)
        REQ_WRITE_BACK_FULL: begin
          copy_back[txn.line] = '{
              st: st,
              data: cache[txn.line].data,
              was_dirty: is_dirty_state(st)
          };
          cache.delete(txn.line);
        end
        REQ_WRITE_CLEAN_FULL: begin
          clean_pending[txn.line]   = 1;
          clean_was_dirty[txn.line] = 1;
        end
        REQ_EVICT: cache.delete(txn.line);
        default:   ;
      endcase
      wire_q.push_back(txn);
      return 1;
    endfunction

    function void finish(nhn_tb_txn txn);
      txn.done = 1;
      txn.done_cycle = now;
      if (busy.exists(txn.line) && busy[txn.line] == txn) busy.delete(txn.line);
      if (by_id.exists(txn.id) && by_id[txn.id] == txn) by_id.delete(txn.id);
    endfunction

    function void send_rspi(rspi_flit_t flit, bit is_snp);
      rspi_out.push_back(flit);
      rspi_is_snp.push_back(is_snp);
    endfunction

    function void send_line(dati_op_e op, trk_t trk, agent_t fwd_agent, txn_t fwd_txn,
                            cstate_e grant, bit dirty, line_data_t data);
      dati_flit_t flit;
      for (int beat = 0; beat < 2; beat++) begin
        flit = '0;
        flit.opcode = op;
        flit.trk = trk;
        flit.fwd_agent = fwd_agent;
        flit.fwd_txn_id = fwd_txn;
        flit.grant = grant;
        flit.dirty = dirty;
        flit.beat = beat[0];
        flit.last = (beat == 1);
        flit.data = data[beat*BeatW+:BeatW];
        dati_out.push_back(flit);
      end
    endfunction

    // snoop handling, exactly as the snoop table
    function void handle_snoop(snp_flit_t snp);
      line_t line = snp.line;
      cstate_e st;
      cstate_e next;
      line_data_t data;
      bit in_copy_back;
      bit fwd;
      bit home;
      bit dirty;
      cstate_e fwd_grant;
      rspi_flit_t rsp;

      in_copy_back = copy_back.exists(line);
      if (in_copy_back) begin
        st   = copy_back[line].st;
        data = copy_back[line].data;
      end else if (cache.exists(line)) begin
        st   = cache[line].st;
        data = cache[line].data;
      end else begin
        st   = CS_I;
        data = '0;
      end

      if (snp.fwd && snp.fwd_agent == agent_t'(id))
        fail($sformatf("%s: snoop forwards to its own requester", name()));
      if (snp.opcode == SNP_SHARED && !snp.fwd)
        fail($sformatf("%s: SnpShared without forward", name()));
      if (!(snp.opcode inside {SNP_SHARED, SNP_UNIQUE, SNP_ONCE, SNP_CLEAN_SHARED, SNP_CLEAN_INVALID,
                                SNP_MAKE_INVALID})) begin
        fail($sformatf("%s: undefined snoop opcode %0d", name(), snp.opcode));
      end

      next = st;
      fwd = 0;
      home = 0;
      dirty = is_dirty_state(st);
      fwd_grant = CS_I;
      case (snp.opcode)
        SNP_SHARED: begin
          if (st != CS_I && st != CS_S) begin
            fwd = 1;
            fwd_grant = CS_S;
            next = (st == CS_E) ? CS_S : CS_O;
          end
        end
        SNP_UNIQUE: begin
          if (st != CS_I) begin
            if (snp.fwd && st != CS_S) begin
              fwd = 1;
              fwd_grant = (st == CS_E) ? CS_E : CS_M;
            end else if (is_dirty_state(st)) begin
              home = 1;
            end
            next = CS_I;
          end
        end
        SNP_ONCE: begin
          if (st inside {CS_M, CS_O, CS_E}) home = 1;
        end
        SNP_CLEAN_SHARED: begin
          if (is_dirty_state(st)) home = 1;
          if (st != CS_I) next = CS_S;
        end
        SNP_CLEAN_INVALID: begin
          if (is_dirty_state(st)) home = 1;
          next = CS_I;
        end
        SNP_MAKE_INVALID: begin
          if (is_dirty_state(st)) model.dirty_dropped[line] = now;
          next = CS_I;
        end
        default: ;
      endcase

      if (fwd || home) begin
        if (model.latest.exists(line) && !model.read_ok(line, data)) begin
          fail($sformatf("%s: snoop of line %h supplies stale data", name(), line));
        end
      end

      owner.touch(line);
      if (in_copy_back) begin
        if (next == CS_I) copy_back[line].st = CS_I;
        else copy_back[line].st = next;
      end else if (cache.exists(line)) begin
        if (next == CS_I) cache.delete(line);
        else cache[line].st = next;
      end

      rsp = '0;
      rsp.opcode = RSPI_SNP_RESP;
      rsp.trk = snp.trk;
      rsp.kept = next;
      rsp.fwded = fwd;
      rsp.data_home = home;
      rsp.dirty = dirty;
      send_rspi(rsp, 1);
      if (fwd)
        send_line(DATI_FWD_DATA, snp.trk, snp.fwd_agent, snp.fwd_txn_id, fwd_grant, dirty, data);
      if (home) send_line(DATI_SNP_DATA, snp.trk, '0, '0, CS_I, dirty, data);
    endfunction

    // held snoop responses leave from the release cycle on, if one is set
    function bit snp_resp_held();
      return hold_snp_resp && !(snp_resp_release != 0 && now + 1 >= snp_resp_release);
    endfunction

    // a held CompAck leaves in its tracker's release cycle, or when the hold ends
    function bit ack_held(rspi_flit_t flit);
      if (flit.opcode != RSPI_COMP_ACK || !hold_ack) return 0;
      return !(ack_release.exists(flit.trk) && now + 1 >= ack_release[flit.trk]);
    endfunction

    function void comp_ack(trk_t trk, line_t line);
      rspi_flit_t ack = '0;
      ack.opcode = RSPI_COMP_ACK;
      ack.trk = trk;
      send_rspi(ack, 0);
      ack_line[trk] = line;
      acks_unsent[line]++;
    endfunction

    function void ack_sent(rspi_flit_t flit);
      line_t line;
      if (flit.opcode != RSPI_COMP_ACK || !ack_line.exists(flit.trk)) return;
      line = ack_line[flit.trk];
      ack_line.delete(flit.trk);
      model.full_store_acked(line, flit.trk);
      if (acks_unsent[line] > 1) acks_unsent[line]--;
      else acks_unsent.delete(line);
    endfunction

    function void check_own_copy(nhn_tb_txn txn, string what);
      if (!cache.exists(txn.line)) return;
      if (model.latest.exists(txn.line) && !model.possible(txn.line, cache[txn.line].data)) begin
        fail($sformatf("%s: %s of line %h keeps a stale copy", name(), what, txn.line));
      end
    endfunction

    function void handle_rspo(rspo_flit_t flit);
      nhn_tb_txn txn;
      if (flit.opcode == RSPO_CREDIT_GRANT) begin
        grants[flit.qos]++;
        return;
      end
      if (!by_id.exists(flit.txn_id)) begin
        fail($sformatf(
             "%s: response opcode %0d for unknown txn %0d", name(), flit.opcode, flit.txn_id));
        return;
      end
      txn = by_id[flit.txn_id];
      if (txn.bad) begin
        if (flit.opcode != RSPO_COMP || !(flit.err || txn.may_pass)) begin
          fail($sformatf("%s: bad request txn %0d answered with opcode %0d err %0d", name(),
                         flit.txn_id, flit.opcode, flit.err));
        end
        txn.err  = flit.err;
        txn.trk  = flit.trk;
        txn.done = 1;
        txn.done_cycle = now;
        by_id.delete(txn.id);
        return;
      end
      if (!txn.sent) begin
        fail($sformatf("%s: response for txn %0d before its request was sent", name(), flit.txn_id
             ));
        return;
      end
      txn.trk = flit.trk;
      case (flit.opcode)
        RSPO_RETRY_ACK: begin
          if (txn.granted)
            fail($sformatf("%s: granted request retried (line %h)", name(), txn.line));
          if (flit.qos != txn.qos) fail($sformatf("%s: RetryAck carries the wrong class", name()));
          txn.retried = 1;
          txn.retry_cycle = now;
          txn.sent = 0;
          retry_q.push_back(txn);
        end
        RSPO_COMP_DBID: begin
          if (is_atomic(txn.op)) begin
            atomic_operand(txn, flit.trk);
            return;
          end
          if (!(txn.op inside {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL})) begin
            fail($sformatf("%s: CompDBIDResp for opcode %0d", name(), txn.op));
            return;
          end
          copy_back_data(txn, flit.trk);
        end
        RSPO_COMP: begin
          if (flit.err)
            fail($sformatf("%s: error Comp for line %h opcode %0d", name(), txn.line, txn.op));
          comp(txn, flit);
        end
        default: fail($sformatf("%s: undefined RSP_OUT opcode %0d", name(), flit.opcode));
      endcase
    endfunction

    function void copy_back_data(nhn_tb_txn txn, trk_t trk);
      line_t line = txn.line;
      owner.touch(line);
      if (txn.op == REQ_WRITE_BACK_FULL) begin
        copy_back_t entry = copy_back[line];
        if (entry.st == CS_I || (entry.was_dirty && !is_dirty_state(entry.st))) begin
          cancel(trk);
        end else begin
          send_line(DATI_COPY_BACK, trk, '0, '0, CS_I, is_dirty_state(entry.st), entry.data);
        end
        copy_back.delete(line);
      end else begin
        cstate_e st = state(line);
        if (is_dirty_state(st)) begin
          send_line(DATI_COPY_BACK, trk, '0, '0, CS_I, 1'b1, cache[line].data);
          cache[line].st = (st == CS_M) ? CS_E : CS_S;
        end else begin
          cancel(trk);
        end
        clean_pending.delete(line);
        clean_was_dirty.delete(line);
      end
      finish(txn);
    endfunction

    function void cancel(trk_t trk);
      dati_flit_t flit = '0;
      flit.opcode = DATI_COPY_CANCEL;
      flit.trk = trk;
      flit.last = 1;
      dati_out.push_back(flit);
    endfunction

    function void comp(nhn_tb_txn txn, rspo_flit_t flit);
      cstate_e st = state(txn.line);
      owner.touch(txn.line);
      txn.grant = flit.grant;
      case (txn.op)
        REQ_CLEAN_UNIQUE: begin
          if (st == CS_I) begin
            fail($sformatf(
                 "%s: CleanUnique of line %h completed without data but the copy is gone",
                 name(),
                 txn.line
                 ));
          end else begin
            if (!(flit.grant inside {CS_E, CS_M}))
              fail($sformatf("%s: CleanUnique granted %s", name(), state_name(flit.grant)));
            check_own_copy(txn, "CleanUnique");
            cache[txn.line].st = (st == CS_O || flit.grant == CS_M) ? CS_M : CS_E;
          end
          comp_ack(flit.trk, txn.line);
        end
        REQ_MAKE_UNIQUE: begin
          line_data_t data = fresh_data();
          if (flit.grant != CS_M)
            fail($sformatf("%s: MakeUnique granted %s", name(), state_name(flit.grant)));
          cache[txn.line] = '{st: CS_M, data: data, since: now};
          model.full_store(txn.line, data, flit.trk);
          comp_ack(flit.trk, txn.line);
        end
        REQ_EVICT, REQ_CLEAN_SHARED, REQ_CLEAN_INVALID: ;
        REQ_MAKE_INVALID: model.forget(txn.line, txn.send_cycle);
        default: fail($sformatf("%s: Comp for opcode %0d", name(), txn.op));
      endcase
      finish(txn);
      owner.check_line(txn.line);
    endfunction

    function void handle_dato(dato_flit_t flit);
      nhn_tb_txn txn;
      if (!by_id.exists(flit.txn_id)) begin
        fail($sformatf("%s: CompData for unknown txn %0d", name(), flit.txn_id));
        return;
      end
      txn = by_id[flit.txn_id];
      if (!txn.bad && is_atomic(txn.op)) begin
        atomic_data(txn, flit);
        return;
      end
      if (txn.bad || !(txn.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE})) begin
        fail($sformatf("%s: CompData for opcode %0d", name(), txn.op));
        return;
      end
      if (txn.beats == 0) txn.grant = flit.grant;
      else if (txn.grant != flit.grant)
        fail($sformatf("%s: CompData beats disagree on grant", name()));
      txn.data[flit.beat*BeatW+:BeatW] = flit.data;
      txn.err |= flit.err;
      txn.data_dirty |= (flit.grant == CS_M);
      txn.beats++;
      txn.trk = flit.trk;
      if (!flit.last) return;
      if (txn.beats != 2) fail($sformatf("%s: CompData with %0d beats", name(), txn.beats));
      txn.got_data = 1;
      line_done(txn);
    endfunction

    function void line_done(nhn_tb_txn txn);
      cstate_e st = state(txn.line);
      line_t   line = txn.line;
      owner.touch(line);
      if (txn.err) begin
        err_data_count++;
        if (txn.op != REQ_CLEAN_UNIQUE || st == CS_I) cache.delete(line);
        comp_ack(txn.trk, txn.line);
        finish(txn);
        return;
      end
      case (txn.op)
        REQ_READ_SHARED: begin
          if (!(txn.grant inside {CS_S, CS_E}))
            fail($sformatf("%s: ReadShared granted %s", name(), state_name(txn.grant)));
        end
        default: begin
          if (!(txn.grant inside {CS_E, CS_M}))
            fail($sformatf("%s: opcode %0d granted %s", name(), txn.op, state_name(txn.grant)));
        end
      endcase
      if (txn.op == REQ_CLEAN_UNIQUE && st != CS_I) begin
        check_own_copy(txn, "CleanUnique");
        cache[line].st = (st == CS_O || txn.data_dirty) ? CS_M : txn.grant;
      end else begin
        if (!model.read_ok(line, txn.data)) begin
          fail($sformatf(
               "%s: CompData for line %h (opcode %0d) carries a stale value", name(), line, txn.op
               ));
          if (verbose) $display("%0d %s CompData %h", now, name(), txn.data);
        end
        install(line, txn.grant, txn.data);
      end
      comp_ack(txn.trk, txn.line);
      finish(txn);
      owner.check_line(line);
    endfunction

    nhn_tb_env owner;

    extern function nhn_tb_txn atomic(req_op_e op, line_t line, logic [2:0] word,
                                      logic [63:0] operand, logic [63:0] compare = '0,
                                      class_t qos = '0);
    extern function void atomic_operand(nhn_tb_txn txn, trk_t trk);
    extern function void atomic_data(nhn_tb_txn txn, dato_flit_t flit);

    // one cycle: take the flits of the cycle that ended, then drive the next one
    function void step(bit req_credit, bit snp_valid, snp_flit_t snp, bit rspi_credit,
                       bit rspo_valid, rspo_flit_t rspo, bit dati_credit, bit dato_valid,
                       dato_flit_t dato);
      nhn_tb_txn txn;
      bit drop_it;

      // nothing reaches a disconnected agent until a connect, which the home opens with a credit
      if (disconnected) begin
        if (snp_valid || rspo_valid || dato_valid) fail($sformatf("%s: flit while disconnected", name()));
        if (req_credit || rspi_credit || dati_credit) begin
          if (!connect_wait) fail($sformatf("%s: credit while disconnected", name()));
          disconnected = 0;
          connect_wait = 0;
          snp_owed = int'(snp_slots);
          rspo_owed = int'(rspo_slots);
          dato_owed = int'(dato_slots);
        end
      end

      // credits from the home
      if (req_credit) begin
        if (req_credit_total == 0) first_credit_cycle = now;
        req_credits++;
        req_credit_total++;
        if (req_credits > ReqCredits)
          fail($sformatf("%s: more than %0d REQ credits", name(), ReqCredits));
      end
      if (rspi_credit) begin
        rspi_credits++;
        if (rspi_credits > RspInCredits)
          fail($sformatf("%s: more than %0d RSP_IN credits", name(), RspInCredits));
      end
      if (dati_credit) begin
        dati_credits++;
        if (dati_credits > DatInCredits)
          fail($sformatf("%s: more than %0d DAT_IN credits", name(), DatInCredits));
      end

      // flits from the home
      if (snp_valid) begin
        if (snp_given <= 0) fail($sformatf("%s: SNP flit without credit", name()));
        snp_given--;
        snp_q.push_back(snp);
        snp_arrival.push_back(now);
        if (snp_slow_pct > 0 && chance(snp_slow_pct)) begin
          snp_extra.push_back(pick(snp_slow_min, snp_slow_max));
          snp_slow_count++;
        end else begin
          snp_extra.push_back(0);
        end
        snp_log.push_back('{flit: snp, cycle: now});
        if (snp.opcode == SNP_MAKE_INVALID && !owner.request_sent(snp.line, id)) begin
          model.io_snooped(snp.line);
          model.io_invalidation(snp.line, id, snp.trk);
        end
        if (verbose)
          $display(
              "%0d %s SNP op %0d fwd %0d line %h trk %0d to %0d txn %0d",
              now,
              name(),
              snp.opcode,
              snp.fwd,
              snp.line,
              snp.trk,
              snp.fwd_agent,
              snp.fwd_txn_id
          );
      end
      if (rspo_valid) begin
        if (rspo_given <= 0) fail($sformatf("%s: RSP_OUT flit without credit", name()));
        rspo_given--;
        rspo_seen++;
        rspo_q.push_back(rspo);
        if (verbose)
          $display(
              "%0d %s RSP_OUT op %0d txn %0d trk %0d grant %s err %0d",
              now,
              name(),
              rspo.opcode,
              rspo.txn_id,
              rspo.trk,
              state_name(
                  rspo.grant
              ),
              rspo.err
          );
      end
      if (dato_valid) begin
        if (dato_given <= 0) fail($sformatf("%s: DAT_OUT flit without credit", name()));
        dato_given--;
        dato_seen++;
        dato_q.push_back(dato);
        if (by_id.exists(dato.txn_id) && by_id[dato.txn_id].data_cycle == 0)
          by_id[dato.txn_id].data_cycle = now;
        if (dato.beat == 0 && by_id.exists(dato.txn_id) && is_atomic(by_id[dato.txn_id].op) &&
            !by_id[dato.txn_id].bad)
          atomic_ref.arrived(by_id[dato.txn_id], dato.data[63:0], dato.err);
        if (verbose)
          $display(
              "%0d %s DAT_OUT txn %0d trk %0d grant %s beat %0d err %0d",
              now,
              name(),
              dato.txn_id,
              dato.trk,
              state_name(
                  dato.grant
              ),
              dato.beat,
              dato.err
          );
      end

      // sink inbound flits
      if (snp_q.size() > 0) begin
        if (!hold_snp && now >= snp_arrival[0] + snp_delay + snp_extra[0] &&
            !chance(snp_busy_pct)) begin
          void'(snp_arrival.pop_front());
          void'(snp_extra.pop_front());
          handle_snoop(snp_q.pop_front());
          snp_owed++;
        end else begin
          stall("SNP");
        end
      end
      if (rspo_q.size() > 0) begin
        if (!chance(rspo_busy_pct)) begin
          handle_rspo(rspo_q.pop_front());
          rspo_owed++;
        end else begin
          stall("RSP_OUT");
          if (retry_stats != null) retry_stats.rspo_withheld(id);
        end
      end
      if (dato_q.size() > 0) begin
        if (!chance(dato_busy_pct)) begin
          handle_dato(dato_q.pop_front());
          dato_owed++;
        end else begin
          stall("DAT_OUT");
        end
      end

      // resend retried requests that hold a grant
      for (int k = 0; k < retry_q.size(); k++) begin
        if (grants[retry_q[k].qos] > 0) begin
          grants[retry_q[k].qos]--;
          retry_q[k].granted = 1;
          if (resend_first) wire_q.push_front(retry_q[k]);
          else wire_q.push_back(retry_q[k]);
          retry_q.delete(k);
          break;
        end
      end

      // commit new requests in order, one per cycle
      for (int k = 0; k < commit_q.size(); k++) begin
        txn = commit_q[k];
        if (commit(txn, drop_it)) begin
          commit_q.delete(k);
          break;
        end
        if (drop_it) begin
          txn.dropped = 1;
          txn.done = 1;
          commit_q.delete(k);
          break;
        end
      end

      clear_outputs();

      // credits back to the home
      if (snp_owed > 0) begin
        if (!chance(credit_busy_pct)) begin
          snp_owed--;
          snp_given++;
          snp_credit = 1;
        end else begin
          stall("SNP");
        end
      end
      if (rspo_owed > 0) begin
        if (!chance(credit_busy_pct)) begin
          rspo_owed--;
          rspo_given++;
          rspo_credit = 1;
        end else begin
          stall("RSP_OUT");
          if (retry_stats != null) retry_stats.rspo_withheld(id);
        end
      end
      if (dato_owed > 0) begin
        if (!chance(credit_busy_pct)) begin
          dato_owed--;
          dato_given++;
          dato_credit = 1;
        end else begin
          stall("DAT_OUT");
        end
      end

      // outbound flits; an injected flit marked no_credit goes only while no credit is held
      if (raw_req.size() > 0 && (raw_req_no_credit[0] ? req_credits == 0 : req_credits > 0)) begin
        req_valid = 1;
        req_flit = raw_req.pop_front();
        if (raw_req_no_credit.pop_front()) req_forced = 1;
        else req_credits--;
        if (verbose)
          $display("%0d %s injected REQ op %0d addr %h txn %0d without credit %0d", now + 1, name(),
                   req_flit.opcode, req_flit.addr, req_flit.txn_id, req_forced);
      end else if (req_credits > 0 && chance(send_busy_pct)) begin
        if (wire_q.size() > 0) stall("REQ");
      end else if (req_credits > 0) begin
        foreach (wire_q[k]) begin
          if (!wire_q[k].hold && now + 1 >= wire_q[k].send_at) begin
            txn = wire_q[k];
            wire_q.delete(k);
            req_credits--;
            req_valid = 1;
            req_flit.opcode = txn.op;
            req_flit.addr = {txn.line, txn.offset};
            req_flit.txn_id = txn.id;
            req_flit.qos = txn.qos;
            req_flit.granted = txn.granted;
            txn.sent = 1;
            txn.send_cycle = now + 1;
            if (verbose)
              $display(
                  "%0d %s REQ op %0d line %h txn %0d qos %0d granted %0d",
                  now + 1,
                  name(),
                  txn.op,
                  txn.line,
                  txn.id,
                  txn.qos,
                  txn.granted
              );
            break;
          end
        end
      end
      if (raw_rspi.size() > 0 && (raw_rspi_no_credit[0] ? rspi_credits == 0 : rspi_credits > 0)) begin
        rspi_valid = 1;
        rspi_flit = raw_rspi.pop_front();
        rspi_log.push_back('{flit: rspi_flit, cycle: now + 1});
        if (raw_rspi_no_credit.pop_front()) rspi_forced = 1;
        else rspi_credits--;
      end else if (rspi_credits > 0 && chance(send_busy_pct)) begin
        if (rspi_out.size() > 0) stall("RSP_IN");
      end else if (rspi_credits > 0) begin
        foreach (rspi_out[k]) begin
          if (!(rspi_is_snp[k] && snp_resp_held()) && !ack_held(rspi_out[k])) begin
            rspi_valid = 1;
            rspi_flit  = rspi_out[k];
            rspi_log.push_back('{flit: rspi_flit, cycle: now + 1});
            if (verbose)
              $display(
                  "%0d %s RSP_IN op %0d trk %0d kept %s fwded %0d home %0d dirty %0d",
                  now + 1,
                  name(),
                  rspi_flit.opcode,
                  rspi_flit.trk,
                  state_name(
                      rspi_flit.kept
                  ),
                  rspi_flit.fwded,
                  rspi_flit.data_home,
                  rspi_flit.dirty
              );
            ack_sent(rspi_flit);
            if (rspi_flit.opcode == RSPI_SNP_RESP) model.io_answered(id, rspi_flit.trk, now + 1);
            rspi_out.delete(k);
            rspi_is_snp.delete(k);
            rspi_credits--;
            break;
          end
        end
      end
      if (raw_dati.size() > 0 && (raw_dati_no_credit[0] ? dati_credits == 0 : dati_credits > 0)) begin
        dati_valid = 1;
        dati_flit = raw_dati.pop_front();
        if (raw_dati_no_credit.pop_front()) dati_forced = 1;
        else dati_credits--;
      end else if (dati_credits > 0 && dati_out.size() > 0 && chance(send_busy_pct)) stall("DAT_IN");
      else if (dati_credits > 0 && dati_out.size() > 0) begin
        dati_valid = 1;
        dati_flit  = dati_out.pop_front();
        if (verbose)
          $display(
              "%0d %s DAT_IN op %0d trk %0d to %0d dirty %0d beat %0d",
              now + 1,
              name(),
              dati_flit.opcode,
              dati_flit.trk,
              dati_flit.fwd_agent,
              dati_flit.dirty,
              dati_flit.beat
          );
        dati_credits--;
      end

      // keep the cache within its capacity with Evict or a silent drop
      if (capacity > 0 && cache.size() > capacity) begin
        while (fill_order.size() > 0) begin
          line_t victim = fill_order.pop_front();
          if (cache.exists(victim) && !busy.exists(victim)) begin
            if (cache[victim].st inside {CS_E, CS_S}) void'(request(REQ_EVICT, victim, '0));
            else if (is_dirty_state(cache[victim].st))
              void'(request(REQ_WRITE_BACK_FULL, victim, '0));
            break;
          end
        end
      end
    endfunction
  endclass

  class nhn_tb_env;
    nhn_tb_ref   model;
    nhn_tb_agent agents[NumAgents];

    function new();
      model = new();
      atomic_ref = new(model);
      retry_stats = new();
      foreach (agents[a]) begin
        agents[a] = new(a, model);
        agents[a].owner = this;
      end
    endfunction

    function void reset();
      foreach (agents[a]) agents[a].reset();
      touched.delete();
    endfunction

    // lines whose state changed in any agent this cycle
    bit touched[line_t];

    function void touch(line_t line);
      touched[line] = 1;
    endfunction

    // run every cycle: a line can change only where it was touched
    function void check_touched();
      foreach (touched[line]) begin
        check_line(line);
        check_data(line);
      end
      touched.delete();
    endfunction

    function void check_data(line_t line);
      if (!model.latest.exists(line)) return;
      foreach (agents[a]) begin
        if (agents[a].cache.exists(
                line
            ) && !agents[a].snoop_pending(
                line, 1
            ) && model.live(
                line, agents[a].cache[line].since
            ) && !model.possible(
                line, agents[a].cache[line].data
            )) begin
          fail($sformatf(
               "agent %0d holds line %h in %s with a stale value",
               a,
               line,
               state_name(
                   agents[a].cache[line].st
               )
               ));
        end
      end
    endfunction

    // single writer or many readers, counting a copy as gone once an invalidating snoop for it is issued
    function void check_line(line_t line);
      int owners = 0;
      int writers = 0;
      int copies = 0;
      string who = "";
      foreach (agents[a]) begin
        cstate_e st;
        if (agents[a].snoop_pending(line, 1)) continue;
        st = agents[a].state(line);
        if (agents[a].copy_back.exists(line) && agents[a].copy_back[line].st != CS_I) begin
          st = agents[a].copy_back[line].st;
        end
        if (st == CS_I) continue;
        copies++;
        if (st inside {CS_M, CS_E, CS_O}) owners++;
        if (st inside {CS_M, CS_E}) writers++;
        who = {who, $sformatf(" %0d:%s", a, state_name(st))};
      end
      if (owners > 1 || (writers > 0 && copies > 1)) begin
        fail($sformatf("single-writer rule broken on line %h:%s", line, who));
      end
    endfunction

    // a final check also compares the copies still waiting for an I/O write's invalidation
    function void check_all(bit final_check = 0);
      bit seen[line_t];
      foreach (agents[a]) begin
        foreach (agents[a].cache[line]) begin
          if (!seen.exists(line)) begin
            seen[line] = 1;
            check_line(line);
          end
          if (model.latest.exists(
                  line
              ) && !agents[a].snoop_pending(
                  line, 1
              ) && (final_check || model.live(
                  line, agents[a].cache[line].since
              )) && !model.possible(
                  line, agents[a].cache[line].data
              )) begin
            fail($sformatf(
                 "agent %0d holds line %h in %s with a stale value",
                 a,
                 line,
                 state_name(
                     agents[a].cache[line].st
                 )
                 ));
          end
        end
      end
    endfunction

    function bit idle();
      foreach (agents[a]) if (!agents[a].idle()) return 0;
      return 1;
    endfunction

    // a request to the line from another agent has been sent and not completed
    function bit request_sent(line_t line, int except);
      foreach (agents[a])
        if (a != except && agents[a].busy.exists(line) && agents[a].busy[line].sent &&
            !agents[a].busy[line].done)
          return 1;
      return 0;
    endfunction
  endclass

  `include "nhn_tb_atomic.svh"
  `include "nhn_tb_retry.svh"

endpackage
