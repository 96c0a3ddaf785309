`include "nhn_assert.svh"

// The rule that the pipeline harness assumes of the ingress offer, checked on
// nhn_ingress_slots alone with every input free.
module nhn_formal_offer_rule
  import nhn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input req_t req_i,
    input logic needs_trk_i
);

  nhn_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  `NHN_INVARIANT(i_offer_trackerless_evict, !valid_i || needs_trk_i || (req_i.opcode == REQ_EVICT))

endmodule

bind nhn_ingress_slots nhn_formal_offer_rule u_offer_rule (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (new_valid_o),
    .req_i      (new_req_o),
    .needs_trk_i(new_needs_trk_o)
);
