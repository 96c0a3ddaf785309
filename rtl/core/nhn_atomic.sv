`include "nhn_assert.svh"

module nhn_atomic
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_trk_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    // operand message and the old word, written as they enter the data buffer
    input  logic               operand_we_i,
    input  dbuf_t              operand_idx_i,
    input  logic               operand_beat_i,
    input  logic        [63:0] operand_data_i,
    input  logic               old_we_i,
    input  dbuf_t              old_idx_i,
    input  logic        [63:0] old_data_i,
    // a buffer taken for a new transaction
    input  logic               take_i,
    input  dbuf_t              take_idx_i,
    // ALU requests from the trackers
    input  logic               alu_valid_i,
    input  alu_req_t           alu_i,
    output logic               alu_ready_o,
    output trk_mask_t          alu_done_o,
    // CompData requests from the trackers
    input  logic               cdata_valid_i,
    input  cdata_req_t         cdata_i,
    output logic               cdata_ready_o,
    // CompData beats toward DAT_OUT, and the agents that hold a DAT_OUT credit
    input  agent_mask_t        credit_i,
    output logic               out_valid_o,
    output agent_t             out_agent_o,
    output dato_flit_t         out_flit_o,
    input  logic               out_take_i,
    // data buffer reads, with the new word put in place of the old one
    input  logic               rd_i,
    input  dbuf_t              ridx_i,
    input  logic               rbeat_i,
    input  beat_t              rdata_i,
    output beat_t              rdata_o
);

  typedef struct packed {
    trk_t       trk;
    dbuf_t      dbuf;
    logic [2:0] word;
  } alu_tag_t;

  // per-buffer store; the operand is replaced by the result
  logic     [           63:0] operand_q     [NumDataBufs];
  logic     [           63:0] compare_q     [NumDataBufs];
  logic     [           63:0] old_q         [NumDataBufs];
  logic     [NumDataBufs-1:0] patch_valid_q;
  logic     [            2:0] patch_word_q  [NumDataBufs];

  logic                       result_valid;
  logic     [           63:0] result;
  alu_tag_t                   result_tag;

  for (genvar idx = 0; idx < NumDataBufs; idx++) begin : g_store
    always_ff @(posedge clk_i) begin
      if (result_valid && (result_tag.dbuf == dbuf_t'(idx))) begin
        operand_q[idx]    <= result;
        patch_word_q[idx] <= result_tag.word;
      end else if (operand_we_i && !operand_beat_i && (operand_idx_i == dbuf_t'(idx))) begin
        operand_q[idx] <= operand_data_i;
      end
      if (operand_we_i && operand_beat_i && (operand_idx_i == dbuf_t'(idx))) begin
        compare_q[idx] <= operand_data_i;
      end
      if (old_we_i && (old_idx_i == dbuf_t'(idx))) begin
        old_q[idx] <= old_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        patch_valid_q[idx] <= 1'b0;
      end else if (result_valid && (result_tag.dbuf == dbuf_t'(idx))) begin
        patch_valid_q[idx] <= 1'b1;
      end else if (take_i && (take_idx_i == dbuf_t'(idx))) begin
        patch_valid_q[idx] <= 1'b0;
      end
    end
  end

  // shared ALU, one operation per cycle
  alu_tag_t alu_tag;

  assign alu_ready_o = 1'b1;
  assign alu_tag = '{trk: alu_i.trk, dbuf: alu_i.dbuf, word: alu_i.word};

  nhn_atomic_alu #(
      .tag_t(alu_tag_t)
  ) u_alu (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (alu_valid_i),
      .op_i     (alu_i.op),
      .old_i    (old_q[alu_i.dbuf]),
      .operand_i(operand_q[alu_i.dbuf]),
      .compare_i(compare_q[alu_i.dbuf]),
      .tag_i    (alu_tag),
      .valid_o  (result_valid),
      .result_o (result),
      .tag_o    (result_tag)
  );

  assign alu_done_o = result_valid ? (trk_mask_t'(1) << result_tag.trk) : '0;

  // CompData: beat 0 carries the old value, beat 1 is zero
  logic          out_busy_q;
  logic          out_beat_q;
  agent_t        out_agent_q;
  txn_t          out_txn_q;
  trk_t          out_trk_q;
  logic          out_err_q;
  logic   [63:0] out_old_q;
  logic          out_accept;

  // A request is taken only by an empty engine and only for an agent that holds a DAT_OUT credit,
  // so an agent that keeps its credits back does not hold up the CompData of the others.
  assign cdata_ready_o = !out_busy_q && credit_i[cdata_i.agent];
  assign out_accept = cdata_valid_i && cdata_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_busy_q <= 1'b0;
      out_beat_q <= 1'b0;
    end else if (out_accept) begin
      out_busy_q <= 1'b1;
      out_beat_q <= 1'b0;
    end else if (out_busy_q && out_take_i) begin
      out_busy_q <= !out_beat_q;
      out_beat_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_accept) begin
      out_agent_q <= cdata_i.agent;
      out_txn_q   <= cdata_i.txn_id;
      out_trk_q   <= cdata_i.trk;
      out_err_q   <= cdata_i.err;
      out_old_q   <= cdata_i.err ? '0 : old_q[cdata_i.dbuf];
    end
  end

  assign out_valid_o = out_busy_q;
  assign out_agent_o = out_agent_q;

  always_comb begin
    out_flit_o        = '0;
    out_flit_o.opcode = DATO_COMP_DATA;
    out_flit_o.txn_id = out_txn_q;
    out_flit_o.trk    = out_trk_q;
    out_flit_o.grant  = CS_I;
    out_flit_o.err    = out_err_q;
    out_flit_o.beat   = out_beat_q;
    out_flit_o.last   = out_beat_q;
    out_flit_o.data   = out_beat_q ? '0 : beat_t'(out_old_q);
  end

  // new word in place on the way to W
  dbuf_t rd_idx_q;
  logic  rd_beat_q;

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rd_idx_q  <= ridx_i;
      rd_beat_q <= rbeat_i;
    end
  end

  always_comb begin
    rdata_o = rdata_i;
    if (patch_valid_q[rd_idx_q] && (patch_word_q[rd_idx_q][2] == rd_beat_q)) begin
      rdata_o[patch_word_q[rd_idx_q][1:0]*64+:64] = operand_q[rd_idx_q];
    end
  end

  `NHN_ASSERT_NEVER(a_atomic_take_patched,
                    take_i && result_valid && (result_tag.dbuf == take_idx_i))
  `NHN_ASSERT_NEVER(a_atomic_out_known, $isunknown(out_valid_o))
  `NHN_ASSERT(a_atomic_cdata_stable, out_valid_o && !out_take_i |=> out_valid_o && $stable
                                     (out_flit_o))

endmodule
