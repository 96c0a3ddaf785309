`include "nhn_assert.svh"

module nhn_atomic_alu
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  req_op_e        op_i,
    input  logic    [63:0] old_i,
    input  logic    [63:0] operand_i,
    input  logic    [63:0] compare_i,
    input  tag_t           tag_i,
    output logic           valid_o,
    output logic    [63:0] result_o,
    output tag_t           tag_o
);

  // input stage
  logic           in_valid_q;
  req_op_e        in_op_q;
  logic    [63:0] in_old_q;
  logic    [63:0] in_operand_q;
  logic    [63:0] in_compare_q;
  tag_t           in_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_op_q      <= op_i;
      in_old_q     <= old_i;
      in_operand_q <= operand_i;
      in_compare_q <= compare_i;
      in_tag_q     <= tag_i;
    end
  end

  // add and compare stage
  logic           calc_valid_q;
  req_op_e        calc_op_q;
  logic    [63:0] calc_old_q;
  logic    [63:0] calc_operand_q;
  logic    [63:0] calc_sum_q;
  logic           calc_less_signed_q;
  logic           calc_less_unsigned_q;
  logic           calc_equal_q;
  tag_t           calc_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_valid_q <= 1'b0;
    end else begin
      calc_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      calc_op_q            <= in_op_q;
      calc_old_q           <= in_old_q;
      calc_operand_q       <= in_operand_q;
      calc_sum_q           <= in_old_q + in_operand_q;
      calc_less_signed_q   <= $signed(in_old_q) < $signed(in_operand_q);
      calc_less_unsigned_q <= in_old_q < in_operand_q;
      calc_equal_q         <= (in_old_q == in_compare_q);
      calc_tag_q           <= in_tag_q;
    end
  end

  // select stage
  logic [63:0] result;
  logic        out_valid_q;
  logic [63:0] out_result_q;
  tag_t        out_tag_q;

  always_comb begin
    unique case (calc_op_q)
      REQ_ATOMIC_ADD:     result = calc_sum_q;
      REQ_ATOMIC_SWAP:    result = calc_operand_q;
      REQ_ATOMIC_COMPARE: result = calc_equal_q ? calc_operand_q : calc_old_q;
      REQ_ATOMIC_SMAX:    result = calc_less_signed_q ? calc_operand_q : calc_old_q;
      REQ_ATOMIC_SMIN:    result = calc_less_signed_q ? calc_old_q : calc_operand_q;
      REQ_ATOMIC_UMAX:    result = calc_less_unsigned_q ? calc_operand_q : calc_old_q;
      REQ_ATOMIC_UMIN:    result = calc_less_unsigned_q ? calc_old_q : calc_operand_q;
      default:            result = calc_old_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= calc_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (calc_valid_q) begin
      out_result_q <= result;
      out_tag_q    <= calc_tag_q;
    end
  end

  assign valid_o  = out_valid_q;
  assign result_o = out_result_q;
  assign tag_o    = out_tag_q;

  `NHN_ASSERT(a_alu_atomic_op, !valid_i || is_atomic(op_i))
  `NHN_ASSERT_KNOWN(a_alu_valid_known, valid_o)

endmodule
