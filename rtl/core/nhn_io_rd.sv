`include "nhn_assert.svh"

module nhn_io_rd
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_io_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                accept_en_i,
    // AXI4 subordinate AR
    input  logic                s_axi_arvalid_i,
    output logic                s_axi_arready_o,
    input  logic    [IoIdW-1:0] s_axi_arid_i,
    input  addr_t               s_axi_araddr_i,
    input  logic    [      7:0] s_axi_arlen_i,
    input  logic    [      2:0] s_axi_arsize_i,
    input  logic    [      1:0] s_axi_arburst_i,
    input  logic    [      3:0] s_axi_arqos_i,
    // next read line, in AR order
    output logic                run_valid_o,
    output io_run_t             run_o,
    input  logic                run_take_i,
    // last R beat of a burst sent
    input  logic                burst_done_i
);

  io_ax_t                 ar;
  logic                   ar_push;
  logic      [IoOutW-1:0] outstanding_q;

  io_burst_t              head;
  logic                   fifo_empty;
  logic                   fifo_full;
  logic                   load;
  logic      [IoOutW-1:0] fifo_count;

  io_burst_t              cur_q;
  logic                   cur_valid_q;
  io_count_t              run_beats;
  logic                   run_last;

  // intake
  assign ar.id = s_axi_arid_i;
  assign ar.addr = s_axi_araddr_i;
  assign ar.len = s_axi_arlen_i;
  assign ar.size = s_axi_arsize_i;
  assign ar.burst = axi_burst_e'(s_axi_arburst_i);
  assign ar.qos = s_axi_arqos_i;

  assign s_axi_arready_o = accept_en_i && (outstanding_q < IoOutW'(IoTags));
  assign ar_push = s_axi_arvalid_i && s_axi_arready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + IoOutW'(ar_push) - IoOutW'(burst_done_i);
    end
  end

  nhn_fifo #(
      .Depth (IoTags),
      .data_t(io_burst_t)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_push),
      .data_i (io_burst(ar)),
      .full_o (fifo_full),
      .pop_i  (load),
      .data_o (head),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  logic unused_fifo_count;
  assign unused_fifo_count = ^fifo_count;

  // splitting, one line per cycle
  assign run_beats = io_run_beats(cur_q);
  assign run_last = (run_beats == cur_q.left);
  assign load = !fifo_empty && (!cur_valid_q || (run_take_i && run_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (load) begin
      cur_valid_q <= 1'b1;
    end else if (run_take_i && run_last) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_q <= head;
    end else if (run_take_i) begin
      cur_q.left <= cur_q.left - run_beats;
      cur_q.off  <= '0;
      cur_q.line <= io_next_line(cur_q.line, cur_q.line_wrap);
    end
  end

  assign run_valid_o = cur_valid_q;
  assign run_o.id = cur_q.id;
  assign run_o.line = cur_q.line;
  assign run_o.off = cur_q.off;
  assign run_o.size = cur_q.size;
  assign run_o.wrap_mask = cur_q.wrap_mask;
  assign run_o.beats = run_beats;
  assign run_o.last = run_last;
  assign run_o.bad = cur_q.bad;
  assign run_o.qos = cur_q.qos;

  `NHN_ASSERT_NEVER(a_io_rd_take_idle, run_take_i && !cur_valid_q)
  `NHN_ASSERT_NEVER(a_io_rd_fifo_over, ar_push && fifo_full)
  `NHN_ASSERT_NEVER(a_io_rd_done_idle, burst_done_i && (outstanding_q == '0))
  `NHN_ASSERT(a_io_rd_run_beats, !cur_valid_q || ((run_beats != '0) && (run_beats <= cur_q.left)))
  `NHN_ASSERT(a_io_rd_ar_stable, !($past(s_axi_arvalid_i && !s_axi_arready_o)) || s_axi_arvalid_i)

endmodule
