`include "nhn_assert.svh"

module nhn_regs
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_ctrl_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // APB
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic        [  ApbAddrW-1:0]         paddr_i,
    input  logic        [  ApbDataW-1:0]         pwdata_i,
    input  logic        [ApbDataW/8-1:0]         pstrb_i,
    output logic                                 pready_o,
    output logic        [  ApbDataW-1:0]         prdata_o,
    output logic                                 pslverr_o,
    // status
    input  logic                                 init_done_i,
    input  logic                                 sweep_active_i,
    input  agent_mask_t                          connect_status_i,
    input  agent_mask_t                          connect_busy_i,
    input  logic                                 log_valid_i,
    input  logic                                 log_multi_i,
    input  err_t                                 log_err_i,
    input  logic        [ ErrCountW-1:0]         log_count_i,
    input  logic                                 irq_pending_i,
    // configuration
    output agent_mask_t                          connect_ctrl_o,
    output logic        [NumClasses-1:0][TrkW:0] class_reserve_o,
    output logic        [NumClasses-1:0][   7:0] aging_threshold_o,
    output logic                                 irq_enable_o,
    // log commands
    output logic                                 log_arm_o,
    output logic                                 count_clear_o,
    output logic                                 irq_clear_o
);

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned FieldW = 8;
  localparam int unsigned SumW = FieldW + 3;

  typedef logic [ApbDataW-1:0] word_t;

  function automatic word_t strobe_mask(logic [StrbW-1:0] strb);
    word_t mask;
    for (int unsigned lane = 0; lane < StrbW; lane++) begin
      mask[8*lane+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  // registers
  agent_mask_t                              connect_ctrl_q;
  logic        [NumClasses-1:0][FieldW-1:0] reserve_q;
  logic        [NumClasses-1:0][FieldW-1:0] aging_q;
  logic                                     irq_enable_q;
  logic                                     ack_q;
  word_t                                    rdata_q;
  logic                                     slverr_q;

  // the transfer is decoded in its setup phase and answered in its access phase
  logic                                     setup;
  logic                                     do_write;
  word_t                                    write_mask;
  word_t                                    read_value;
  logic                                     known;
  word_t                                    reserve_word;
  word_t                                    reserve_merged;
  logic        [      SumW-1:0]             reserve_sum;
  logic                                     reserve_bad;
  logic                                     error;

  assign setup = psel_i && !penable_i;
  assign do_write = setup && pwrite_i && !error;
  assign write_mask = strobe_mask(pstrb_i);

  // a reservation write is checked as merged with the lanes it leaves alone
  assign reserve_word = word_t'(reserve_q);
  assign reserve_merged = (reserve_word & ~write_mask) | (pwdata_i & write_mask);

  always_comb begin
    reserve_sum = SumW'(EvictReserve);
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      reserve_sum = reserve_sum + SumW'(reserve_merged[FieldW*cls+:FieldW]);
    end
  end

  assign reserve_bad = pwrite_i && (paddr_i == RegClassReserve) &&
      (reserve_sum >= SumW'(NumTrackers));

  // read mux and address decode
  always_comb begin
    read_value = '0;
    known = 1'b1;
    unique case (paddr_i)
      RegBuildId: begin
        read_value[7:0]   = 8'(BuildId);
        read_value[15:8]  = 8'(NumAgents);
        read_value[23:16] = 8'(NumTrackers);
        read_value[31:24] = 8'(NumDataBufs);
      end
      RegSfGeometry: begin
        read_value[15:0]  = 16'(SfSets);
        read_value[23:16] = 8'(SfWays);
        read_value[24]    = SfPairVector;
      end
      RegHomeStatus: begin
        read_value[0] = init_done_i;
        read_value[1] = sweep_active_i;
      end
      RegConnectCtrl:    read_value = word_t'(connect_ctrl_q);
      RegConnectStatus:  read_value = word_t'(connect_status_i);
      RegConnectBusy:    read_value = word_t'(connect_busy_i);
      RegClassReserve:   read_value = reserve_word;
      RegAgingThreshold: read_value = word_t'(aging_q);
      RegErrStatus: begin
        read_value[0]    = log_valid_i;
        read_value[1]    = log_multi_i;
        read_value[7:4]  = log_err_i.kind;
        read_value[12:8] = 5'(log_err_i.src);
      end
      RegErrAddrLo:      read_value = log_err_i.addr[31:0];
      RegErrAddrHi:      read_value[AddrW-33:0] = log_err_i.addr[AddrW-1:32];
      RegErrCount:       read_value[ErrCountW-1:0] = log_count_i;
      RegIrqEnable:      read_value[0] = irq_enable_q;
      RegIrqStatus:      read_value[0] = irq_pending_i;
      default:           known = 1'b0;
    endcase
  end

  assign error = !known || reserve_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      connect_ctrl_q <= '1;
      irq_enable_q   <= 1'b0;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        reserve_q[cls] <= FieldW'(ClassReserveDefault);
        aging_q[cls]   <= FieldW'(AgingDefault);
      end
    end else if (do_write) begin
      unique case (paddr_i)
        RegConnectCtrl: begin
          connect_ctrl_q <= (connect_ctrl_q & ~write_mask[NumAgents-1:0]) |
              (pwdata_i[NumAgents-1:0] & write_mask[NumAgents-1:0]);
        end
        RegClassReserve: reserve_q <= reserve_merged;
        RegAgingThreshold: aging_q <= (word_t'(aging_q) & ~write_mask) | (pwdata_i & write_mask);
        RegIrqEnable: begin
          if (pstrb_i[0]) begin
            irq_enable_q <= pwdata_i[0];
          end
        end
        default: ;
      endcase
    end
  end

  // answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q    <= 1'b0;
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else begin
      ack_q <= setup;
      if (setup) begin
        rdata_q  <= pwrite_i ? '0 : read_value;
        slverr_q <= error;
      end
    end
  end

  assign pready_o = ack_q;
  assign prdata_o = rdata_q;
  assign pslverr_o = ack_q && slverr_q;

  // commands to the error log
  assign log_arm_o = do_write && (paddr_i == RegErrStatus) && pstrb_i[0] && pwdata_i[0];
  assign count_clear_o = do_write && (paddr_i == RegErrCount) && (pstrb_i != '0);
  assign irq_clear_o = do_write && (paddr_i == RegIrqStatus) && pstrb_i[0] && pwdata_i[0];

  // configuration
  assign connect_ctrl_o = connect_ctrl_q;
  assign irq_enable_o = irq_enable_q;
  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
    assign class_reserve_o[cls]   = (TrkW + 1)'(reserve_q[cls]);
    assign aging_threshold_o[cls] = aging_q[cls];
  end

  // the upper bits of each reservation field are zero because the sum is checked on write
  logic unused_reserve_high;
  always_comb begin
    unused_reserve_high = 1'b0;
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      unused_reserve_high = unused_reserve_high | (|reserve_q[cls][FieldW-1:TrkW+1]);
    end
  end

  logic [SumW-1:0] stored_sum;
  always_comb begin
    stored_sum = SumW'(EvictReserve);
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      stored_sum = stored_sum + SumW'(reserve_q[cls]);
    end
  end

  // checks
  `NHN_ASSERT(a_regs_reserve_legal, stored_sum < SumW'(NumTrackers))
  `NHN_ASSERT(a_regs_access_follows_setup, pready_o |-> psel_i && penable_i)
  `NHN_ASSERT(a_regs_setup_stable, setup |=> $stable({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `NHN_ASSERT_NEVER(a_regs_reserve_high, unused_reserve_high)
  `NHN_ASSERT_KNOWN(a_regs_ready_known, pready_o)

endmodule
