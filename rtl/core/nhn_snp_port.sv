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

  logic      [CreditW-1:0] credit_q;
  logic      [CreditW-1:0] credit_d;
  logic                    has_credit;
  trk_mask_t               pick;
  trk_t                    pick_idx;
  logic                    pick_valid;
  logic                    stored_issue;
  snp_flit_t               stored_flit;

  assign has_credit = (credit_q != '0);

  // snoops to different lines may leave in any order, so trackers are served round robin
  nhn_rr_arb #(
      .Width(NumTrackers)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pending_i),
      .advance_i(stored_issue),
      .gnt_o    (pick),
      .idx_o    (pick_idx),
      .valid_o  (pick_valid)
  );

  assign stored_issue = pick_valid && has_credit;
  assign issued_o = stored_issue ? pick : '0;

  always_comb begin
    stored_flit = '0;
    stored_flit.opcode = op_i[pick_idx];
    stored_flit.fwd = fwd_i[pick_idx];
    stored_flit.line = line_i[pick_idx];
    stored_flit.trk = pick_idx;
    stored_flit.fwd_agent = fwd_agent_i[pick_idx];
    stored_flit.fwd_txn_id = fwd_txn_i[pick_idx];
  end

  // a new snoop goes straight out only when nothing older waits for this agent
  assign bypass_taken_o = bypass_valid_i && !pick_valid && has_credit;

  assign snp_valid_o = stored_issue || bypass_taken_o;
  assign snp_flit_o = pick_valid ? stored_flit : bypass_flit_i;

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
