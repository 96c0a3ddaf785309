`include "nhn_assert.svh"

module nhn_rsp_out
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        init_done_i,
    input  agent_mask_t                 connected_i,
    // tracker responses
    input  logic                        trk_rsp_valid_i,
    input  rspo_req_t                   trk_rsp_i,
    output logic                        trk_rsp_ready_o,
    // Comp of a tracker-less Evict, always taken
    input  logic                        evict_comp_valid_i,
    input  rspo_req_t                   evict_comp_i,
    output agent_mask_t                 evict_comp_sent_o,
    // RetryAck and CreditGrant from the ingress
    input  logic                        retry_rsp_valid_i,
    input  rspo_req_t                   retry_rsp_i,
    output agent_mask_t                 retry_rsp_room_o,
    output agent_mask_t                 retry_sent_o,
    output class_t      [NumAgents-1:0] retry_sent_class_o,
    input  logic                        grant_rsp_valid_i,
    input  rspo_req_t                   grant_rsp_i,
    output agent_mask_t                 grant_rsp_room_o,
    // RSP_OUT channel
    output agent_mask_t                 rspo_valid_o,
    output rspo_flit_t  [NumAgents-1:0] rspo_flit_o,
    input  agent_mask_t                 rspo_credit_i,
    // agents with a message waiting
    output agent_mask_t                 busy_o
);

  agent_mask_t trk_push;
  agent_mask_t trk_full;
  agent_mask_t evict_push;
  agent_mask_t retry_push;
  agent_mask_t grant_push;

  assign trk_rsp_ready_o = !trk_full[trk_rsp_i.agent];
  assign trk_push = (trk_rsp_valid_i && trk_rsp_ready_o) ? agent_onehot(trk_rsp_i.agent) : '0;
  assign evict_push = evict_comp_valid_i ? agent_onehot(evict_comp_i.agent) : '0;

  // The ingress registers its RetryAck choice, so a RetryAck is pushed as it arrives. A
  // CreditGrant reaches its queue a cycle late, and its agent is decoded before the register,
  // because the room it leaves feeds the grant and offer choice in the ingress.
  agent_mask_t grant_push_q;
  rspo_flit_t  grant_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_push_q <= '0;
      grant_flit_q <= '0;
    end else begin
      grant_push_q <= grant_rsp_valid_i ? agent_onehot(grant_rsp_i.agent) : '0;
      if (grant_rsp_valid_i) begin
        grant_flit_q <= grant_rsp_i.flit;
      end
    end
  end

  assign retry_push = retry_rsp_valid_i ? agent_onehot(retry_rsp_i.agent) : '0;
  assign grant_push = grant_push_q;

  for (genvar agent_idx = 0; agent_idx < NumAgents; agent_idx++) begin : g_port
    nhn_rsp_out_port u_port (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .connected_i       (connected_i[agent_idx]),
        .credit_i          (rspo_credit_i[agent_idx]),
        .trk_push_i        (trk_push[agent_idx]),
        .trk_flit_i        (trk_rsp_i.flit),
        .trk_full_o        (trk_full[agent_idx]),
        .evict_push_i      (evict_push[agent_idx]),
        .evict_flit_i      (evict_comp_i.flit),
        .evict_sent_o      (evict_comp_sent_o[agent_idx]),
        .retry_push_i      (retry_push[agent_idx]),
        .retry_flit_i      (retry_rsp_i.flit),
        .retry_room_o      (retry_rsp_room_o[agent_idx]),
        .retry_sent_o      (retry_sent_o[agent_idx]),
        .retry_sent_class_o(retry_sent_class_o[agent_idx]),
        .grant_push_i      (grant_push[agent_idx]),
        .grant_flit_i      (grant_flit_q),
        .grant_room_o      (grant_rsp_room_o[agent_idx]),
        .rspo_valid_o      (rspo_valid_o[agent_idx]),
        .rspo_flit_o       (rspo_flit_o[agent_idx]),
        .busy_o            (busy_o[agent_idx])
    );
  end

  logic unused_init_done;
  assign unused_init_done = init_done_i;

  `NHN_ASSERT_NEVER(a_rspo_trk_before_init, trk_rsp_valid_i && !init_done_i)
  `NHN_ASSERT_NEVER(a_rspo_evict_before_init, evict_comp_valid_i && !init_done_i)
  `NHN_ASSERT(a_rspo_evict_is_comp, !evict_comp_valid_i || (evict_comp_i.flit.opcode == RSPO_COMP))
  `NHN_ASSERT_NEVER(a_rspo_retry_before_init, retry_rsp_valid_i && !init_done_i)
  `NHN_ASSERT_NEVER(a_rspo_grant_before_init, grant_rsp_valid_i && !init_done_i)
  `NHN_ASSERT(
      a_rspo_retry_opcode,
      !retry_rsp_valid_i || (retry_rsp_i.flit.opcode == RSPO_RETRY_ACK) || ((retry_rsp_i.flit.opcode == RSPO_COMP) && retry_rsp_i.flit.err))
  `NHN_ASSERT(a_rspo_grant_opcode,
              !grant_rsp_valid_i || (grant_rsp_i.flit.opcode == RSPO_CREDIT_GRANT))

endmodule
