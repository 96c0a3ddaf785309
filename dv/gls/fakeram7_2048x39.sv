// The platform's own model ORs written data into the word and reads X after an idle
// cycle, so gate-level runs use this one, which behaves as nhn_ram_sp.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem_q[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule
