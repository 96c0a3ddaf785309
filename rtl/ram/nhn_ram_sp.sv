`include "nhn_assert.svh"

module nhn_ram_sp #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 39,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef NHN_ASAP7_MACROS
  if (Depth == 2048 && Width == 39) begin : g_macro
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    // read data stays valid until the next read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

  `NHN_ASSERT_KNOWN(a_ram_sp_req_known, req_i)
  `NHN_ASSERT(a_ram_sp_addr_known, !req_i || !$isunknown({we_i, addr_i}))
  `NHN_ASSERT(a_ram_sp_addr_range, !req_i || (int'(addr_i) < Depth))

endmodule
