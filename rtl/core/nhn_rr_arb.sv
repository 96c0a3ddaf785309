`include "nhn_assert.svh"

module nhn_rr_arb #(
    parameter  int unsigned Width = 4,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    input  logic             advance_i,
    output logic [Width-1:0] gnt_o,
    output logic [ IdxW-1:0] idx_o,
    output logic             valid_o
);

  logic [Width-1:0] mask_q;
  logic [Width-1:0] mask_d;
  logic [Width-1:0] req_masked;
  logic [Width-1:0] gnt_masked;
  logic [Width-1:0] gnt_unmasked;

  // requests above the last grant first, then wrap around
  assign req_masked = req_i & mask_q;
  assign gnt_masked = req_masked & ~(req_masked - Width'(1));
  assign gnt_unmasked = req_i & ~(req_i - Width'(1));
  assign gnt_o = (req_masked != '0) ? gnt_masked : gnt_unmasked;
  assign valid_o = (req_i != '0);

  always_comb begin
    idx_o = '0;
    for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx++) begin
      if (gnt_o[bit_idx]) begin
        idx_o = IdxW'(bit_idx);
      end
    end
  end

  // The mask keeps the positions strictly above the granted one. It is decoded from the grant
  // index rather than formed by a subtraction on the grant, which kept a carry chain behind
  // the grant on the path into the mask register.
  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx++) begin
      mask_d[bit_idx] = (bit_idx > 32'(idx_o));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= (mask_d == '0) ? '1 : mask_d;
    end
  end

  `NHN_ASSERT_ONEHOT0(a_rr_gnt_onehot, gnt_o)
  `NHN_ASSERT(a_rr_gnt_subset, (gnt_o & ~req_i) == '0)
  `NHN_ASSERT(a_rr_gnt_when_req, (req_i == '0) || (gnt_o != '0))

endmodule
