// reset in the first cycle only, for the proofs of one unit alone
module nhn_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == past_valid_q);
  end

endmodule
