`include "nhn_assert.svh"

module nhn_ram_2p #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

`ifdef NHN_ASAP7_MACROS
  if (Depth == 32 && Depth * Width > 4096) begin : g_macro
    localparam int unsigned RegfileW = 46;
    localparam int unsigned Columns = (Width + RegfileW - 1) / RegfileW;

    logic [Columns*RegfileW-1:0] wdata_wide;
    logic [Columns*RegfileW-1:0] rdata_wide;

    assign wdata_wide = (Columns * RegfileW)'(wdata_i);
    assign rdata_o = rdata_wide[Width-1:0];

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_wide[column*RegfileW+:RegfileW]),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_wide[column*RegfileW+:RegfileW]),
          .wmask_in ({RegfileW{1'b1}})
      );
    end
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

  `NHN_ASSERT_KNOWN(a_ram_2p_en_known, {re_i, we_i})
  `NHN_ASSERT(a_ram_2p_waddr_range, !we_i || (int'(waddr_i) < Depth))
  `NHN_ASSERT(a_ram_2p_raddr_range, !re_i || (int'(raddr_i) < Depth))

endmodule
