`include "nhn_assert.svh"

module nhn_snp_port
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      connected_i,
    input  logic      credit_i,
    // stored snoop loaded by the snoop unit
    output logic      free_o,
    input  logic      load_i,
    input  snp_flit_t load_flit_i,
    input  logic      load_gate_i,
    output logic      held_valid_o,
    output trk_t      held_trk_o,
    output logic      held_stuck_o,
    // a gated snoop leaves from the cycle after its release
    output logic      held_gated_o,
    input  logic      release_i,
    // snoop arriving this cycle
    input  logic      bypass_valid_i,
    input  snp_flit_t bypass_flit_i,
    output logic      bypass_ready_o,
    output logic      bypass_taken_o,
    // SNP channel of this agent
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o
);

  logic      [CreditW-1:0] credit_q;
  logic      [CreditW-1:0] credit_d;
  logic                    has_credit;
  logic                    held_valid_q;
  logic                    held_valid_d;
  snp_flit_t               held_flit_q;
  logic                    gated_q;
  logic                    gated_d;
  logic                    open_q;
  logic                    held_send;
  logic                    free_q;
  logic                    free_d;

  assign has_credit = (credit_q != '0);

  // The stored snoop waits here for a credit, so the SNP flit leaves from a register. The
  // register can be loaded again in the cycle it sends.
  assign held_send = held_valid_q && has_credit && (!gated_q || open_q);
  assign held_valid_d = load_i || (held_valid_q && !held_send);
  assign gated_d = load_i ? load_gate_i : gated_q;

  // free_q is registered from the next state, so that the snoop unit's pick over every tracker
  // starts at a flop
  assign free_d = !held_valid_d || ((credit_d != '0) && (!gated_d || release_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      gated_q <= 1'b0;
      open_q <= 1'b0;
      free_q <= 1'b1;
    end else begin
      held_valid_q <= held_valid_d;
      gated_q <= gated_d;
      open_q <= release_i;
      free_q <= free_d;
    end
  end

  assign free_o = free_q;

  // flit is not reset because held_valid_q marks it
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      held_flit_q <= load_flit_i;
    end
  end

  assign held_valid_o = held_valid_q;
  assign held_trk_o = held_flit_q.trk;
  assign held_stuck_o = held_valid_q && !has_credit;
  assign held_gated_o = held_valid_q && gated_q && !open_q;

  // a new snoop goes straight out only when no stored one is held
  assign bypass_ready_o = !held_valid_q && has_credit;
  assign bypass_taken_o = bypass_valid_i && bypass_ready_o;

  assign snp_valid_o = held_send || bypass_taken_o;
  assign snp_flit_o = held_valid_q ? held_flit_q : bypass_flit_i;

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
  `NHN_ASSERT_NEVER(a_snp_load_busy, load_i && !free_o)
  `NHN_ASSERT(a_snp_free_exact, free_q == (!held_valid_q || held_send))
  `NHN_ASSERT_NEVER(a_snp_release_ungated, release_i && !(held_valid_q && gated_q && !open_q))
  `NHN_ASSERT_NEVER(a_snp_open_unsent, open_q && !held_send)
  `NHN_ASSERT_KNOWN(a_snp_valid_known, snp_valid_o)

endmodule
