`include "nhn_assert.svh"

module nhn_err_log
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_ctrl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // reports, lowest index first
    input  logic     [NumErrUnits-1:0] err_valid_i,
    input  err_t     [NumErrUnits-1:0] err_i,
    input  err_num_t [NumErrUnits-1:0] err_num_i,
    // commands from the registers
    input  logic                       arm_i,
    input  logic                       count_clear_i,
    input  logic                       irq_clear_i,
    input  logic                       irq_enable_i,
    // log view
    output logic                       valid_o,
    output logic                       multi_o,
    output err_t                       err_o,
    output logic     [  ErrCountW-1:0] count_o,
    output logic                       irq_pending_o,
    output logic                       irq_o
);

  localparam int unsigned TotalW = $bits(err_num_t) + $clog2(NumErrUnits) + 1;

  typedef logic [TotalW-1:0] total_t;

  // first report by unit priority, and the number found this cycle
  logic   first_valid;
  err_t   first;
  total_t total;

  always_comb begin
    first_valid = 1'b0;
    first = '0;
    for (int unit = NumErrUnits - 1; unit >= 0; unit--) begin
      if (err_valid_i[unit]) begin
        first_valid = 1'b1;
        first = err_i[unit];
      end
    end
  end

  always_comb begin
    total = '0;
    for (int unsigned unit = 0; unit < NumErrUnits; unit++) begin
      total = total + total_t'(err_num_i[unit]);
    end
  end

  // registered once, so the adder tree and the log update sit in separate cycles
  logic   first_valid_q;
  err_t   first_q;
  total_t total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      first_q       <= '0;
      total_q       <= '0;
    end else begin
      first_valid_q <= first_valid;
      first_q       <= first;
      total_q       <= total;
    end
  end

  // log
  logic                 valid_q;
  logic                 multi_q;
  logic                 seen_q;
  err_t                 err_q;
  logic [ErrCountW-1:0] count_q;
  logic [  ErrCountW:0] count_sum;
  logic                 pending_q;
  logic                 any;
  logic                 several;

  assign any = (total_q != '0);
  assign several = (total_q > total_t'(1));
  assign count_sum = {1'b0, count_clear_i ? '0 : count_q} + (ErrCountW + 1)'(total_q);

  // an error in the cycle of a clear or re-arm is kept, so none is lost to software
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      multi_q   <= 1'b0;
      seen_q    <= 1'b0;
      err_q     <= '0;
      count_q   <= '0;
      pending_q <= 1'b0;
    end else begin
      if (first_valid_q && (arm_i || !valid_q)) begin
        valid_q <= 1'b1;
        err_q   <= first_q;
      end else if (arm_i) begin
        valid_q <= 1'b0;
        err_q   <= '0;
      end
      seen_q <= (seen_q && !arm_i) || any;
      multi_q <= (multi_q && !arm_i) || several || (seen_q && !arm_i && any);
      count_q <= count_sum[ErrCountW] ? '1 : count_sum[ErrCountW-1:0];
      pending_q <= (pending_q && !irq_clear_i) || any;
    end
  end

  assign valid_o = valid_q;
  assign multi_o = multi_q;
  assign err_o = err_q;
  assign count_o = count_q;
  assign irq_pending_o = pending_q;
  assign irq_o = pending_q && irq_enable_i;

  // checks
  `NHN_ASSERT(a_log_count_monotonic, !$past(count_clear_i) |-> count_q >= $past(count_q))
  `NHN_ASSERT(a_log_multi_needs_seen, multi_q |-> seen_q)
  `NHN_ASSERT_KNOWN(a_log_irq_known, irq_o)

endmodule
