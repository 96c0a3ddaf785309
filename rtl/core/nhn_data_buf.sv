`include "nhn_assert.svh"

module nhn_data_buf
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    // allocation: the P4 pass takes next_o, a tracker only when P4 does not
    output logic            avail_o,
    output dbuf_t           next_o,
    input  logic            p4_alloc_i,
    input  logic            trk_req_i,
    output logic            trk_gnt_o,
    output dbuf_t           trk_idx_o,
    // release by a tracker or after the last W beat
    input  logic            trk_release_i,
    input  dbuf_t           trk_release_idx_i,
    input  logic            wr_release_i,
    input  dbuf_t           wr_release_idx_i,
    output logic  [DbufW:0] count_o,
    // line storage
    input  logic            we_i,
    input  dbuf_t           widx_i,
    input  logic            wbeat_i,
    input  beat_t           wdata_i,
    input  logic            re_i,
    input  dbuf_t           ridx_i,
    input  logic            rbeat_i,
    output beat_t           rdata_o
);

  localparam int unsigned Depth = NumDataBufs * BeatsPerLine;

  logic [NumDataBufs-1:0] busy_q;
  logic [NumDataBufs-1:0] busy_d;
  logic [NumDataBufs-1:0] take_mask;
  logic [NumDataBufs-1:0] trk_release_mask;
  logic [NumDataBufs-1:0] wr_release_mask;
  logic [        DbufW:0] count_q;
  logic                   take;

  // lowest free buffer
  always_comb begin
    next_o = '0;
    for (int idx = NumDataBufs - 1; idx >= 0; idx--) begin
      if (!busy_q[idx]) begin
        next_o = dbuf_t'(idx);
      end
    end
  end

  assign avail_o = (busy_q != '1);
  assign trk_gnt_o = trk_req_i && avail_o && !p4_alloc_i;
  assign trk_idx_o = next_o;
  assign take = p4_alloc_i || trk_gnt_o;

  assign take_mask = take ? (NumDataBufs)'(1) << next_o : '0;
  assign trk_release_mask = trk_release_i ? (NumDataBufs)'(1) << trk_release_idx_i : '0;
  assign wr_release_mask = wr_release_i ? (NumDataBufs)'(1) << wr_release_idx_i : '0;
  assign busy_d = (busy_q | take_mask) & ~trk_release_mask & ~wr_release_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      count_q <= '0;
    end else begin
      busy_q <= busy_d;
      count_q <= count_q + (DbufW + 1)'(take) - (DbufW + 1)'(trk_release_i)
          - (DbufW + 1)'(wr_release_i);
    end
  end

  assign count_o = count_q;

  nhn_ram_2p #(
      .Depth(Depth),
      .Width(BeatW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i({ridx_i, rbeat_i}),
      .rdata_o(rdata_o),
      .we_i   (we_i),
      .waddr_i({widx_i, wbeat_i}),
      .wdata_i(wdata_i)
  );

  `NHN_ASSERT_NEVER(a_dbuf_alloc_none, p4_alloc_i && !avail_o)
  `NHN_ASSERT_NEVER(a_dbuf_trk_release_free, trk_release_i && !busy_q[trk_release_idx_i])
  `NHN_ASSERT_NEVER(a_dbuf_wr_release_free, wr_release_i && !busy_q[wr_release_idx_i])
  `NHN_ASSERT_NEVER(a_dbuf_release_twice,
                    trk_release_i && wr_release_i && (trk_release_idx_i == wr_release_idx_i))
  `NHN_ASSERT_NEVER(a_dbuf_write_free, we_i && !busy_q[widx_i])
  `NHN_ASSERT_NEVER(a_dbuf_read_free, re_i && !busy_q[ridx_i])
  `NHN_ASSERT(a_dbuf_count, int'(count_q) == $countones(busy_q))
  `NHN_ASSERT(a_dbuf_index_range, int'(next_o) < NumDataBufs)

endmodule
