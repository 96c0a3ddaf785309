`include "nhn_assert.svh"

module nhn_sf_array
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
#(
    parameter int unsigned NumProbes = 2,
    parameter int unsigned WbufDepth = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          init_done_o,
    // read issued at P0, at the macro in P1, data out in P2
    input  logic                          rd_valid_i,
    input  set_t                          rd_set_i,
    output sf_set_words_t                 rd_words_o,
    // posted write at P4
    input  logic                          wr_valid_i,
    input  set_t                          wr_set_i,
    input  sf_set_words_t                 wr_words_i,
    // pass in P3, which may post a write next cycle
    input  logic                          p3_valid_i,
    input  set_t                          p3_set_i,
    // P0 candidates: pending write to the set, or a bank that cannot take a read
    input  set_t          [NumProbes-1:0] probe_set_i,
    output logic          [NumProbes-1:0] probe_busy_o,
    // banks whose write buffer holds P0
    output logic          [  SfBanks-1:0] bank_busy_o
);

  localparam int unsigned InitCountW = RowW + 1;

  logic          [InitCountW-1:0]                          init_row_q;
  logic                                                    init_q;
  logic                                                    init_done_q;

  logic          [   SfBanks-1:0]                          bank_rd;
  logic          [   SfBanks-1:0]                          bank_wr;
  logic          [   SfBanks-1:0]                          bank_p3;
  logic          [   SfBanks-1:0]                          bank_stall;
  sf_set_words_t [   SfBanks-1:0]                          bank_words;
  logic          [   SfBanks-1:0][WbufDepth-1:0]           pend_valid;
  logic          [   SfBanks-1:0][WbufDepth-1:0][RowW-1:0] pend_row;

  logic          [     BankW-1:0]                          rd_bank_q;

  // initialization walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (init_q) begin
      init_row_q <= init_row_q + InitCountW'(1);
      if (init_row_q == InitCountW'(SfRows - 1)) begin
        init_q      <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // banks
  for (genvar bank = 0; bank < SfBanks; bank++) begin : g_bank
    assign bank_rd[bank] = rd_valid_i && (set_bank(rd_set_i) == BankW'(bank));
    assign bank_wr[bank] = wr_valid_i && (set_bank(wr_set_i) == BankW'(bank));
    assign bank_p3[bank] = p3_valid_i && (set_bank(p3_set_i) == BankW'(bank));

    nhn_sf_bank #(
        .WbufDepth(WbufDepth)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_i      (init_q),
        .init_row_i  (init_row_q[RowW-1:0]),
        .rd_i        (bank_rd[bank]),
        .rd_row_i    (set_row(rd_set_i)),
        .rd_words_o  (bank_words[bank]),
        .wr_i        (bank_wr[bank]),
        .wr_row_i    (set_row(wr_set_i)),
        .wr_words_i  (wr_words_i),
        .p3_i        (bank_p3[bank]),
        .stall_o     (bank_stall[bank]),
        .pend_valid_o(pend_valid[bank]),
        .pend_row_o  (pend_row[bank])
    );
  end

  // read data of the bank read last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (rd_valid_i) begin
      rd_bank_q <= set_bank(rd_set_i);
    end
  end

  assign rd_words_o  = bank_words[rd_bank_q];
  assign bank_busy_o = bank_stall;

  // probes
  always_comb begin
    for (int probe = 0; probe < NumProbes; probe++) begin
      logic [BankW-1:0] bank;
      logic [ RowW-1:0] row;
      bank = set_bank(probe_set_i[probe]);
      row = set_row(probe_set_i[probe]);
      probe_busy_o[probe] = bank_stall[bank] || !init_done_q;
      for (int entry = 0; entry < WbufDepth; entry++) begin
        if (pend_valid[bank][entry] && (pend_row[bank][entry] == row)) begin
          probe_busy_o[probe] = 1'b1;
        end
      end
    end
  end

  // checks
  `NHN_ASSERT_NEVER(a_sf_array_read_in_init, rd_valid_i && !init_done_q)
  `NHN_ASSERT_NEVER(a_sf_array_write_in_init, wr_valid_i && !init_done_q)
  `NHN_ASSERT(a_sf_array_init_done_stable, $past(init_done_q) |-> init_done_q)
  `NHN_INVARIANT(i_sf_array_init_state, init_q != init_done_q)
  `NHN_INVARIANT(i_sf_array_init_row, !init_q || (32'(init_row_q) < SfRows))

endmodule
