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
  line_data_t seen[$];
endclass

// Each atomic is applied to the model at the first of its memory write and its CompData, so
// that a later reader never races the requester's CompData. A result equal to the old word
// cannot be told from another write of the line, so such an atomic is judged at its CompData
// against every value the line held since its operand went out.
class nhn_tb_atomic_ref;
  nhn_tb_ref model;
  nhn_tb_atomic_rec pending[$];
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
  endfunction

  function void start(nhn_tb_txn txn);
    nhn_tb_atomic_rec rec = new();
    rec.txn = txn;
    pending.push_back(rec);
  endfunction

  // called before the model changes a line
  function void note(line_t line);
    foreach (pending[k]) begin
      if (pending[k].txn.line == line && !pending[k].applied)
        pending[k].seen.push_back(model.value(line));
    end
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

  // settle the value the atomic saw and place the I/O writes it saw, then record its line as an
  // agent change, so that an I/O write placed later at its B keeps the value without it
  // possible, and in the history that I/O reads are checked against
  function void apply(line_t line, line_data_t base, int tag, line_data_t after);
    model.settle(line, base);
    if (tag >= 0) model.io_commit(line, tag, 0, 1);
    note(line);
    model.first_note(line);
    model.latest[line] = after;
    model.alternatives.delete(line);
    model.agent_change[line] = now;
    model.note(line);
  endfunction

  // a full-line memory write seen at the AXI port
  function void observe_write(line_t line, line_data_t data);
    line_data_t values[$];
    line_data_t bases[$];
    int tags[$];
    priors(line, values, bases, tags);
    foreach (pending[k]) begin
      nhn_tb_atomic_rec rec = pending[k];
      if (rec.applied || rec.txn.line != line) continue;
      foreach (values[n]) begin
        line_data_t after = expected_line(rec.txn, values[n]);
        if (after == values[n] || data != after) continue;
        rec.applied = 1;
        rec.expect_old = line_word(values[n], rec.txn.offset);
        apply(line, bases[n], tags[n], after);
        applied_at_write++;
        return;
      end
    end
  endfunction

  function void complete(nhn_tb_txn txn, word_t old, bit err);
    nhn_tb_atomic_rec rec;
    int index = -1;
    foreach (pending[k]) if (pending[k].txn == txn) index = k;
    if (index < 0) begin
      fail($sformatf("agent %0d: CompData for an atomic that never received CompDBIDResp", txn.agent
           ));
      return;
    end
    rec = pending[index];
    pending.delete(index);
    completed++;
    if (op_count.exists(txn.op)) op_count[txn.op]++;
    else op_count[txn.op] = 1;
    txn.old_value = old;

    // a read error leaves the line as it was, and the final memory check now covers it
    if (err) begin
      errors++;
      if (rec.applied) begin
        fail($sformatf(
             "agent %0d: atomic on line %h returned a read error but wrote memory",
             txn.agent,
             txn.line
             ));
      end
      model.latest[txn.line] = model.value(txn.line);
      return;
    end

    if (rec.applied) begin
      if (old != rec.expect_old) begin
        fail($sformatf(
             "agent %0d: atomic opcode %0d on line %h returned %h, expected %h",
             txn.agent,
             txn.op,
             txn.line,
             old,
             rec.expect_old
             ));
      end
      return;
    end

    // not seen at the memory port yet, or a result equal to the old word
    begin
      line_data_t now_value = model.value(txn.line);
      line_data_t values[$];
      line_data_t bases[$];
      int tags[$];
      priors(txn.line, values, bases, tags);
      foreach (values[n]) begin
        if (line_word(values[n], txn.offset) == old) begin
          apply(txn.line, bases[n], tags[n], expected_line(txn, values[n]));
          applied_at_data++;
          return;
        end
      end
      foreach (rec.seen[k]) begin
        if (line_word(
                rec.seen[k], txn.offset
            ) == old && atomic_result(
                txn.op, old, txn.operand, txn.compare
            ) == old)
          return;
      end
      fail($sformatf(
           "agent %0d: atomic opcode %0d on line %h returned %h, the line holds %h and no memory write carried the result",
           txn.agent,
           txn.op,
           txn.line,
           old,
           line_word(
               now_value, txn.offset
           )
           ));
    end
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
