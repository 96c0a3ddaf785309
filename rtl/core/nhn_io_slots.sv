`include "nhn_assert.svh"

module nhn_io_slots
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_io_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // allocation
    input  logic       rd_demand_i,
    input  logic       wr_demand_i,
    output logic       rd_alloc_ok_o,
    output slot_t      rd_slot_o,
    output logic       wr_alloc_ok_o,
    output slot_t      wr_slot_o,
    // a read line taken at issue, a write line sent at issue
    input  logic       rd_issue_i,
    input  io_run_t    rd_run_i,
    input  logic       wr_issue_i,
    input  io_wline_t  wr_line_i,
    // same-line hold of the two candidates
    output logic       rd_hold_o,
    output logic       wr_hold_o,
    output logic       wr_full_o,
    // W beats
    input  logic       wr_alloc_i,
    input  io_wbeat_t  wbeat_i,
    // home side
    input  logic       io_wd_rd_i,
    input  slot_t      io_wd_slot_i,
    input  logic       io_wd_beat_i,
    output beat_t      io_wd_data_o,
    output beat_strb_t io_wd_strb_o,
    input  logic       io_rdata_valid_i,
    input  io_rdata_t  io_rdata_i,
    input  logic       io_wdone_valid_i,
    input  io_wdone_t  io_wdone_i,
    // R side
    output slot_mask_t r_cand_o,
    output slot_mask_t r_older_o       [NumIoSlots],
    output io_rinfo_t  r_info_o        [NumIoSlots],
    output slot_mask_t r_err_o,
    output io_data_t   r_data_o        [NumIoSlots][IoQuarters],
    input  logic       r_free_i,
    input  slot_t      r_free_slot_i
);

  // slot state
  slot_mask_t                    busy_q;
  slot_mask_t                    write_q;
  slot_mask_t                    in_home_q;
  slot_mask_t                    ready_q;
  slot_mask_t                    err_q;
  line_t                         line_q         [NumIoSlots];
  io_rinfo_t                     rinfo_q        [NumIoSlots];
  slot_mask_t                    older_q        [NumIoSlots];

  // storage
  io_data_t                      data_q         [NumIoSlots] [IoQuarters];
  line_strb_t                    strb_q         [NumIoSlots];
  beat_t                         wd_data_q;
  beat_strb_t                    wd_strb_q;

  // allocation
  logic       [IoSlotCountW-1:0] free_count;
  logic       [IoSlotCountW-1:0] read_count;
  logic       [IoSlotCountW-1:0] write_count;
  slot_mask_t                    free_vec;
  slot_mask_t                    rd_first;
  slot_mask_t                    wr_last;
  logic       [IoSlotCountW-1:0] read_reserve;
  logic       [IoSlotCountW-1:0] write_reserve;

  // events
  slot_mask_t                    rd_alloc_vec;
  slot_mask_t                    wr_alloc_vec;
  slot_mask_t                    wr_issue_vec;
  slot_mask_t                    rdata_last_vec;
  slot_mask_t                    rdata_err_vec;
  slot_mask_t                    wdone_vec;
  slot_mask_t                    r_free_vec;
  slot_mask_t                    same_id;
  slot_mask_t                    rd_match;
  slot_mask_t                    wr_match;

  function automatic logic [IoSlotCountW-1:0] slot_reserve(logic demand,
                                                           logic [IoSlotCountW-1:0] held);
    if (!demand) begin
      return (held == '0) ? IoSlotCountW'(1) : '0;
    end
    if (held + IoSlotCountW'(1) >= IoSlotCountW'(NumIoSlots / 2)) begin
      return IoSlotCountW'(1);
    end
    return IoSlotCountW'(NumIoSlots / 2) - held;
  endfunction

  always_comb begin
    free_count  = '0;
    read_count  = '0;
    write_count = '0;
    for (int unsigned slot = 0; slot < NumIoSlots; slot++) begin
      free_count  = free_count + IoSlotCountW'(!busy_q[slot]);
      read_count  = read_count + IoSlotCountW'(busy_q[slot] && !write_q[slot]);
      write_count = write_count + IoSlotCountW'(busy_q[slot] && write_q[slot]);
    end
  end

  // Free slots kept for the other direction: up to half the slots while it has work,
  // and always one while it holds none. A direction that holds no slot may take any free
  // one, so neither can be shut out, and the two never take the last slot together.
  assign read_reserve = slot_reserve(rd_demand_i, read_count);
  assign write_reserve = slot_reserve(wr_demand_i, write_count);
  assign rd_alloc_ok_o = (free_count != '0) && ((read_count == '0) || (free_count > write_reserve));
  assign wr_alloc_ok_o = (free_count != '0) && ((write_count == '0) || (free_count > read_reserve));

  assign free_vec = ~busy_q;
  assign rd_first = free_vec & ~(free_vec - 1'b1);

  always_comb begin
    wr_last   = '0;
    rd_slot_o = '0;
    wr_slot_o = '0;
    for (int unsigned slot = 0; slot < NumIoSlots; slot++) begin
      if (rd_first[slot]) begin
        rd_slot_o = slot_t'(slot);
      end
      if (free_vec[slot]) begin
        wr_slot_o = slot_t'(slot);
      end
    end
    wr_last[wr_slot_o] = free_vec[wr_slot_o];
  end

  // same-line hold against every line still at the home
  for (genvar slot = 0; slot < NumIoSlots; slot++) begin : g_match
    assign rd_match[slot] = in_home_q[slot] && (line_q[slot] == rd_run_i.line);
    assign wr_match[slot] = in_home_q[slot] && (line_q[slot] == wr_line_i.line);
    assign same_id[slot]  = busy_q[slot] && !write_q[slot] && (rinfo_q[slot].id == rd_run_i.id);
  end

  assign rd_hold_o = (rd_match != '0);
  assign wr_hold_o = (wr_match != '0);
  assign wr_full_o = (strb_q[wr_line_i.slot] == '1);

  // classes travel with the request, and a write error is counted against its burst
  logic unused_fields;
  assign unused_fields = ^{rd_run_i.qos, wr_line_i.qos, io_wdone_i.err};

  // events as slot masks
  assign rd_alloc_vec = rd_issue_i ? rd_first : '0;
  assign wr_alloc_vec = wr_alloc_i ? wr_last : '0;
  assign wr_issue_vec = wr_issue_i ? (slot_mask_t'(1) << wr_line_i.slot) : '0;
  assign rdata_last_vec = (io_rdata_valid_i && io_rdata_i.beat) ?
      (slot_mask_t'(1) << io_rdata_i.slot) : '0;
  assign rdata_err_vec = (io_rdata_valid_i && io_rdata_i.err) ?
      (slot_mask_t'(1) << io_rdata_i.slot) : '0;
  assign wdone_vec = io_wdone_valid_i ? (slot_mask_t'(1) << io_wdone_i.slot) : '0;
  assign r_free_vec = r_free_i ? (slot_mask_t'(1) << r_free_slot_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      write_q   <= '0;
      in_home_q <= '0;
      ready_q   <= '0;
      err_q     <= '0;
      for (int unsigned slot = 0; slot < NumIoSlots; slot++) begin
        older_q[slot] <= '0;
      end
    end else begin
      busy_q <= (busy_q & ~r_free_vec & ~wdone_vec) | rd_alloc_vec | wr_alloc_vec;
      write_q <= (write_q & ~rd_alloc_vec) | wr_alloc_vec;
      in_home_q <= (in_home_q & ~rdata_last_vec & ~wdone_vec) | wr_issue_vec
          | (rd_run_i.bad ? '0 : rd_alloc_vec);
      ready_q <= (ready_q & ~rd_alloc_vec) | rdata_last_vec | (rd_run_i.bad ? rd_alloc_vec : '0);
      err_q <= (err_q & ~rd_alloc_vec) | rdata_err_vec | (rd_run_i.bad ? rd_alloc_vec : '0);
      for (int unsigned slot = 0; slot < NumIoSlots; slot++) begin
        older_q[slot] <= older_q[slot] & ~r_free_vec;
        if (rd_alloc_vec[slot]) begin
          older_q[slot] <= same_id & ~r_free_vec;
        end
      end
    end
  end

  // line and R fields, valid while the slot is busy
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumIoSlots; slot++) begin
      if (rd_alloc_vec[slot]) begin
        line_q[slot]            <= rd_run_i.line;
        rinfo_q[slot].id        <= rd_run_i.id;
        rinfo_q[slot].off       <= rd_run_i.off;
        rinfo_q[slot].size      <= rd_run_i.size;
        rinfo_q[slot].wrap_mask <= rd_run_i.wrap_mask;
        rinfo_q[slot].beats     <= rd_run_i.beats;
        rinfo_q[slot].last      <= rd_run_i.last;
        rinfo_q[slot].bad       <= rd_run_i.bad;
      end
      if (wr_issue_vec[slot]) begin
        line_q[slot] <= wr_line_i.line;
      end
    end
  end

  // line storage: W beats into write slots, home data into read slots
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumIoSlots; slot++) begin
      if (wbeat_i.valid && (wbeat_i.slot == slot_t'(slot))) begin
        for (int unsigned quarter = 0; quarter < IoQuarters; quarter++) begin
          if (wbeat_i.first) begin
            strb_q[slot][quarter*IoLanes+:IoLanes] <= '0;
          end
          if (wbeat_i.quarter == IoQuarterW'(quarter)) begin
            strb_q[slot][quarter*IoLanes+:IoLanes] <= wbeat_i.strb
                | (wbeat_i.first ? '0 : strb_q[slot][quarter*IoLanes+:IoLanes]);
            for (int unsigned lane = 0; lane < IoLanes; lane++) begin
              if (wbeat_i.strb[lane]) begin
                data_q[slot][quarter][lane*8+:8] <= wbeat_i.data[lane*8+:8];
              end
            end
          end
        end
      end
      if (io_rdata_valid_i && (io_rdata_i.slot == slot_t'(slot))) begin
        for (int unsigned half = 0; half < 2; half++) begin
          data_q[slot][2*io_rdata_i.beat+half] <= io_rdata_i.data[half*IoDataW+:IoDataW];
        end
      end
    end
  end

  // write data toward the home, registered
  always_ff @(posedge clk_i) begin
    if (io_wd_rd_i) begin
      wd_data_q <= {data_q[io_wd_slot_i][2*io_wd_beat_i+1], data_q[io_wd_slot_i][2*io_wd_beat_i]};
      wd_strb_q <= strb_q[io_wd_slot_i][io_wd_beat_i*(LineBytes/2)+:(LineBytes/2)];
    end
  end

  assign io_wd_data_o = wd_data_q;
  assign io_wd_strb_o = wd_strb_q;

  assign r_cand_o = busy_q & ~write_q & ready_q;
  assign r_err_o = err_q;
  for (genvar slot = 0; slot < NumIoSlots; slot++) begin : g_r_out
    assign r_older_o[slot] = older_q[slot];
    assign r_info_o[slot]  = rinfo_q[slot];
    for (genvar quarter = 0; quarter < IoQuarters; quarter++) begin : g_quarter
      assign r_data_o[slot][quarter] = data_q[slot][quarter];
    end
  end

  // handshakes with the home
  `NHN_ASSERT_NEVER(
      a_io_slot_rdata_stray,
      io_rdata_valid_i && !(busy_q[io_rdata_i.slot] && !write_q[io_rdata_i.slot] && in_home_q[io_rdata_i.slot]))
  `NHN_ASSERT_NEVER(
      a_io_slot_wdone_stray,
      io_wdone_valid_i && !(busy_q[io_wdone_i.slot] && write_q[io_wdone_i.slot] && in_home_q[io_wdone_i.slot]))
  `NHN_ASSERT_NEVER(
      a_io_slot_wd_stray,
      io_wd_rd_i && !(busy_q[io_wd_slot_i] && write_q[io_wd_slot_i] && in_home_q[io_wd_slot_i]))

  // allocation and reservation
  `NHN_ASSERT_NEVER(a_io_slot_rd_alloc_busy, rd_issue_i && !rd_alloc_ok_o)
  `NHN_ASSERT_NEVER(a_io_slot_rd_alloc_demand, rd_issue_i && !rd_demand_i)
  `NHN_ASSERT_NEVER(a_io_slot_wr_alloc_demand, wr_alloc_i && !wr_demand_i)
  `NHN_ASSERT_NEVER(a_io_slot_wr_alloc_busy, wr_alloc_i && !wr_alloc_ok_o)
  `NHN_ASSERT_NEVER(a_io_slot_double_alloc, (rd_alloc_vec & wr_alloc_vec) != '0)
  `NHN_ASSERT_NEVER(a_io_slot_all_reads, (read_count == IoSlotCountW'(NumIoSlots)))
  `NHN_ASSERT_NEVER(a_io_slot_all_writes, (write_count == IoSlotCountW'(NumIoSlots)))
  `NHN_ASSERT_NEVER(a_io_slot_free_busy, (r_free_vec & ~(busy_q & ~write_q & ready_q)) != '0)
  `NHN_ASSERT_NEVER(
      a_io_slot_wbeat_stray,
      wbeat_i.valid && !wbeat_i.first && !(busy_q[wbeat_i.slot] && write_q[wbeat_i.slot] && !in_home_q[wbeat_i.slot]))
  `NHN_ASSERT_NEVER(a_io_slot_issue_held,
                    (wr_issue_i && wr_hold_o) || (rd_issue_i && !rd_run_i.bad && rd_hold_o))
  `NHN_ASSERT_NEVER(
      a_io_slot_issue_write_state,
      wr_issue_i && !(busy_q[wr_line_i.slot] && write_q[wr_line_i.slot] && !in_home_q[wr_line_i.slot]))

endmodule
