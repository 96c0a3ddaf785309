`include "nhn_assert.svh"

module nhn_sf_bank
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
#(
    parameter  int unsigned WbufDepth  = 2,
    localparam int unsigned WbufPtrW   = (WbufDepth > 1) ? $clog2(WbufDepth) : 1,
    localparam int unsigned WbufCountW = $clog2(WbufDepth + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // initialization walk
    input  logic                                    init_i,
    input  logic          [     RowW-1:0]           init_row_i,
    // read of the pass in P1
    input  logic                                    rd_i,
    input  logic          [     RowW-1:0]           rd_row_i,
    output sf_set_words_t                           rd_words_o,
    // posted write of the pass in P4
    input  logic                                    wr_i,
    input  logic          [     RowW-1:0]           wr_row_i,
    input  sf_set_words_t                           wr_words_i,
    // a pass in P3 may write this bank next cycle
    input  logic                                    p3_i,
    // interlock view
    output logic                                    stall_o,
    output logic          [WbufDepth-1:0]           pend_valid_o,
    output logic          [WbufDepth-1:0][RowW-1:0] pend_row_o
);

  logic          [ WbufDepth-1:0][RowW-1:0] buf_row_q;
  sf_set_words_t [ WbufDepth-1:0]           buf_words_q;
  logic          [ WbufDepth-1:0]           buf_valid_q;
  logic          [  WbufPtrW-1:0]           head_q;
  logic          [  WbufPtrW-1:0]           tail_q;
  logic          [WbufCountW-1:0]           count_q;
  logic          [WbufCountW-1:0]           count_next;

  logic                                     buf_empty;
  logic                                     buf_full;
  logic                                     pop;
  logic                                     push;
  logic                                     bypass;

  logic                                     port_req;
  logic                                     port_we;
  logic          [      RowW-1:0]           port_row;
  sf_set_words_t                            port_words;

  function automatic logic [WbufPtrW-1:0] next_ptr(logic [WbufPtrW-1:0] ptr);
    return (ptr == WbufPtrW'(WbufDepth - 1)) ? '0 : ptr + WbufPtrW'(1);
  endfunction

  // reads win the port; a write drains in any other cycle
  assign buf_empty = (count_q == '0);
  assign buf_full = (count_q == WbufCountW'(WbufDepth));
  assign pop = !rd_i && !buf_empty;
  assign bypass = wr_i && !rd_i && buf_empty;
  assign push = wr_i && !bypass;
  assign count_next = count_q + WbufCountW'(push) - WbufCountW'(pop);

  // a new read next cycle blocks the drain, so the P3 write must still fit
  assign stall_o = ({1'b0, count_next} + (WbufCountW + 1)'(p3_i)) > (WbufCountW + 1)'(WbufDepth);

  always_comb begin
    pend_valid_o = buf_valid_q;
    if (pop) begin
      pend_valid_o[head_q] = 1'b0;
    end
  end
  assign pend_row_o = buf_row_q;

  // write buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
    end else begin
      if (pop) begin
        buf_valid_q[head_q] <= 1'b0;
        head_q <= next_ptr(head_q);
      end
      if (push) begin
        buf_valid_q[tail_q] <= 1'b1;
        tail_q <= next_ptr(tail_q);
      end
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      buf_row_q[tail_q]   <= wr_row_i;
      buf_words_q[tail_q] <= wr_words_i;
    end
  end

  // port select
  always_comb begin
    port_req   = 1'b0;
    port_we    = 1'b0;
    port_row   = rd_row_i;
    port_words = '0;
    if (init_i) begin
      port_req = 1'b1;
      port_we  = 1'b1;
      port_row = init_row_i;
    end else if (rd_i) begin
      port_req = 1'b1;
    end else if (pop) begin
      port_req   = 1'b1;
      port_we    = 1'b1;
      port_row   = buf_row_q[head_q];
      port_words = buf_words_q[head_q];
    end else if (bypass) begin
      port_req   = 1'b1;
      port_we    = 1'b1;
      port_row   = wr_row_i;
      port_words = wr_words_i;
    end
  end

  for (genvar way = 0; way < SfWays; way++) begin : g_way
    nhn_ram_sp #(
        .Depth(SfRows),
        .Width(SfWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (port_req),
        .we_i   (port_we),
        .addr_i (port_row),
        .wdata_i(port_words[way]),
        .rdata_o(rd_words_o[way])
    );
  end

  // checks
  `NHN_ASSERT_NEVER(a_sf_bank_overflow, push && buf_full && !pop)
  `NHN_ASSERT_NEVER(a_sf_bank_init_traffic, init_i && (rd_i || wr_i))

`ifdef NHN_INVARIANTS
  // the valid bits mark the entries from the head, as many as the count
  logic [WbufDepth-1:0] buf_live;

  always_comb begin
    automatic logic [WbufPtrW-1:0] ptr = head_q;
    buf_live = '0;
    for (int k = 0; k < WbufDepth; k++) begin
      if (k < int'(count_q)) begin
        buf_live[ptr] = 1'b1;
      end
      ptr = next_ptr(ptr);
    end
  end

  `NHN_INVARIANT(i_sf_bank_count, (32'(count_q) <= WbufDepth) && (buf_valid_q == buf_live))
`endif

  for (genvar entry = 0; entry < WbufDepth; entry++) begin : g_check
    `NHN_ASSERT_NEVER(a_sf_bank_read_pending,
                      rd_i && buf_valid_q[entry] && (buf_row_q[entry] == rd_row_i))
    `NHN_ASSERT_NEVER(a_sf_bank_double_post,
                      wr_i && buf_valid_q[entry] && !(pop && (head_q == WbufPtrW'(entry)))
                      && (buf_row_q[entry] == wr_row_i))
  end

endmodule
