`include "nhn_assert.svh"

module nhn_io_r
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_io_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // read slots
    input  slot_mask_t             cand_i,
    input  slot_mask_t             older_i       [NumIoSlots],
    input  io_rinfo_t              info_i        [NumIoSlots],
    input  slot_mask_t             err_i,
    input  io_data_t               data_i        [NumIoSlots][IoQuarters],
    output logic                   free_o,
    output slot_t                  free_slot_o,
    output logic                   burst_done_o,
    // AXI4 subordinate R
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,
    output logic       [IoIdW-1:0] s_axi_rid_o,
    output io_data_t               s_axi_rdata_o,
    output logic       [      1:0] s_axi_rresp_o,
    output logic                   s_axi_rlast_o
);

  // line being sent
  logic       cur_valid_q;
  slot_t      cur_slot_q;
  io_rinfo_t  cur_q;
  logic       cur_err_q;

  // R register
  logic       r_valid_q;
  io_id_t     r_id_q;
  io_data_t   r_data_q;
  axi_resp_e  r_resp_q;
  logic       r_last_q;

  logic       advance;
  logic       emit;
  logic       finish;
  slot_mask_t cur_vec;
  slot_mask_t eligible;
  slot_mask_t gnt;
  slot_t      gnt_idx;
  logic       gnt_valid;
  logic       load;

  assign advance = !r_valid_q || s_axi_rready_i;
  assign emit = advance && cur_valid_q;
  assign finish = emit && (cur_q.beats == io_count_t'(1));
  assign cur_vec = cur_valid_q ? (slot_mask_t'(1) << cur_slot_q) : '0;

  // a line may start once every older line of its ID has been sent
  for (genvar slot = 0; slot < NumIoSlots; slot++) begin : g_eligible
    assign eligible[slot] = cand_i[slot] && !cur_vec[slot] && ((older_i[slot] & ~cur_vec) == '0);
  end

  nhn_rr_arb #(
      .Width(NumIoSlots)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(load),
      .gnt_o    (gnt),
      .idx_o    (gnt_idx),
      .valid_o  (gnt_valid)
  );

  logic unused_gnt;
  assign unused_gnt = ^gnt;

  assign load = gnt_valid && (!cur_valid_q || finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_slot_q  <= '0;
      cur_err_q   <= 1'b0;
      cur_q       <= '0;
    end else if (load) begin
      cur_valid_q <= 1'b1;
      cur_slot_q  <= gnt_idx;
      cur_err_q   <= err_i[gnt_idx];
      cur_q       <= info_i[gnt_idx];
    end else if (finish) begin
      cur_valid_q <= 1'b0;
    end else if (emit) begin
      cur_q.beats <= cur_q.beats - 1'b1;
      cur_q.off   <= io_next_off(cur_q.off, cur_q.size, cur_q.wrap_mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= AXI_RESP_OKAY;
      r_last_q  <= 1'b0;
    end else if (advance) begin
      r_valid_q <= cur_valid_q;
      if (cur_valid_q) begin
        r_id_q   <= cur_q.id;
        r_resp_q <= cur_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        r_last_q <= cur_q.last && (cur_q.beats == io_count_t'(1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      r_data_q <= cur_q.bad ? '0 : data_i[cur_slot_q][cur_q.off[LineOffW-1:IoLaneW]];
    end
  end

  assign free_o = finish;
  assign free_slot_o = cur_slot_q;
  assign burst_done_o = r_valid_q && s_axi_rready_i && r_last_q;

  assign s_axi_rvalid_o = r_valid_q;
  assign s_axi_rid_o = r_id_q;
  assign s_axi_rdata_o = r_data_q;
  assign s_axi_rresp_o = r_resp_q;
  assign s_axi_rlast_o = r_last_q;

  `NHN_ASSERT_NEVER(a_io_r_load_ineligible, load && !cand_i[gnt_idx])
  `NHN_ASSERT_NEVER(a_io_r_cur_gone, cur_valid_q && !cand_i[cur_slot_q])
  `NHN_ASSERT(a_io_r_stable, !$past(r_valid_q && !s_axi_rready_i) || (r_valid_q && (r_id_q == $past
              (r_id_q)) && (r_data_q == $past(r_data_q)) && (r_last_q == $past(r_last_q)
              ) && (r_resp_q == $past(r_resp_q))))

endmodule
