`include "nhn_assert.svh"

module nhn_io_wr
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_io_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  accept_en_i,
    // AXI4 subordinate AW, W and B
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic      [IoIdW-1:0] s_axi_awid_i,
    input  addr_t                 s_axi_awaddr_i,
    input  logic      [      7:0] s_axi_awlen_i,
    input  logic      [      2:0] s_axi_awsize_i,
    input  logic      [      1:0] s_axi_awburst_i,
    input  logic      [      3:0] s_axi_awqos_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  io_data_t              s_axi_wdata_i,
    input  io_strb_t              s_axi_wstrb_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic      [IoIdW-1:0] s_axi_bid_o,
    output logic      [      1:0] s_axi_bresp_o,
    // slot taken by the first beat of a line
    output logic                  slot_demand_o,
    input  logic                  alloc_ok_i,
    input  slot_t                 alloc_slot_i,
    output logic                  alloc_o,
    output io_wbeat_t             wbeat_o,
    // lines with all their data, in W order
    output logic                  wline_valid_o,
    output io_wline_t             wline_o,
    input  logic                  wline_pop_i,
    // write line done at the home
    input  logic                  wdone_valid_i,
    input  io_wdone_t             wdone_i
);

  typedef logic [6:0] line_count_t;

  // tag table
  io_tag_mask_t                    valid_q;
  io_tag_mask_t                    sent_q;
  io_tag_mask_t                    split_done_q;
  io_tag_mask_t                    err_q;
  io_id_t                          id_q          [    IoTags];
  line_count_t                     pending_q     [    IoTags];
  io_tag_mask_t                    older_q       [    IoTags];
  io_tag_t                         slot_tag_q    [NumIoSlots];

  // AW
  io_ax_t                          aw;
  io_burst_t                       aw_burst;
  io_tag_mask_t                    free_tags;
  io_tag_mask_t                    new_tag_vec;
  io_tag_t                         new_tag;
  logic                            aw_push;
  io_wburst_t                      head;
  logic                            fifo_empty;
  logic                            fifo_full;
  logic                            load;
  logic         [      IoOutW-1:0] fifo_count;

  // W
  io_wburst_t                      cur_q;
  logic                            cur_valid_q;
  logic                            slot_valid_q;
  slot_t                           slot_q;
  logic                            beat;
  logic                            beat_store;
  slot_t                           beat_slot;
  logic                            burst_end;
  logic                            line_end;
  logic                            wline_full;
  logic                            wline_empty;
  logic         [IoSlotCountW-1:0] wline_count;
  io_tag_mask_t                    split_end_vec;

  // write done
  io_tag_t                         done_tag;

  // B
  io_tag_mask_t                    b_ready;
  io_tag_mask_t                    b_gnt;
  io_tag_t                         b_idx;
  logic                            b_any;
  logic                            b_load;
  logic                            b_fire;
  logic                            b_valid_q;
  io_tag_t                         b_tag_q;
  io_tag_mask_t                    b_load_vec;
  io_tag_mask_t                    b_free_vec;

  // AW intake
  assign aw.id = s_axi_awid_i;
  assign aw.addr = s_axi_awaddr_i;
  assign aw.len = s_axi_awlen_i;
  assign aw.size = s_axi_awsize_i;
  assign aw.burst = axi_burst_e'(s_axi_awburst_i);
  assign aw.qos = s_axi_awqos_i;

  assign aw_burst = io_burst(aw);
  assign free_tags = ~valid_q;
  assign new_tag_vec = free_tags & ~(free_tags - 1'b1);

  always_comb begin
    new_tag = '0;
    for (int unsigned tag = 0; tag < IoTags; tag++) begin
      if (new_tag_vec[tag]) begin
        new_tag = io_tag_t'(tag);
      end
    end
  end

  assign s_axi_awready_o = accept_en_i && (free_tags != '0);
  assign aw_push = s_axi_awvalid_i && s_axi_awready_o;

  nhn_fifo #(
      .Depth (IoTags),
      .data_t(io_wburst_t)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_push),
      .data_i ({new_tag, aw_burst}),
      .full_o (fifo_full),
      .pop_i  (load),
      .data_o (head),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // W beats into line slots
  assign s_axi_wready_o = cur_valid_q && (cur_q.burst.bad || slot_valid_q || alloc_ok_i);
  assign beat = s_axi_wvalid_i && s_axi_wready_o;
  assign beat_store = beat && !cur_q.burst.bad;
  assign beat_slot = slot_valid_q ? slot_q : alloc_slot_i;
  assign burst_end = (cur_q.burst.left == io_count_t'(1));
  assign line_end = burst_end || io_line_end(
      cur_q.burst.off, cur_q.burst.size, cur_q.burst.inline_wrap
  );
  assign load = !fifo_empty && (!cur_valid_q || (beat && burst_end));
  assign alloc_o = beat_store && !slot_valid_q;
  assign slot_demand_o = cur_valid_q && !cur_q.burst.bad;

  assign wbeat_o.valid = beat_store;
  assign wbeat_o.slot = beat_slot;
  assign wbeat_o.first = !slot_valid_q;
  assign wbeat_o.quarter = cur_q.burst.off[LineOffW-1:IoLaneW];
  assign wbeat_o.data = s_axi_wdata_i;
  assign wbeat_o.strb = s_axi_wstrb_i & io_lanes(cur_q.burst.off, cur_q.burst.size);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      slot_valid_q <= 1'b0;
      slot_q       <= '0;
    end else begin
      if (load) begin
        cur_valid_q <= 1'b1;
      end else if (beat && burst_end) begin
        cur_valid_q <= 1'b0;
      end
      if (beat_store) begin
        slot_valid_q <= !line_end;
        slot_q       <= beat_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_q <= head;
    end else if (beat) begin
      cur_q.burst.left <= cur_q.burst.left - 1'b1;
      cur_q.burst.off  <= io_next_off(cur_q.burst.off, cur_q.burst.size, cur_q.burst.wrap_mask);
      if (line_end) begin
        cur_q.burst.line <= io_next_line(cur_q.burst.line, cur_q.burst.line_wrap);
      end
    end
  end

  // complete lines wait here to be sent; each holds a slot, so the queue cannot overflow
  nhn_fifo #(
      .Depth (NumIoSlots),
      .data_t(io_wline_t)
  ) u_wline_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (beat_store && line_end),
      .data_i ({beat_slot, cur_q.burst.line, cur_q.burst.qos}),
      .full_o (wline_full),
      .pop_i  (wline_pop_i),
      .data_o (wline_o),
      .empty_o(wline_empty),
      .count_o(wline_count)
  );

  assign wline_valid_o = !wline_empty;

  logic unused_counts;
  assign unused_counts = ^{fifo_count, wline_count};

  // tag table
  assign done_tag = slot_tag_q[wdone_i.slot];
  assign split_end_vec = (beat && burst_end) ? (io_tag_mask_t'(1) << cur_q.tag) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      sent_q       <= '0;
      split_done_q <= '0;
      err_q        <= '0;
      for (int unsigned tag = 0; tag < IoTags; tag++) begin
        id_q[tag]      <= '0;
        pending_q[tag] <= '0;
        older_q[tag]   <= '0;
      end
      for (int unsigned slot = 0; slot < NumIoSlots; slot++) begin
        slot_tag_q[slot] <= '0;
      end
    end else begin
      valid_q      <= (valid_q & ~b_free_vec) | (aw_push ? new_tag_vec : '0);
      sent_q       <= (sent_q & ~b_free_vec) | b_load_vec;
      split_done_q <= (split_done_q & ~(aw_push ? new_tag_vec : '0)) | split_end_vec;
      for (int unsigned tag = 0; tag < IoTags; tag++) begin
        older_q[tag] <= older_q[tag] & ~b_load_vec;
        pending_q[tag] <= pending_q[tag]
            + line_count_t'(alloc_o && (cur_q.tag == io_tag_t'(tag)))
            - line_count_t'(wdone_valid_i && (done_tag == io_tag_t'(tag)));
        if (wdone_valid_i && wdone_i.err && (done_tag == io_tag_t'(tag))) begin
          err_q[tag] <= 1'b1;
        end
      end

      // a new burst is younger than every same-ID burst whose B is not yet on its way
      if (aw_push) begin
        id_q[new_tag]  <= aw.id;
        err_q[new_tag] <= aw_burst.bad;
        for (int unsigned tag = 0; tag < IoTags; tag++) begin
          older_q[new_tag][tag] <= valid_q[tag] && !sent_q[tag] && !b_load_vec[tag]
              && (id_q[tag] == aw.id);
        end
      end
      if (alloc_o) begin
        slot_tag_q[beat_slot] <= cur_q.tag;
      end
    end
  end

  // B, any order across IDs
  for (genvar tag = 0; tag < IoTags; tag++) begin : g_b_ready
    assign b_ready[tag] = valid_q[tag] && !sent_q[tag] && split_done_q[tag]
        && (pending_q[tag] == '0) && (older_q[tag] == '0);
  end

  nhn_rr_arb #(
      .Width(IoTags)
  ) u_b_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (b_ready),
      .advance_i(b_load),
      .gnt_o    (b_gnt),
      .idx_o    (b_idx),
      .valid_o  (b_any)
  );

  assign b_fire = b_valid_q && s_axi_bready_i;
  assign b_load = b_any && (!b_valid_q || s_axi_bready_i);
  assign b_load_vec = b_load ? b_gnt : '0;
  assign b_free_vec = b_fire ? (io_tag_mask_t'(1) << b_tag_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_tag_q   <= '0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_tag_q   <= b_idx;
    end else if (b_fire) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid_o = b_valid_q;
  assign s_axi_bid_o = id_q[b_tag_q];
  assign s_axi_bresp_o = err_q[b_tag_q] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  `NHN_ASSERT_NEVER(a_io_wr_aw_fifo_over, aw_push && fifo_full)
  `NHN_ASSERT_NEVER(a_io_wr_wline_over, beat_store && line_end && wline_full && !wline_pop_i)
  `NHN_ASSERT_NEVER(a_io_wr_done_idle, wdone_valid_i && (pending_q[done_tag] == '0))
  `NHN_ASSERT_NEVER(a_io_wr_beat_no_burst, beat && !cur_valid_q)
  `NHN_ASSERT(a_io_wr_b_stable, !$past(b_valid_q && !s_axi_bready_i)
              || (b_valid_q && (b_tag_q == $past(b_tag_q))))
  `NHN_ASSERT(a_io_wr_aw_stable, !($past(s_axi_awvalid_i && !s_axi_awready_o)) || s_axi_awvalid_i)
  `NHN_ASSERT(a_io_wr_w_stable, !($past(s_axi_wvalid_i && !s_axi_wready_o)) || s_axi_wvalid_i)

  for (genvar tag = 0; tag < IoTags; tag++) begin : g_tag_checks
    `NHN_ASSERT_NEVER(a_io_wr_older_stale, valid_q[tag] && ((older_q[tag] & ~valid_q) != '0))
    `NHN_ASSERT_NEVER(a_io_wr_pending_idle, !valid_q[tag] && (pending_q[tag] != '0))
  end

endmodule
