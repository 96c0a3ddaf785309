`include "nhn_assert.svh"

module nhn_rsp_in
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        init_done_i,
    input  agent_mask_t                 connected_i,
    // RSP_IN channel
    input  agent_mask_t                 rspi_valid_i,
    input  rspi_flit_t  [NumAgents-1:0] rspi_flit_i,
    output agent_mask_t                 rspi_credit_o,
    // snoop responses to the snoop unit
    output logic        [ RspLanes-1:0] snp_rsp_valid_o,
    // CompAcks to the trackers
    output logic        [ RspLanes-1:0] ack_valid_o,
    // flits of both lanes
    output rsp_lane_t   [ RspLanes-1:0] lane_o,
    // agents with a CompAck in their buffer
    output agent_mask_t                 ack_held_o,
    // protocol errors found here
    output logic                        err_valid_o,
    output err_t                        err_o,
    output err_num_t                    err_num_o
);

  localparam int unsigned SlotCountW = $clog2(RspInCredits + 1);
  localparam int unsigned LaneAgents = (NumAgents + RspLanes - 1) / RspLanes;
  localparam int unsigned LaneIdxW = (LaneAgents > 1) ? $clog2(LaneAgents) : 1;

  // per-agent buffer and credit state
  logic        [NumAgents-1:0][SlotCountW-1:0] outstanding_q;
  logic        [NumAgents-1:0][SlotCountW-1:0] outstanding_d;
  logic        [NumAgents-1:0][SlotCountW-1:0] occupancy;
  agent_mask_t                                 credit_q;
  agent_mask_t                                 credit_d;
  agent_mask_t                                 consume;
  agent_mask_t                                 push;
  agent_mask_t                                 pop;
  agent_mask_t                                 buffer_empty;
  agent_mask_t                                 buffer_full;
  rspi_flit_t  [NumAgents-1:0]                 buffer_flit;

  // per-agent errors
  agent_mask_t                                 bad_disconnected;
  agent_mask_t                                 bad_credit;
  agent_mask_t                                 bad_opcode;

  logic                                        err_valid_q;
  logic                                        err_valid_d;
  err_t                                        err_q;
  err_t                                        err_d;

  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_agent
    logic has_credit;
    logic good_opcode;

    assign has_credit = (outstanding_q[agent_idx] != '0);
    assign good_opcode = (rspi_flit_i[agent_idx].opcode inside {RSPI_SNP_RESP, RSPI_COMP_ACK});

    // admission
    assign bad_disconnected[agent_idx] = rspi_valid_i[agent_idx] && !connected_i[agent_idx];
    assign bad_credit[agent_idx] = rspi_valid_i[agent_idx] && connected_i[agent_idx] && !has_credit;
    assign consume[agent_idx] = rspi_valid_i[agent_idx] && connected_i[agent_idx] && has_credit;
    assign bad_opcode[agent_idx] = consume[agent_idx] && !good_opcode;
    assign push[agent_idx] = consume[agent_idx] && good_opcode;

    nhn_fifo #(
        .Depth (RspInCredits),
        .data_t(rspi_flit_t)
    ) u_buffer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[agent_idx]),
        .data_i (rspi_flit_i[agent_idx]),
        .full_o (buffer_full[agent_idx]),
        .pop_i  (pop[agent_idx]),
        .data_o (buffer_flit[agent_idx]),
        .empty_o(buffer_empty[agent_idx]),
        .count_o(occupancy[agent_idx])
    );

    // credit return, one per cycle while a free slot is not yet offered
    always_comb begin
      credit_d[agent_idx] = init_done_i && connected_i[agent_idx] &&
          (occupancy[agent_idx] + outstanding_q[agent_idx] < SlotCountW'(RspInCredits));
      if (!connected_i[agent_idx]) begin
        outstanding_d[agent_idx] = '0;
      end else begin
        outstanding_d[agent_idx] = outstanding_q[agent_idx] +
            SlotCountW'(credit_d[agent_idx]) - SlotCountW'(consume[agent_idx]);
      end
    end

    // CompAcks in the buffer
    logic [SlotCountW-1:0] acks_q;
    logic                  ack_push;
    logic                  ack_pop;

    assign ack_push = push[agent_idx] && (rspi_flit_i[agent_idx].opcode == RSPI_COMP_ACK);
    assign ack_pop  = pop[agent_idx] && (buffer_flit[agent_idx].opcode == RSPI_COMP_ACK);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acks_q <= '0;
      end else begin
        acks_q <= acks_q + SlotCountW'(ack_push) - SlotCountW'(ack_pop);
      end
    end

    assign ack_held_o[agent_idx] = (acks_q != '0);

    `NHN_ASSERT(a_rspi_acks_bounded, acks_q <= occupancy[agent_idx])
    `NHN_ASSERT_NEVER(a_rspi_push_full, push[agent_idx] && buffer_full[agent_idx])
    `NHN_INVARIANT(i_rspi_slots,
                   32'(occupancy[agent_idx]) + 32'(outstanding_q[agent_idx]) <= RspInCredits)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      credit_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      credit_q <= credit_d;
    end
  end

  assign rspi_credit_o = credit_q;

  // lane k serves the agents whose index is k modulo RspLanes
  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_lane
    localparam int unsigned Members = (lane < NumAgents) ?
        (NumAgents - lane + RspLanes - 1) / RspLanes : 0;

    if (Members == 0) begin : g_unused
      assign snp_rsp_valid_o[lane] = 1'b0;
      assign ack_valid_o[lane] = 1'b0;
      assign lane_o[lane] = '0;
    end else begin : g_used
      logic       [ Members-1:0] request;
      logic       [ Members-1:0] grant;
      logic       [LaneIdxW-1:0] member;
      logic                      lane_valid;
      agent_t                    lane_agent;
      rspi_flit_t [ Members-1:0] member_flit;
      rspi_flit_t                lane_flit;

      for (genvar slot = 0; slot < Members; slot++) begin : g_member
        assign request[slot] = !buffer_empty[lane+slot*RspLanes];
        assign pop[lane+slot*RspLanes] = grant[slot];
        assign member_flit[slot] = buffer_flit[lane+slot*RspLanes];
      end

      if (Members == 1) begin : g_single
        assign grant = request;
        assign member = '0;
        assign lane_valid = request[0];
      end else begin : g_arb
        logic [$clog2(Members)-1:0] arb_idx;

        nhn_rr_arb #(
            .Width(Members)
        ) u_arb (
            .clk_i    (clk_i),
            .rst_ni   (rst_ni),
            .req_i    (request),
            .advance_i(lane_valid),
            .gnt_o    (grant),
            .idx_o    (arb_idx),
            .valid_o  (lane_valid)
        );

        assign member = LaneIdxW'(arb_idx);
      end

      assign lane_agent = agent_t'(lane + RspLanes * member);
      assign lane_o[lane].agent = lane_agent;
      assign lane_flit = member_flit[member];
      assign lane_o[lane].flit = lane_flit;
      assign snp_rsp_valid_o[lane] = lane_valid && (lane_flit.opcode == RSPI_SNP_RESP);
      assign ack_valid_o[lane] = lane_valid && (lane_flit.opcode == RSPI_COMP_ACK);

      `NHN_ASSERT_ONEHOT0(a_rspi_lane_grant_onehot, grant)
      `NHN_ASSERT_NEVER(a_rspi_lane_both, snp_rsp_valid_o[lane] && ack_valid_o[lane])
      `NHN_ASSERT(a_rspi_lane_kind, !lane_valid || snp_rsp_valid_o[lane] || ack_valid_o[lane])
    end
  end

  // lowest failing agent is reported
  always_comb begin
    err_valid_d = 1'b0;
    err_d = '0;
    for (int agent_idx = NumAgents - 1; agent_idx >= 0; agent_idx--) begin
      if (bad_disconnected[agent_idx] || bad_credit[agent_idx] || bad_opcode[agent_idx]) begin
        err_valid_d = 1'b1;
        err_d.src   = src_t'(agent_idx);
        err_d.addr  = '0;
        if (bad_disconnected[agent_idx]) begin
          err_d.kind = ERR_DISCONNECTED;
        end else if (bad_credit[agent_idx]) begin
          err_d.kind = ERR_NO_CREDIT;
        end else begin
          err_d.kind = ERR_BAD_OPCODE;
        end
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

  // every failing agent is counted
  err_num_t err_num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_num_q <= '0;
    end else begin
      err_num_q <= err_num_t'($countones(bad_disconnected | bad_credit | bad_opcode));
    end
  end

  assign err_num_o = err_num_q;

  `NHN_ASSERT_KNOWN(a_rspi_credit_known, rspi_credit_o)
  `NHN_ASSERT_NEVER(a_rspi_credit_before_init, (rspi_credit_o != '0) && !init_done_i)

endmodule
