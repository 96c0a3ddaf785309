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
  logic [Width-1:0] below_masked;
  logic [Width-1:0] below_any;
  logic             use_masked;

  // Requests above the last grant go first, then the order wraps around. The grant and the next
  // mask both come from prefix ORs of the requests, to keep a carry chain and an index decode
  // off the path into the mask.
  assign req_masked = req_i & mask_q;
  assign use_masked = (req_masked != '0);

  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx++) begin
      below_masked[bit_idx] = 1'b0;
      below_any[bit_idx]    = 1'b0;
      for (int unsigned lower = 0; lower < bit_idx; lower++) begin
        below_masked[bit_idx] = below_masked[bit_idx] | req_masked[lower];
        below_any[bit_idx]    = below_any[bit_idx] | req_i[lower];
      end
    end
  end

  assign gnt_o   = use_masked ? (req_masked & ~below_masked) : (req_i & ~below_any);
  assign mask_d  = use_masked ? below_masked : below_any;
  assign valid_o = (req_i != '0);

  always_comb begin
    idx_o = '0;
    for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx++) begin
      if (gnt_o[bit_idx]) begin
        idx_o = IdxW'(bit_idx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= mask_d;
    end
  end

  `NHN_ASSERT_ONEHOT0(a_rr_gnt_onehot, gnt_o)
  `NHN_ASSERT(a_rr_gnt_subset, (gnt_o & ~req_i) == '0)
  `NHN_ASSERT(a_rr_gnt_when_req, (req_i == '0) || (gnt_o != '0))

endmodule
