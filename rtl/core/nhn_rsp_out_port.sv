`include "nhn_assert.svh"

module nhn_rsp_out_port
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
#(
    parameter int unsigned TrkQueueDepth   = 2,
    parameter int unsigned RetryQueueDepth = 2
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       connected_i,
    input  logic       credit_i,
    // tracker responses
    input  logic       trk_push_i,
    input  rspo_flit_t trk_flit_i,
    output logic       trk_full_o,
    // Comps of tracker-less Evicts
    input  logic       evict_push_i,
    input  rspo_flit_t evict_flit_i,
    output logic       evict_sent_o,
    // RetryAcks and CreditGrants
    input  logic       retry_push_i,
    input  rspo_flit_t retry_flit_i,
    output logic       retry_room_o,
    output logic       retry_sent_o,
    output class_t     retry_sent_class_o,
    input  logic       grant_push_i,
    input  rspo_flit_t grant_flit_i,
    output logic       grant_room_o,
    // RSP_OUT channel of this agent
    output logic       rspo_valid_o,
    output rspo_flit_t rspo_flit_o,
    // a message waits for this agent
    output logic       busy_o
);

  // response sources
  localparam int unsigned SrcTrk = 0;
  localparam int unsigned SrcEvict = 1;
  localparam int unsigned SrcRetry = 2;
  localparam int unsigned SrcGrant = 3;
  localparam int unsigned NumSources = 4;
  localparam int unsigned SourceW = $clog2(NumSources);

  logic       [                  CreditW-1:0] credit_q;
  logic       [                  CreditW-1:0] credit_d;
  logic                                       has_credit;
  logic       [               NumSources-1:0] source_ready;
  logic       [               NumSources-1:0] source_grant;
  logic       [               NumSources-1:0] source_pop;
  rspo_flit_t [               NumSources-1:0] source_flit;
  logic       [                  SourceW-1:0] source_idx;
  logic                                       source_valid;
  logic                                       evict_full;
  logic                                       trk_empty;
  logic                                       evict_empty;
  logic                                       retry_full;
  logic                                       retry_empty;
  logic                                       grant_full;
  logic                                       grant_empty;

  logic       [$clog2(TrkQueueDepth + 1)-1:0] unused_trk_count;
  logic       [   $clog2(ReqCredits + 1)-1:0] unused_evict_count;
  logic       [$clog2(RetryQueueDepth+1)-1:0] retry_count;
  logic       [$clog2(RetryQueueDepth+1)-1:0] grant_count;

  nhn_fifo #(
      .Depth (TrkQueueDepth),
      .data_t(rspo_flit_t)
  ) u_trk_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (trk_push_i),
      .data_i (trk_flit_i),
      .full_o (trk_full_o),
      .pop_i  (source_pop[SrcTrk]),
      .data_o (source_flit[SrcTrk]),
      .empty_o(trk_empty),
      .count_o(unused_trk_count)
  );

  // sized for every Evict the agent can have outstanding, so it is never full on a push
  nhn_fifo #(
      .Depth (ReqCredits),
      .data_t(rspo_flit_t)
  ) u_evict_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (evict_push_i),
      .data_i (evict_flit_i),
      .full_o (evict_full),
      .pop_i  (source_pop[SrcEvict]),
      .data_o (source_flit[SrcEvict]),
      .empty_o(evict_empty),
      .count_o(unused_evict_count)
  );

  // The ingress sends only while there is room, and its write reaches the queue a cycle
  // later, so the room counts that write.
  nhn_fifo #(
      .Depth (RetryQueueDepth),
      .data_t(rspo_flit_t)
  ) u_retry_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (retry_push_i),
      .data_i (retry_flit_i),
      .full_o (retry_full),
      .pop_i  (source_pop[SrcRetry]),
      .data_o (source_flit[SrcRetry]),
      .empty_o(retry_empty),
      .count_o(retry_count)
  );

  nhn_fifo #(
      .Depth (RetryQueueDepth),
      .data_t(rspo_flit_t)
  ) u_grant_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (grant_push_i),
      .data_i (grant_flit_i),
      .full_o (grant_full),
      .pop_i  (source_pop[SrcGrant]),
      .data_o (source_flit[SrcGrant]),
      .empty_o(grant_empty),
      .count_o(grant_count)
  );

  assign retry_room_o = (32'(retry_count) + 32'(retry_push_i)) < RetryQueueDepth;
  assign grant_room_o = (32'(grant_count) + 32'(grant_push_i)) < RetryQueueDepth;

  assign source_ready[SrcTrk] = !trk_empty;
  assign source_ready[SrcEvict] = !evict_empty;
  assign source_ready[SrcRetry] = !retry_empty;
  assign source_ready[SrcGrant] = !grant_empty;
  assign has_credit = (credit_q != '0);
  assign busy_o = (source_ready != '0) || retry_push_i || grant_push_i;

  // A CreditGrant goes ahead of the other messages, so that every grant takes the same time
  // from the ingress to RSP_OUT and grants reach the agents in the order they were issued. A
  // grant answers a RetryAck already sent on this port, so grants cannot hold the others for long.
  logic [NumSources-1:0] source_req;

  assign source_req = source_ready[SrcGrant] ? NumSources'(1 << SrcGrant) : source_ready;

  nhn_rr_arb #(
      .Width(NumSources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (source_req),
      .advance_i(rspo_valid_o),
      .gnt_o    (source_grant),
      .idx_o    (source_idx),
      .valid_o  (source_valid)
  );

  assign rspo_valid_o = source_valid && has_credit;
  assign rspo_flit_o = source_flit[source_idx];
  assign source_pop = rspo_valid_o ? source_grant : '0;
  assign evict_sent_o = source_pop[SrcEvict];

  // a RetryAck owes a grant only once it has left, so its CreditGrant can never overtake it
  assign retry_sent_o = source_pop[SrcRetry] && (source_flit[SrcRetry].opcode == RSPO_RETRY_ACK);
  assign retry_sent_class_o = source_flit[SrcRetry].qos;

  // credits offered by the agent
  always_comb begin
    if (!connected_i) begin
      credit_d = '0;
    end else begin
      credit_d = credit_q + CreditW'(credit_i) - CreditW'(rspo_valid_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  `NHN_ASSERT_NEVER(a_rspo_credit_overflow,
                    connected_i && credit_i && !rspo_valid_o && (credit_q == '1))
  `NHN_ASSERT_NEVER(a_rspo_send_without_credit, rspo_valid_o && !has_credit)
  `NHN_ASSERT_NEVER(a_rspo_trk_overflow, trk_push_i && trk_full_o)
  `NHN_ASSERT_NEVER(a_rspo_evict_overflow, evict_push_i && evict_full)
  `NHN_ASSERT_NEVER(a_rspo_retry_overflow, retry_push_i && retry_full)
  `NHN_ASSERT_NEVER(a_rspo_grant_overflow, grant_push_i && grant_full)
  `NHN_ASSERT_ONEHOT0(a_rspo_pop_onehot, source_pop)
  `NHN_ASSERT_KNOWN(a_rspo_valid_known, rspo_valid_o)

endmodule
