typedef logic [63:0] word_t;

// the word an atomic leaves behind
function automatic word_t atomic_result(req_op_e op, word_t old, word_t operand, word_t compare);
  case (op)
    REQ_ATOMIC_ADD: return old + operand;
    REQ_ATOMIC_SWAP: return operand;
    REQ_ATOMIC_COMPARE: return (old == compare) ? operand : old;
    REQ_ATOMIC_SMAX: return ($signed(operand) > $signed(old)) ? operand : old;
    REQ_ATOMIC_SMIN: return ($signed(operand) < $signed(old)) ? operand : old;
    REQ_ATOMIC_UMAX: return (operand > old) ? operand : old;
    REQ_ATOMIC_UMIN: return (operand < old) ? operand : old;
    default: return old;
  endcase
endfunction

function automatic word_t line_word(line_data_t data, logic [LineOffW-1:0] offset);
  return data[{offset[LineOffW-1:3], 6'd0}+:64];
endfunction

function automatic line_data_t with_word(line_data_t data, logic [LineOffW-1:0] offset,
                                         word_t word);
  data[{offset[LineOffW-1:3], 6'd0}+:64] = word;
  return data;
endfunction

class nhn_tb_atomic_rec;
  nhn_tb_txn txn;
  bit applied;
  word_t expect_old;
  line_data_t result;
endclass

// An atomic is placed in its line's order at the first of its memory write and its CompData on
// DAT_OUT. The line stays blocked until the CompData has left and the write holds its
// write-tracking entry, so no later request has changed the line by then. The value before
// the atomic is the line's one value, except where the order is free: an I/O write not yet
// answered with B, and values still possible from such a write against an earlier agent
// change. The atomic's old word settles them where it tells them apart.
class nhn_tb_atomic_ref;
  nhn_tb_ref model;
  nhn_tb_atomic_rec pending[$];

  // atomics placed at their CompData whose memory write has not been seen yet
  nhn_tb_atomic_rec unwritten[$];

  // the latest memory write of each line, which can be seen before the CompData is taken
  line_data_t written[line_t];
  longint unsigned written_cycle[line_t];
  int unsigned applied_at_write;
  int unsigned applied_at_data;
  int unsigned completed;
  int unsigned errors;
  int unsigned op_count[req_op_e];

  function new(nhn_tb_ref model);
    this.model = model;
  endfunction

  function void clear();
    pending.delete();
    unwritten.delete();
    written.delete();
    written_cycle.delete();
  endfunction

  function void start(nhn_tb_txn txn);
    nhn_tb_atomic_rec rec = new();
    rec.txn = txn;
    pending.push_back(rec);
  endfunction

  function int find(nhn_tb_txn txn);
    foreach (pending[k]) if (pending[k].txn == txn) return k;
    return -1;
  endfunction

  function line_data_t expected_line(nhn_tb_txn txn, line_data_t prior);
    word_t old = line_word(prior, txn.offset);
    return with_word(prior, txn.offset, atomic_result(txn.op, old, txn.operand, txn.compare));
  endfunction

  // The line before an atomic: the latest value or one still possible, each with none or the
  // oldest few of the I/O writes that the port has taken but the model has not yet placed. An
  // I/O write can be done at the home, and seen by the atomic, long before its burst's B.
  function void priors(line_t line, output line_data_t values[$], output line_data_t bases[$],
                       output int tags[$]);
    line_data_t starts[$];
    values.delete();
    bases.delete();
    tags.delete();
    starts.push_back(model.value(line));
    if (model.alternatives.exists(line))
      foreach (model.alternatives[line][k]) starts.push_back(model.alternatives[line][k]);
    foreach (starts[b]) begin
      line_data_t value = starts[b];
      values.push_back(value);
      bases.push_back(starts[b]);
      tags.push_back(-1);
      if (!model.io_pending.exists(line)) continue;
      foreach (model.io_pending[line][k]) begin
        value = model.merge(value, model.io_pending[line][k].data, model.io_pending[line][k].strobe);
        values.push_back(value);
        bases.push_back(starts[b]);
        tags.push_back(int'(model.io_pending[line][k].tag));
      end
    end
  endfunction

  // Place the atomic after the priors that match. One match settles the value the atomic saw
  // and the I/O writes it saw. Matches from several bases leave the results of all of them
  // possible, with no I/O write placed, because the transfer did not show which base held.
  function void apply(nhn_tb_txn txn, line_data_t values[$], line_data_t bases[$], int tags[$],
                      int hits[$]);
    line_t line = txn.line;
    line_data_t results[$];
    bit one_base = 1;
    if (verbose)
      $display("%0d atomic agent %0d txn %0d opcode %0d line %h old %h, %0d of %0d priors match",
               now, txn.agent, txn.id, txn.op, line, line_word(values[hits[0]], txn.offset),
               hits.size(), values.size());
    foreach (hits[m]) if (bases[hits[m]] != bases[hits[0]]) one_base = 0;
    if (one_base) begin
      model.settle(line, bases[hits[0]]);
      if (tags[hits[0]] >= 0) model.io_commit(line, tags[hits[0]], 0, 1);
      results.push_back(expected_line(txn, values[hits[0]]));
    end else begin
      foreach (hits[m]) begin
        line_data_t after = expected_line(txn, values[hits[m]]);
        bit known = 0;
        foreach (results[r]) if (results[r] == after) known = 1;
        if (tags[hits[m]] < 0 && !known) results.push_back(after);
      end
    end

    // an agent change, so that an I/O write placed later at its B keeps the value without it
    // possible, and in the history that I/O reads are checked against
    model.first_note(line);
    model.latest[line] = results[0];
    model.alternatives.delete(line);
    if (results.size() > 1) model.alternatives[line] = results[1:$];
    model.agent_change[line] = now;
    model.note(line);
  endfunction

  // a full-line memory write seen at the AXI port
  function void observe_write(line_t line, line_data_t data);
    line_data_t values[$];
    line_data_t bases[$];
    int tags[$];
    written[line] = data;
    written_cycle[line] = now;

    // An atomic placed at its CompData writes its result at its turn. A write of a value the
    // line held earlier can belong to a request ordered ahead of it, because a write-back can
    // still wait for AW or W while an atomic that took snoop data sends its CompData.
    foreach (unwritten[k]) begin
      nhn_tb_atomic_rec rec = unwritten[k];
      bit earlier = 0;
      if (rec.txn.line != line) continue;
      if (data == rec.result) begin
        unwritten.delete(k);
        return;
      end
      if (model.history.exists(line))
        foreach (model.history[line][h]) if (model.history[line][h] == data) earlier = 1;
      if (!earlier) begin
        fail($sformatf("agent %0d: atomic opcode %0d on line %h wrote word %h to memory, expected %h%s",
                       rec.txn.agent, rec.txn.op, line, line_word(data, rec.txn.offset),
                       line_word(rec.result, rec.txn.offset),
                       line_word(data, rec.txn.offset) == line_word(rec.result, rec.txn.offset) ?
                       " and the rest of the line differs" : ""));
        unwritten.delete(k);
      end
      return;
    end

    priors(line, values, bases, tags);
    foreach (pending[k]) begin
      nhn_tb_atomic_rec rec = pending[k];
      int hits[$];
      if (rec.applied || rec.txn.line != line) continue;

      // a write that leaves the line as it was cannot be told from another write of the line
      foreach (values[n]) begin
        line_data_t after = expected_line(rec.txn, values[n]);
        if (after != values[n] && data == after) hits.push_back(n);
      end
      if (hits.size() == 0) continue;
      rec.applied = 1;
      rec.expect_old = line_word(values[hits[0]], rec.txn.offset);
      apply(rec.txn, values, bases, tags, hits);
      applied_at_write++;
      return;
    end
  endfunction

  // the first CompData beat on DAT_OUT, which carries the old word
  function void arrived(nhn_tb_txn txn, word_t old, bit err);
    nhn_tb_atomic_rec rec;
    line_data_t values[$];
    line_data_t bases[$];
    int tags[$];
    int hits[$];
    int index = find(txn);
    if (index < 0) return;
    rec = pending[index];

    // a read error leaves the line as it was, and the final memory check covers it
    if (err) begin
      if (rec.applied) begin
        fail($sformatf("agent %0d: atomic on line %h returned a read error but wrote memory",
                       txn.agent, txn.line));
      end
      rec.applied = 1;
      rec.expect_old = old;
      return;
    end

    if (rec.applied) begin
      if (old != rec.expect_old) begin
        fail($sformatf("agent %0d: atomic opcode %0d on line %h returned %h, its memory write shows %h",
                       txn.agent, txn.op, txn.line, old, rec.expect_old));
      end
      return;
    end

    priors(txn.line, values, bases, tags);
    foreach (values[n]) if (line_word(values[n], txn.offset) == old) hits.push_back(n);
    rec.applied = 1;
    rec.expect_old = old;
    if (hits.size() == 0) begin
      fail($sformatf("agent %0d: atomic opcode %0d on line %h returned %h, expected %h%s",
                     txn.agent, txn.op, txn.line, old, line_word(values[0], txn.offset),
                     values.size() > 1 ? $sformatf(" or one of %0d other possible values",
                                                   values.size() - 1) : ""));
      return;
    end
    apply(txn, values, bases, tags, hits);
    applied_at_data++;
    if (hits.size() == 1) begin
      rec.result = expected_line(txn, values[hits[0]]);
      if (!(written.exists(txn.line) && written_cycle[txn.line] >= txn.send_cycle &&
            written[txn.line] == rec.result))
        unwritten.push_back(rec);
    end
  endfunction

  // the agent takes the CompData, after its judgement at DAT_OUT
  function void complete(nhn_tb_txn txn, word_t old, bit err);
    int index = find(txn);
    if (index < 0) begin
      fail($sformatf("agent %0d: CompData for an atomic that never received CompDBIDResp", txn.agent
           ));
      return;
    end
    if (!pending[index].applied)
      fail($sformatf("agent %0d: atomic CompData taken but never seen on DAT_OUT", txn.agent));
    pending.delete(index);
    completed++;
    if (op_count.exists(txn.op)) op_count[txn.op]++;
    else op_count[txn.op] = 1;
    txn.old_value = old;
    if (err) errors++;
  endfunction
endclass

function nhn_tb_txn nhn_tb_agent::atomic(req_op_e op, line_t line, logic [2:0] word,
                                        logic [63:0] operand, logic [63:0] compare = '0,
                                        class_t qos = '0);
  nhn_tb_txn txn = request(op, line, qos);
  txn.offset = {word, 3'b000};
  txn.operand = operand;
  txn.compare = compare;
  return txn;
endfunction

// operand message, sent on CompDBIDResp
function void nhn_tb_agent::atomic_operand(nhn_tb_txn txn, trk_t trk);
  dati_flit_t flit;
  if (txn.operand_sent) begin
    fail($sformatf("%s: second CompDBIDResp for atomic txn %0d", name(), txn.id));
    return;
  end
  txn.operand_sent = 1;
  txn.trk = trk;
  atomic_ref.start(txn);
  for (int beat = 0; beat < 2; beat++) begin
    flit = '0;
    flit.opcode = DATI_ATOMIC_DATA;
    flit.trk = trk;
    flit.beat = beat[0];
    flit.last = (beat == 1);
    flit.data[63:0] = (beat == 0) ? txn.operand : txn.compare;
    dati_out.push_back(flit);
  end
endfunction

function void nhn_tb_agent::atomic_data(nhn_tb_txn txn, dato_flit_t flit);
  if (!txn.operand_sent) begin
    fail($sformatf("%s: CompData for atomic txn %0d before CompDBIDResp", name(), txn.id));
    return;
  end
  if (flit.grant != CS_I)
    fail($sformatf("%s: atomic CompData grants %s", name(), state_name(flit.grant)));
  if (flit.beat != 1'(txn.beats)) fail($sformatf("%s: atomic CompData beats out of order", name()));
  txn.data[flit.beat*BeatW+:BeatW] = flit.data;
  txn.err |= flit.err;
  txn.beats++;
  if (!flit.last) return;
  if (txn.beats != 2) fail($sformatf("%s: atomic CompData with %0d beats", name(), txn.beats));
  txn.got_data = 1;
  if (txn.err) err_data_count++;
  owner.touch(txn.line);
  if (cache.exists(txn.line))
    fail($sformatf("%s: holds line %h while its atomic completes", name(), txn.line));
  atomic_ref.complete(txn, txn.data[63:0], txn.err);
  finish(txn);
endfunction
