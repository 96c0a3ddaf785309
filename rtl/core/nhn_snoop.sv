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
    // agents that owe a snoop response or have a snoop waiting
    output agent_mask_t                   snp_owed_o,
    // protocol errors found here
    output logic                          err_valid_o,
    output err_t                          err_o,
    output err_num_t                      err_num_o
);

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
  trk_mask_t                     in_take;

  // issue per agent
  trk_mask_t   [  NumAgents-1:0] pending;
  trk_mask_t   [  NumAgents-1:0] fwd_column;
  trk_mask_t   [  NumAgents-1:0] issued;
  agent_mask_t                   bypass_valid;
  agent_mask_t                   bypass_taken;
  snp_flit_t   [  NumAgents-1:0] bypass_flit;

  // response collection
  logic        [   RspLanes-1:0] lane_ok;
  logic        [   RspLanes-1:0] lane_bad;
  logic        [   RspLanes-1:0] lane_idle;
  agent_mask_t [NumTrackers-1:0] answered;
  snp_sum_t    [NumTrackers-1:0] answered_sum;

  logic                          err_valid_q;
  logic                          err_valid_d;
  err_t                          err_q;
  err_t                          err_d;

  // select the request
  assign trk_snp_ready_o = !p4_snp_valid_i;
  assign in_valid = p4_snp_valid_i || trk_snp_valid_i;
  assign in_req = p4_snp_valid_i ? p4_snp_i : trk_snp_i;
  assign in_targets = in_req.targets & connected_i;
  assign in_fwd = in_req.fwd & in_targets;
  assign p4_targets = p4_snp_i.targets & connected_i;

  for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_take
    assign in_take[trk_idx] = in_valid && (in_req.trk == trk_t'(trk_idx));
  end

  // issue ports
  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_port
    for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_column
      assign pending[agent_idx][trk_idx] = issue_q[trk_idx][agent_idx];
      assign fwd_column[agent_idx][trk_idx] = fwd_q[trk_idx][agent_idx];
    end

    // Only the P4 snoop goes straight to the port. A deferred snoop from the trackers is stored
    // first, because its arbitration cone is too long to reach the port.
    assign bypass_valid[agent_idx] = p4_snp_valid_i && p4_targets[agent_idx];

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
        .pending_i     (pending[agent_idx]),
        .fwd_i         (fwd_column[agent_idx]),
        .op_i          (op_q),
        .line_i        (line_q),
        .fwd_agent_i   (fwd_agent_q),
        .fwd_txn_i     (fwd_txn_q),
        .issued_o      (issued[agent_idx]),
        .bypass_valid_i(bypass_valid[agent_idx]),
        .bypass_flit_i (bypass_flit[agent_idx]),
        .bypass_taken_o(bypass_taken[agent_idx]),
        .snp_valid_o   (snp_valid_o[agent_idx]),
        .snp_flit_o    (snp_flit_o[agent_idx])
    );
  end

  // check each response lane
  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      lane_ok[lane] = rsp_valid_i[lane] &&
          answer_q[rsp_lane_i[lane].flit.trk][rsp_lane_i[lane].agent] &&
          !issue_q[rsp_lane_i[lane].flit.trk][rsp_lane_i[lane].agent];
      lane_bad[lane] = rsp_valid_i[lane] && !lane_ok[lane];
      lane_idle[lane] = (answer_q[rsp_lane_i[lane].flit.trk] == '0);
    end
  end

  // responses per tracker
  always_comb begin
    for (int unsigned trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin
      answered[trk_idx] = '0;
      answered_sum[trk_idx] = '0;
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        if (lane_ok[lane] && (rsp_lane_i[lane].flit.trk == trk_t'(trk_idx))) begin
          answered[trk_idx] = answered[trk_idx] | agent_onehot(rsp_lane_i[lane].agent);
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
        for (int unsigned agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin
          issue_d[trk_idx][agent_idx] = issue_q[trk_idx][agent_idx] && !issued[agent_idx][trk_idx];
        end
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
    for (int lane = RspLanes - 1; lane >= 0; lane--) begin
      if (lane_bad[lane]) begin
        err_valid_d = 1'b1;
        err_d.kind  = lane_idle[lane] ? ERR_IDLE_TRK : ERR_NOT_SNOOPED;
        err_d.src   = src_t'(rsp_lane_i[lane].agent);
        err_d.addr  = lane_idle[lane] ? '0 : {line_q[rsp_lane_i[lane].flit.trk], LineOffW'(0)};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= err_valid_d;
      err_q <= err_d;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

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
  `NHN_ASSERT_KNOWN(a_snp_done_known, snp_done_o)

endmodule
