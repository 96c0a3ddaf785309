`include "nhn_assert.svh"

module nhn_snp_port
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        connected_i,
    input  logic                        credit_i,
    // stored snoops waiting for this agent
    input  trk_mask_t                   pending_i,
    input  trk_mask_t                   fwd_i,
    input  snp_op_e   [NumTrackers-1:0] op_i,
    input  line_t     [NumTrackers-1:0] line_i,
    input  agent_t    [NumTrackers-1:0] fwd_agent_i,
    input  txn_t      [NumTrackers-1:0] fwd_txn_i,
    output trk_mask_t                   issued_o,
    // snoop arriving this cycle
    input  logic                        bypass_valid_i,
    input  snp_flit_t                   bypass_flit_i,
    output logic                        bypass_taken_o,
    // SNP channel of this agent
    output logic                        snp_valid_o,
    output snp_flit_t                   snp_flit_o
);

  logic      [    CreditW-1:0] credit_q;
  logic      [    CreditW-1:0] credit_d;
  logic                        has_credit;
  snp_flit_t [NumTrackers-1:0] stored_flit;
  logic                        stored_valid;
  snp_flit_t                   stored_head;

  assign has_credit = (credit_q != '0);

  for (genvar trk_idx = 0; trk_idx < NumTrackers; trk_idx++) begin : g_stored
    always_comb begin
      stored_flit[trk_idx]            = '0;
      stored_flit[trk_idx].opcode     = op_i[trk_idx];
      stored_flit[trk_idx].fwd        = fwd_i[trk_idx];
      stored_flit[trk_idx].line       = line_i[trk_idx];
      stored_flit[trk_idx].trk        = trk_t'(trk_idx);
      stored_flit[trk_idx].fwd_agent  = fwd_agent_i[trk_idx];
      stored_flit[trk_idx].fwd_txn_id = fwd_txn_i[trk_idx];
    end
  end

  // Snoops to different lines may leave in any order, so trackers are served round robin. The
  // chosen flit is registered a cycle ahead, because the arbiter and the flit select over every
  // tracker do not fit in front of the output delay.
  nhn_trk_issue #(
      .Width  (NumTrackers),
      .offer_t(snp_flit_t)
  ) u_issue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .want_i (pending_i),
      .offer_i(stored_flit),
      .valid_o(stored_valid),
      .offer_o(stored_head),
      .ready_i(has_credit),
      .gnt_o  (issued_o)
  );

  // a new snoop goes straight out only when no stored one is offered
  assign bypass_taken_o = bypass_valid_i && !stored_valid && has_credit;

  assign snp_valid_o = (stored_valid || bypass_valid_i) && has_credit;
  assign snp_flit_o = stored_valid ? stored_head : bypass_flit_i;

  // credits offered by the agent
  always_comb begin
    credit_d = credit_q;
    if (!connected_i) begin
      credit_d = '0;
    end else begin
      credit_d = credit_q + CreditW'(credit_i) - CreditW'(snp_valid_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  `NHN_ASSERT_NEVER(a_snp_credit_overflow,
                    connected_i && credit_i && !snp_valid_o && (credit_q == '1))
  `NHN_ASSERT_NEVER(a_snp_send_without_credit, snp_valid_o && !has_credit)
  `NHN_ASSERT_ONEHOT0(a_snp_issued_onehot, issued_o)
  `NHN_ASSERT(a_snp_issued_pending, (issued_o & ~pending_i) == '0)
  `NHN_ASSERT_KNOWN(a_snp_valid_known, snp_valid_o)

endmodule
