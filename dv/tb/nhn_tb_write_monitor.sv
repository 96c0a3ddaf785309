module nhn_tb_write_monitor
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 awvalid_i,
    input logic                 awready_i,
    input addr_t                awaddr_i,
    input logic                 wvalid_i,
    input logic                 wready_i,
    input logic  [AxiDataW-1:0] wdata_i
);

  line_t                aw_lines[$];
  logic  [AxiDataW-1:0] w_beats [$];
  line_t                line;
  line_data_t           data;

  // AXI4 W follows AW order, so each pair of beats belongs to the oldest open AW
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lines.delete();
      w_beats.delete();
    end else begin
      if (awvalid_i && awready_i) aw_lines.push_back(addr_line(awaddr_i));
      if (wvalid_i && wready_i) w_beats.push_back(wdata_i);
      if (aw_lines.size() > 0 && w_beats.size() >= 2) begin
        line = aw_lines.pop_front();
        data = {w_beats[1], w_beats[0]};
        void'(w_beats.pop_front());
        void'(w_beats.pop_front());
        if (atomic_ref != null) atomic_ref.observe_write(line, data);
      end
    end
  end

endmodule
