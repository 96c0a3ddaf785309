`include "nhn_assert.svh"

module nhn_snoop
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    // agents that new snoops may target, and agents whose SNP credits run
    input  agent_mask_t                   connected_i,
    input  agent_mask_t                   port_connected_i,
    // live trackers and their lines, for the error log
    input  trk_mask_t                     trk_busy_i,
    input  line_t       [NumTrackers-1:0] trk_line_i,
    // snoop requests: P4 first, then deferred ones from the trackers
    input  logic                          p4_snp_valid_i,
    input  snp_req_t                      p4_snp_i,
    input  logic                          trk_snp_valid_i,
    input  snp_req_t                      trk_snp_i,
    output logic                          trk_snp_ready_o,
    // SNP channel
    output agent_mask_t                   snp_valid_o,
    output snp_flit_t   [  NumAgents-1:0] snp_flit_o,
    input  agent_mask_t                   snp_credit_i,
    // snoop responses taken from RSP_IN
    input  logic        [   RspLanes-1:0] rsp_valid_i,
    input  rsp_lane_t   [   RspLanes-1:0] rsp_lane_i,
    // collected results per tracker
    output trk_mask_t                     snp_done_o,
    output snp_sum_t    [NumTrackers-1:0] snp_sum_o,
    // trackers with a snoop not yet sent on SNP
    output trk_mask_t                     snp_unissued_o,
    // agents that owe a snoop response or have a snoop waiting
    output agent_mask_t                   snp_owed_o,
    // protocol errors found here
    output logic                          err_valid_o,
    output err_t                          err_o,
    output err_num_t                      err_num_o
);

  localparam int unsigned LaneMembers = (NumAgents + RspLanes - 1) / RspLanes;
  localparam int unsigned MemberW = (LaneMembers > 1) ? $clog2(LaneMembers) : 1;
  localparam int unsigned LaneShift = $clog2(RspLanes);
  localparam int unsigned TrkLoW = TrkW / 2;
  localparam int unsigned TrkHiW = TrkW - TrkLoW;
  localparam int unsigned OpW = $bits(snp_op_e);
  localparam int unsigned NumPairs = NumTrackers * (NumTrackers - 1) / 2;

  // tracker index to one-hot, through two predecoded halves
  function automatic trk_mask_t trk_decode(trk_t trk);
    logic [2**TrkLoW-1:0] low;
    logic [2**TrkHiW-1:0] high;
    low  = (2 ** TrkLoW)'(1) << trk[TrkLoW-1:0];
    high = (2 ** TrkHiW)'(1) << trk[TrkW-1:TrkLoW];
    for (int unsigned trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin
      trk_decode[trk_idx] = high[trk_idx>>TrkLoW] && low[trk_idx%(2**TrkLoW)];
    end
  endfunction

  // per-tracker snoop state
  agent_mask_t [NumTrackers-1:0] issue_q;
  agent_mask_t [NumTrackers-1:0] issue_d;
  agent_mask_t [NumTrackers-1:0] answer_q;
  agent_mask_t [NumTrackers-1:0] answer_d;
  snp_sum_t    [NumTrackers-1:0] sum_q;
  snp_sum_t    [NumTrackers-1:0] sum_d;
  trk_mask_t                     done_q;
  trk_mask_t                     done_d;

  // per-tracker snoop payload, written when a request is taken
  snp_op_e     [NumTrackers-1:0] op_q;
  line_t       [NumTrackers-1:0] line_q;
  agent_mask_t [NumTrackers-1:0] fwd_q;
  agent_t      [NumTrackers-1:0] fwd_agent_q;
  txn_t        [NumTrackers-1:0] fwd_txn_q;

  // incoming request
  logic                          in_valid;
  snp_req_t                      in_req;
  agent_mask_t                   in_targets;
  agent_mask_t                   in_fwd;
  agent_mask_t                   p4_targets;
  agent_mask_t                   p4_gated;
  logic                          p4_straight;
  trk_mask_t                     p4_take;
  trk_mask_t                     in_take;

  // stored snoop pick and load
  trk_mask_t   [  NumAgents-1:0] pending;
  trk_mask_t   [  NumAgents-1:0] fwd_column;
  agent_mask_t                   port_free;
  agent_mask_t                   port_seen_q;
  logic        [   NumPairs-1:0] older_q;
  logic        [   NumPairs-1:0] older_d;
  trk_mask_t   [NumTrackers-1:0] ahead;
  trk_mask_t                     stored_want_q;
  trk_mask_t                     stored_want_d;
  trk_mask_t                     stored_gnt;
  trk_t                          stored_trk;
  logic        [        OpW-1:0] stored_op;
  line_t                         stored_line;
  agent_t                        stored_fwd_agent;
  txn_t                          stored_fwd_txn;
  agent_mask_t                   load;
  snp_flit_t   [  NumAgents-1:0] load_flit;
  agent_mask_t                   load_gate;

  // issue per agent
  agent_mask_t                   held_valid;
  trk_t        [  NumAgents-1:0] held_trk;
  agent_mask_t                   held_stuck;
  agent_mask_t                   held_gated;
  trk_mask_t   [  NumAgents-1:0] held_onehot;
  agent_mask_t                   port_release;
  agent_mask_t                   bypass_valid;
  agent_mask_t                   bypass_ready;
  agent_mask_t                   bypass_taken;
  snp_flit_t   [  NumAgents-1:0] bypass_flit;

  // snoops not yet sent, per tracker
  trk_mask_t                     held_column;
  trk_mask_t                     stuck_column;
  trk_mask_t                     ready_column;
  trk_mask_t                     unissued_q;
  trk_mask_t                     unissued_d;

  // response collection
  trk_mask_t   [   RspLanes-1:0] lane_trk;
  logic        [   RspLanes-1:0] lane_ok;
  logic        [   RspLanes-1:0] lane_bad;
  logic        [   RspLanes-1:0] lane_idle;
  agent_mask_t                   agent_hit;
  agent_mask_t [NumTrackers-1:0] answered;
  snp_sum_t    [NumTrackers-1:0] answered_sum;

  logic                          err_valid_q;
  logic                          err_valid_d;
  err_t                          err_q;
  err_t                          err_d;
  trk_t                          err_trk_q;
  trk_t                          err_trk_d;
  logic                          err_busy_q;
  logic                          err_busy_d;

  // select the request
  assign trk_snp_ready_o = !p4_snp_valid_i;
  assign in_valid = p4_snp_valid_i || trk_snp_valid_i;
  assign in_req = p4_snp_valid_i ? p4_snp_i : trk_snp_i;
  assign in_targets = in_req.targets & connected_i;
  assign in_fwd = in_req.fwd & in_targets;
  assign p4_targets = p4_snp_i.targets & connected_i;
  assign p4_take = p4_snp_valid_i ? trk_decode(p4_snp_i.trk) : '0;
  assign in_take = in_valid ? trk_decode(in_req.trk) : '0;

  // A forwarding SnpUnique makes its owner complete the requester in E or M, so it never leaves
  // ahead of another snoop of its transaction. It goes straight out only when every target does,
  // and a stored one is held gated in its port until it can leave together with the last.
  assign p4_gated = (p4_snp_i.op == SNP_UNIQUE) ? p4_snp_i.fwd : '0;
  assign p4_straight = ((p4_targets & ~bypass_ready) == '0);

  // Each pair of trackers keeps one age bit, set when the lower tracker took its snoop first. The
  // tracker that takes a snoop becomes the youngest.
  for (genvar row = 0; row < NumTrackers; row++) begin : g_age_row
    for (genvar col = 0; col < NumTrackers; col++) begin : g_age_col
      if (row < col) begin : g_pair
        localparam int unsigned Pair = row * NumTrackers - row * (row + 1) / 2 + col - row - 1;
        assign older_d[Pair]   = !in_take[row] && (in_take[col] || older_q[Pair]);
        assign ahead[col][row] = older_q[Pair];
        assign ahead[row][col] = !older_q[Pair];
      end else if (row == col) begin : g_self
        assign ahead[row][col] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  // The pick works from last cycle's requests, because the free flags, the request reduction
  // and the age compare over every tracker do not fit in one cycle. The tracker picked this
  // cycle keeps only the requests of ports that were not free when its request was formed,
  // since its other free ports are loaded now.
  for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_want
    assign stored_want_d[trk_idx] = ((issue_q[trk_idx] & port_free &
        (stored_gnt[trk_idx] ? ~port_seen_q : '1)) != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_want_q <= '0;
      port_seen_q   <= '0;
    end else begin
      stored_want_q <= stored_want_d;
      port_seen_q   <= port_free;
    end
  end

  // The oldest requesting tracker is chosen over all agents, and its payload is read once and
  // loaded into every free port that it still waits for, so a stored multicast leaves together.
  // The unit takes at most one request per cycle, so one read per cycle keeps up with it.
  for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_pick
    assign stored_gnt[trk_idx] = stored_want_q[trk_idx] && ((stored_want_q & ahead[trk_idx]) == '0);
  end

  always_comb begin
    stored_trk = '0;
    stored_op = '0;
    stored_line = '0;
    stored_fwd_agent = '0;
    stored_fwd_txn = '0;
    for (int unsigned trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin
      stored_trk = stored_trk | (trk_t'(trk_idx) & {TrkW{stored_gnt[trk_idx]}});
      stored_op = stored_op | (op_q[trk_idx] & {OpW{stored_gnt[trk_idx]}});
      stored_line = stored_line | (line_q[trk_idx] & {LineW{stored_gnt[trk_idx]}});
      stored_fwd_agent = stored_fwd_agent | (fwd_agent_q[trk_idx] & {AgentW{stored_gnt[trk_idx]}});
      stored_fwd_txn = stored_fwd_txn | (fwd_txn_q[trk_idx] & {TxnW{stored_gnt[trk_idx]}});
    end
  end

  // issue ports
  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_port
    for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_column
      assign pending[agent_idx][trk_idx] = issue_q[trk_idx][agent_idx];
      assign fwd_column[agent_idx][trk_idx] = fwd_q[trk_idx][agent_idx];
    end

    // A port that freed this cycle was busy in the requests that the pick worked from. It is
    // left to the next pick, so that no younger snoop reaches it ahead of one that waits for it.
    assign load[agent_idx] = port_free[agent_idx] && port_seen_q[agent_idx] &&
        ((pending[agent_idx] & stored_gnt) != '0);

    always_comb begin
      load_flit[agent_idx] = '0;
      load_flit[agent_idx].opcode = snp_op_e'(stored_op);
      load_flit[agent_idx].fwd = ((fwd_column[agent_idx] & stored_gnt) != '0);
      load_flit[agent_idx].line = stored_line;
      load_flit[agent_idx].trk = stored_trk;
      load_flit[agent_idx].fwd_agent = stored_fwd_agent;
      load_flit[agent_idx].fwd_txn_id = stored_fwd_txn;
    end

    assign load_gate[agent_idx] = load_flit[agent_idx].fwd && (snp_op_e'(stored_op) == SNP_UNIQUE);

    // only the P4 snoop goes straight to the port
    assign bypass_valid[agent_idx] = p4_snp_valid_i && p4_targets[agent_idx] &&
        (!p4_gated[agent_idx] || p4_straight);

    always_comb begin
      bypass_flit[agent_idx] = '0;
      bypass_flit[agent_idx].opcode = p4_snp_i.op;
      bypass_flit[agent_idx].fwd = p4_snp_i.fwd[agent_idx] && p4_targets[agent_idx];
      bypass_flit[agent_idx].line = p4_snp_i.line;
      bypass_flit[agent_idx].trk = p4_snp_i.trk;
      bypass_flit[agent_idx].fwd_agent = p4_snp_i.fwd_agent;
      bypass_flit[agent_idx].fwd_txn_id = p4_snp_i.fwd_txn_id;
    end

    nhn_snp_port u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .connected_i   (port_connected_i[agent_idx]),
        .credit_i      (snp_credit_i[agent_idx]),
        .free_o        (port_free[agent_idx]),
        .load_i        (load[agent_idx]),
        .load_flit_i   (load_flit[agent_idx]),
        .load_gate_i   (load_gate[agent_idx]),
        .held_valid_o  (held_valid[agent_idx]),
        .held_trk_o    (held_trk[agent_idx]),
        .held_stuck_o  (held_stuck[agent_idx]),
        .held_gated_o  (held_gated[agent_idx]),
        .release_i     (port_release[agent_idx]),
        .bypass_valid_i(bypass_valid[agent_idx]),
        .bypass_flit_i (bypass_flit[agent_idx]),
        .bypass_ready_o(bypass_ready[agent_idx]),
        .bypass_taken_o(bypass_taken[agent_idx]),
        .snp_valid_o   (snp_valid_o[agent_idx]),
        .snp_flit_o    (snp_flit_o[agent_idx])
    );
  end

  // held snoops per tracker
  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_held
    assign held_onehot[agent_idx] = held_valid[agent_idx] ? trk_decode(held_trk[agent_idx]) : '0;
  end

  always_comb begin
    held_column  = '0;
    stuck_column = '0;
    for (int unsigned agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin
      held_column  = held_column | held_onehot[agent_idx];
      stuck_column = stuck_column | (held_stuck[agent_idx] ? held_onehot[agent_idx] : '0);
    end
  end

  // A tracker is ready once every snoop of its own is in a port that has a credit. Its gated
  // snoops are released then and leave in the next cycle, when the others have left or leave
  // with them, because a held snoop that is not gated leaves in the cycle it has a credit.
  for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_ready
    assign ready_column[trk_idx] = (issue_q[trk_idx] == '0) && !stuck_column[trk_idx];
  end

  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_release
    assign port_release[agent_idx] = held_gated[agent_idx] &&
        ((held_onehot[agent_idx] & ready_column) != '0);
  end

  // The flag is set from the cycle after a snoop request is taken with a target stored and
  // stays set until the cycle after the tracker's last snoop leaves. A deferred request never
  // goes straight to a port, so it stores a target whenever one of its targets is connected.
  logic trk_stored;

  assign trk_stored = !p4_snp_valid_i && ((trk_snp_i.targets & connected_i) != '0);

  for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_unissued
    assign unissued_d[trk_idx] = (issue_q[trk_idx] != '0) || held_column[trk_idx] ||
        (p4_take[trk_idx] && ((p4_targets & ~bypass_taken) != '0)) ||
        (in_take[trk_idx] && trk_stored);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unissued_q <= '0;
    end else begin
      unissued_q <= unissued_d;
    end
  end

  assign snp_unissued_o = unissued_q;

  // Lane k carries only the agents whose index is k modulo RspLanes, so each lane looks up
  // the snoop state of those agents alone.
  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_lane
    logic [NumTrackers-1:0][LaneMembers-1:0] answer_view;
    logic [NumTrackers-1:0][LaneMembers-1:0] issue_view;
    logic [LaneMembers-1:0]                  member_held;
    trk_t [LaneMembers-1:0]                  member_trk;
    logic [    MemberW-1:0]                  member;
    trk_t                                    trk;
    logic                                    held;

    for (genvar slot = 0; slot < LaneMembers; slot++) begin : g_member
      localparam int unsigned Agent = lane + slot * RspLanes;

      if (Agent < NumAgents) begin : g_agent
        for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_view
          assign answer_view[trk_idx][slot] = answer_q[trk_idx][Agent];
          assign issue_view[trk_idx][slot]  = issue_q[trk_idx][Agent];
        end
        assign member_held[slot] = held_valid[Agent];
        assign member_trk[slot]  = held_trk[Agent];
      end else begin : g_none
        for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_view
          assign answer_view[trk_idx][slot] = 1'b0;
          assign issue_view[trk_idx][slot]  = 1'b0;
        end
        assign member_held[slot] = 1'b0;
        assign member_trk[slot]  = '0;
      end
    end

    if (LaneMembers > 1) begin : g_members
      assign member = MemberW'(rsp_lane_i[lane].agent >> LaneShift);
    end else begin : g_single
      assign member = '0;
    end
    assign trk = rsp_lane_i[lane].flit.trk;
    assign held = member_held[member] && (member_trk[member] == trk);
    assign lane_trk[lane] = trk_decode(trk);

    assign lane_ok[lane] = rsp_valid_i[lane] && answer_view[trk][member] &&
        !issue_view[trk][member] && !held;
    assign lane_bad[lane] = rsp_valid_i[lane] && !lane_ok[lane];
    assign lane_idle[lane] = !trk_busy_i[trk];

    `NHN_ASSERT(a_snp_lane_agent,
                !rsp_valid_i[lane] || (int'(rsp_lane_i[lane].agent) % RspLanes == lane))
  end

  // responses per tracker
  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_hit
    assign agent_hit[agent_idx] = lane_ok[agent_idx%RspLanes] &&
        (rsp_lane_i[agent_idx%RspLanes].agent == agent_t'(agent_idx));
  end

  always_comb begin
    for (int unsigned trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin
      for (int unsigned agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin
        answered[trk_idx][agent_idx] = agent_hit[agent_idx] &&
            lane_trk[agent_idx%RspLanes][trk_idx];
      end
      answered_sum[trk_idx] = '0;
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        if (lane_ok[lane] && lane_trk[lane][trk_idx]) begin
          answered_sum[trk_idx].fwded = answered_sum[trk_idx].fwded | rsp_lane_i[lane].flit.fwded;
          answered_sum[trk_idx].data_home = answered_sum[trk_idx].data_home |
              rsp_lane_i[lane].flit.data_home;
          answered_sum[trk_idx].dirty = answered_sum[trk_idx].dirty | rsp_lane_i[lane].flit.dirty;
        end
      end
    end
  end

  // tracker state update
  always_comb begin
    for (int unsigned trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin
      if (in_take[trk_idx]) begin
        issue_d[trk_idx] = in_targets & ~bypass_taken;
        answer_d[trk_idx] = in_targets;
        sum_d[trk_idx] = '0;
        done_d[trk_idx] = (in_targets == '0);
      end else begin
        issue_d[trk_idx] = stored_gnt[trk_idx] ? (issue_q[trk_idx] & ~load) : issue_q[trk_idx];
        answer_d[trk_idx] = answer_q[trk_idx] & ~answered[trk_idx];
        sum_d[trk_idx] = sum_q[trk_idx] | answered_sum[trk_idx];
        done_d[trk_idx] = (answer_q[trk_idx] != '0) && (answer_d[trk_idx] == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      answer_q <= '0;
      sum_q <= '0;
      done_q <= '0;
    end else begin
      issue_q <= issue_d;
      answer_q <= answer_d;
      sum_q <= sum_d;
      done_q <= done_d;
    end
  end

  // payload is not reset because answer_q marks the trackers that hold a snoop
  always_ff @(posedge clk_i) begin
    for (int unsigned trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin
      if (in_take[trk_idx]) begin
        op_q[trk_idx] <= in_req.op;
        line_q[trk_idx] <= in_req.line;
        fwd_q[trk_idx] <= in_fwd;
        fwd_agent_q[trk_idx] <= in_req.fwd_agent;
        fwd_txn_q[trk_idx] <= in_req.fwd_txn_id;
      end
    end
  end

  assign snp_done_o = done_q;
  assign snp_sum_o  = sum_q;

  always_comb begin
    snp_owed_o = '0;
    for (int unsigned trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin
      snp_owed_o = snp_owed_o | answer_q[trk_idx];
    end
  end

  // only the lowest bad lane is logged
  always_comb begin
    err_valid_d = 1'b0;
    err_d = '0;
    err_trk_d = '0;
    err_busy_d = 1'b0;
    for (int lane = RspLanes - 1; lane >= 0; lane--) begin
      if (lane_bad[lane]) begin
        err_valid_d = 1'b1;
        err_d.kind  = lane_idle[lane] ? ERR_IDLE_TRK : ERR_NOT_SNOOPED;
        err_d.src   = src_t'(rsp_lane_i[lane].agent);
        err_trk_d   = rsp_lane_i[lane].flit.trk;
        err_busy_d  = !lane_idle[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      err_trk_q <= '0;
      err_busy_q <= 1'b0;
    end else begin
      err_valid_q <= err_valid_d;
      err_q <= err_d;
      err_trk_q <= err_trk_d;
      err_busy_q <= err_busy_d;
    end
  end

  // The line is read a cycle after the bad response, from the registered tracker index. A
  // tracker that frees in the response cycle is not written again before then.
  always_comb begin
    err_o = err_q;
    err_o.addr = err_busy_q ? {trk_line_i[err_trk_q], LineOffW'(0)} : '0;
  end

  assign err_valid_o = err_valid_q;

  // every bad lane is counted
  err_num_t err_num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_num_q <= '0;
    end else begin
      err_num_q <= err_num_t'($countones(lane_bad));
    end
  end

  assign err_num_o = err_num_q;

  logic unused_init_done;
  assign unused_init_done = init_done_i;

  // checks
  for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_trk_check
    `NHN_ASSERT(a_snp_issue_within_answer, (issue_q[trk_idx] & ~answer_q[trk_idx]) == '0)
    `NHN_ASSERT_NEVER(a_snp_request_while_busy, in_take[trk_idx] && (answer_q[trk_idx] != '0))
    `NHN_ASSERT_NEVER(a_snp_owed_idle, (answer_q[trk_idx] != '0) && !trk_busy_i[trk_idx])
  end

  // no forwarding SnpUnique leaves while a snoop of its transaction stays behind
  trk_mask_t left_behind;

  always_comb begin
    left_behind = '0;
    for (int unsigned agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin
      if (!snp_valid_o[agent_idx]) begin
        left_behind = left_behind | held_onehot[agent_idx];
      end
    end
    for (int unsigned trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin
      if (issue_q[trk_idx] != '0) begin
        left_behind[trk_idx] = 1'b1;
      end
    end
    if (p4_snp_valid_i && ((p4_targets & ~bypass_taken) != '0)) begin
      left_behind = left_behind | p4_take;
    end
  end

  for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_flag_check
    `NHN_ASSERT(a_snp_unissued_flag,
                unissued_q[trk_idx] || ((issue_q[trk_idx] == '0) && !held_column[trk_idx]))
  end

  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_agent_check
    `NHN_ASSERT_NEVER(a_snp_fwd_unique_first,
                      snp_valid_o[agent_idx] && snp_flit_o[agent_idx].fwd &&
                      (snp_flit_o[agent_idx].opcode == SNP_UNIQUE) &&
                      left_behind[snp_flit_o[agent_idx].trk])
    `NHN_ASSERT_NEVER(a_snp_held_pending,
                      held_valid[agent_idx] && pending[agent_idx][held_trk[agent_idx]])
    `NHN_ASSERT_NEVER(a_snp_held_unowed,
                      held_valid[agent_idx] && !answer_q[held_trk[agent_idx]][agent_idx])
    `NHN_ASSERT_NEVER(a_snp_port_store_order,
                      load[agent_idx] && ((pending[agent_idx] & ahead[stored_trk]) != '0))
  end

  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_lane_check
    for (genvar other = lane + 1; other < RspLanes; other++) begin : g_pair
      `NHN_ASSERT_NEVER(a_snp_lanes_distinct_agents,
                        rsp_valid_i[lane] && rsp_valid_i[other] &&
                        (rsp_lane_i[lane].agent == rsp_lane_i[other].agent))
    end
    `NHN_ASSERT_NEVER(a_snp_lane_opcode,
                      rsp_valid_i[lane] && (rsp_lane_i[lane].flit.opcode != RSPI_SNP_RESP))
  end

  `NHN_ASSERT(a_snp_fwd_within_targets,
              !p4_snp_valid_i || ((p4_snp_i.fwd & ~p4_snp_i.targets) == '0))
  `NHN_ASSERT(a_snp_trk_fwd_within_targets,
              !trk_snp_valid_i || ((trk_snp_i.fwd & ~trk_snp_i.targets) == '0))
  `NHN_ASSERT(a_snp_bypass_only_offered, (bypass_taken & ~bypass_valid) == '0)
  `NHN_ASSERT(a_snp_pick_when_wanted, (stored_gnt != '0) == (stored_want_q != '0))
  `NHN_ASSERT(a_snp_pick_pending, (stored_gnt == '0) || (issue_q[stored_trk] != '0))
  `NHN_ASSERT(a_snp_pick_drop_keeps,
              (stored_gnt == '0) || (load != '0) || (issue_d[stored_trk] == issue_q[stored_trk]))
  `NHN_ASSERT_NEVER(a_snp_load_not_pending, (load & ~issue_q[stored_trk]) != '0)
  `NHN_ASSERT_ONEHOT0(a_snp_pick_onehot, stored_gnt)
  `NHN_ASSERT_KNOWN(a_snp_done_known, snp_done_o)

endmodule
