interface nhn_tb_ctrl_if;
  logic clk;
  logic rst_n;
endinterface
