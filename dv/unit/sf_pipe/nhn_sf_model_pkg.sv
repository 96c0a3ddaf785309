package nhn_sf_model_pkg;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;

  // reference entry: holders are kept expanded, pointer mode keeps ptr0 and ptr1
  typedef struct {
    sf_state_e   state;
    tag_t        tag;
    bit          pair;
    agent_mask_t holders;
    int          ptr0;
    int          ptr1;
  } model_entry_t;

  typedef struct {
    act_e         act;
    bit           hit;
    int           hit_way;
    bit           alloc;
    bit           snp_valid;
    snp_op_e      snp_op;
    agent_mask_t  targets;
    agent_mask_t  fwd;
    bit           mem_read;
    bit           mem_read_if_no_fwd;
    bit           mem_read_deferred;
    bit           mem_either;
    bit           check_grant;
    cstate_e      grant;
    bit           wait_ack;
    bit           need_dbuf;
    bit           write;
    model_entry_t after;
  } expect_t;

  localparam bit PointerBuild = SfPairVector;

  function automatic model_entry_t empty_entry();
    model_entry_t entry;
    entry.state = SF_I;
    entry.tag = '0;
    entry.pair = 1'b0;
    entry.holders = '0;
    entry.ptr0 = 0;
    entry.ptr1 = 0;
    return entry;
  endfunction

  function automatic agent_mask_t pair_mask(int agent);
    agent_mask_t mask;
    mask = '0;
    mask[agent] = 1'b1;
    mask[agent^1] = 1'b1;
    return mask;
  endfunction

  function automatic agent_mask_t expand_pairs(agent_mask_t holders);
    agent_mask_t mask;
    mask = '0;
    for (int agent = 0; agent < NumAgents; agent++) begin
      if (holders[agent]) begin
        mask |= pair_mask(agent);
      end
    end
    return mask;
  endfunction

  function automatic model_entry_t single_holder(tag_t tag, int agent);
    model_entry_t entry;
    entry = empty_entry();
    entry.state = SF_U;
    entry.tag = tag;
    entry.holders[agent] = 1'b1;
    entry.ptr0 = agent;
    entry.ptr1 = agent;
    return entry;
  endfunction

  function automatic bit listed_exact(model_entry_t entry, int agent);
    if (entry.state == SF_I || entry.pair) begin
      return 1'b0;
    end
    return entry.holders[agent];
  endfunction

  function automatic bit owner_known(model_entry_t entry, output int owner);
    owner = 0;
    if (entry.pair) begin
      return 1'b0;
    end
    if (PointerBuild && entry.state inside {SF_U, SF_O}) begin
      owner = entry.ptr0;
      return 1'b1;
    end
    if (!PointerBuild && entry.state == SF_U) begin
      for (int agent = 0; agent < NumAgents; agent++) begin
        if (entry.holders[agent]) begin
          owner = agent;
        end
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic model_entry_t add_holder(model_entry_t entry, int agent);
    if (!PointerBuild || entry.pair) begin
      entry.holders |= entry.pair ? pair_mask(agent) : agent_mask_t'(1) << agent;
      return entry;
    end
    if (entry.holders[agent]) begin
      return entry;
    end
    if (entry.ptr0 == entry.ptr1) begin
      entry.ptr1 = agent;
      entry.holders[agent] = 1'b1;
      return entry;
    end

    // a third holder switches to the pair vector
    entry.pair = 1'b1;
    entry.holders = expand_pairs(entry.holders | (agent_mask_t'(1) << agent));
    return entry;
  endfunction

  function automatic model_entry_t remove_holder(model_entry_t entry, int agent);
    if (entry.state == SF_I || entry.pair || !entry.holders[agent]) begin
      return entry;
    end
    entry.holders[agent] = 1'b0;
    if (entry.holders == '0) begin
      return empty_entry();
    end
    if (!PointerBuild) begin
      return entry;
    end
    if (entry.ptr0 == agent) begin
      entry.ptr0 = entry.ptr1;
      if (entry.state == SF_O) begin
        entry.state = SF_S;
      end
    end else begin
      entry.ptr1 = entry.ptr0;
    end
    return entry;
  endfunction

  // expected outcome of a pass that found no live tracker on its line
  function automatic expect_t decide(req_op_e op, int agent, tag_t tag, bit hit, int hit_way,
                                     model_entry_t entry, agent_mask_t connected);
    expect_t exp;
    int owner;
    bit known;
    agent_mask_t others;
    bit exact;

    exp.act = ACT_EXECUTE;
    exp.hit = hit;
    exp.hit_way = hit_way;
    exp.alloc = 1'b0;
    exp.snp_valid = 1'b0;
    exp.snp_op = SNP_SHARED;
    exp.targets = '0;
    exp.fwd = '0;
    exp.mem_read = 1'b0;
    exp.mem_read_if_no_fwd = 1'b0;
    exp.mem_read_deferred = 1'b0;
    exp.mem_either = 1'b0;
    exp.check_grant = 1'b0;
    exp.grant = CS_I;
    exp.wait_ack = 1'b0;
    exp.need_dbuf = 1'b0;
    exp.write = 1'b0;
    exp.after = entry;
    if (!hit) begin
      entry = empty_entry();
    end
    others = entry.holders & ~(agent_mask_t'(1) << agent);
    known  = owner_known(entry, owner);
    exact  = listed_exact(entry, agent);

    case (op)
      REQ_READ_SHARED: begin
        exp.wait_ack = 1'b1;
        exp.check_grant = 1'b1;
        if (!hit) begin
          exp.alloc = 1'b1;
          exp.write = 1'b1;
          exp.after = single_holder(tag, agent);
          exp.mem_read = 1'b1;
          exp.grant = CS_E;
        end else if (entry.state == SF_S) begin
          exp.write = 1'b1;
          exp.after = add_holder(entry, agent);
          exp.mem_read = 1'b1;
          exp.grant = CS_S;
        end else begin
          exp.snp_valid = 1'b1;
          exp.snp_op = SNP_SHARED;
          exp.targets = known ? (agent_mask_t'(1) << owner) : others;
          exp.fwd = exp.targets;
          exp.mem_read_if_no_fwd = 1'b1;
          exp.write = 1'b1;
          exp.after = add_holder(entry, agent);
          exp.after.state = SF_O;
          exp.grant = CS_S;
        end
      end

      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: begin
        exp.wait_ack = 1'b1;
        exp.write = 1'b1;
        exp.after = single_holder(tag, agent);
        if (op == REQ_MAKE_UNIQUE || (op == REQ_CLEAN_UNIQUE && hit && exact)) begin
          exp.alloc = !hit;
          exp.snp_valid = hit;
          exp.snp_op = SNP_MAKE_INVALID;
          exp.targets = others;
          if (op == REQ_MAKE_UNIQUE) begin
            exp.check_grant = 1'b1;
            exp.grant = CS_M;
          end
        end else if (!hit) begin
          exp.alloc = 1'b1;
          exp.mem_read = 1'b1;
          exp.check_grant = 1'b1;
          exp.grant = CS_E;
        end else if (entry.state == SF_S) begin
          exp.snp_valid = 1'b1;
          exp.snp_op = SNP_UNIQUE;
          exp.targets = others;
          exp.mem_read_deferred = 1'b1;
          exp.check_grant = 1'b1;
          exp.grant = CS_E;
        end else begin
          exp.snp_valid = 1'b1;
          exp.snp_op = SNP_UNIQUE;
          exp.targets = others;
          exp.fwd = (known && owner != agent) ? (agent_mask_t'(1) << owner) : others;
          exp.mem_read_if_no_fwd = 1'b1;
        end
      end

      REQ_WRITE_BACK_FULL, REQ_EVICT: begin
        exp.need_dbuf = (op == REQ_WRITE_BACK_FULL);
        if (hit) begin
          exp.write = 1'b1;
          exp.after = remove_holder(entry, agent);
          exp.after.tag = entry.tag;
        end
        if (op == REQ_EVICT) begin
          exp.act = ACT_COMPLETE;
        end
      end

      REQ_WRITE_CLEAN_FULL: begin
        exp.need_dbuf = 1'b1;
        if (hit && PointerBuild && !entry.pair && entry.state == SF_O && entry.ptr0 == agent) begin
          exp.write = 1'b1;
          exp.after.state = SF_S;
        end
      end

      REQ_CLEAN_SHARED: begin
        exp.snp_valid = hit;
        exp.snp_op = SNP_CLEAN_SHARED;
        exp.targets = others;
        // every copy but the requester's is left clean, and the requester holds no dirty copy
        if (hit && (entry.state == SF_O || (entry.state == SF_U && !entry.holders[agent]))) begin
          exp.write = 1'b1;
          exp.after.state = SF_S;
        end
      end

      REQ_CLEAN_INVALID, REQ_MAKE_INVALID: begin
        exp.snp_valid = hit;
        exp.snp_op = (op == REQ_CLEAN_INVALID) ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
        exp.targets = others;
        if (hit) begin
          exp.write = 1'b1;
          exp.after = empty_entry();
        end
      end

      default: begin
      end
    endcase

    // disconnected agents are never snooped
    exp.targets &= connected;
    exp.fwd &= exp.targets;
    if (exp.snp_valid && exp.targets == '0) begin
      exp.snp_valid = 1'b0;
      if (exp.mem_read_if_no_fwd) begin
        exp.mem_read_if_no_fwd = 1'b0;
        exp.mem_either = 1'b1;
      end
      if (exp.mem_read_deferred) begin
        exp.mem_read_deferred = 1'b0;
        exp.mem_read = 1'b1;
      end
    end
    // memory data that grants E waits for the SnpUnique multicast to leave
    if (exp.mem_read_if_no_fwd && exp.fwd == '0) begin
      exp.mem_read_if_no_fwd = 1'b0;
      if (exp.snp_op == SNP_UNIQUE) exp.mem_read_deferred = 1'b1;
      else exp.mem_either = 1'b1;
    end
    if (!exp.snp_valid) begin
      exp.targets = '0;
      exp.fwd = '0;
    end
    return exp;
  endfunction

  function automatic string entry_str(model_entry_t entry);
    return $sformatf(
        "%s tag %h %s holders %b ptr %0d/%0d",
        entry.state.name(),
        entry.tag,
        entry.pair ? "pair" : "exact",
        entry.holders,
        entry.ptr0,
        entry.ptr1
    );
  endfunction

endpackage
