module nhn_tb_err_monitor
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;
#(
    parameter int unsigned NumUnits = 6
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input longint unsigned                cycle_i,
    input logic           [NumUnits-1:0] valid_i,
    input err_t           [NumUnits-1:0] report_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unit = 0; unit < NumUnits; unit++) begin
        if ($isunknown(valid_i[unit])) begin
          fail($sformatf("error report valid of unit %s unknown", err_units[unit]));
        end else if (valid_i[unit]) begin
          err_rec_t rec;
          if ($isunknown(report_i[unit]))
            fail($sformatf("error report of unit %s carries unknown bits", err_units[unit]));
          rec.kind = report_i[unit].kind;
          rec.src = report_i[unit].src;
          rec.addr = report_i[unit].addr;
          rec.unit_index = unit;
          rec.cycle = cycle_i;
          err_log.push_back(rec);
          $display("%0d error report: %s", cycle_i, err_text(rec));
        end
      end
    end
  end

endmodule
