interface nhn_tb_apb_if
  import nhn_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [  ApbAddrW-1:0] paddr;
  logic [  ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic                  pready;
  logic [  ApbDataW-1:0] prdata;
  logic                  pslverr;
  logic                  irq;

  // completer outputs are known whenever an access phase can end
  property p_known_answer;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown({pready, pslverr});
  endproperty
  property p_known_rdata;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready && !pwrite && !pslverr |->
        !$isunknown(prdata);
  endproperty
  property p_known_irq;
    @(posedge clk) disable iff (!rst_n) !$isunknown(irq);
  endproperty

  a_known_answer :
  assert property (p_known_answer)
  else nhn_tb_pkg::fail("APB PREADY or PSLVERR unknown in an access phase");
  a_known_rdata :
  assert property (p_known_rdata)
  else nhn_tb_pkg::fail("APB PRDATA unknown at the end of a read");
  a_known_irq :
  assert property (p_known_irq)
  else nhn_tb_pkg::fail("irq_o unknown");
endinterface
