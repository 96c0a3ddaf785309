package nhn_tb_apb_pkg;

  import nhn_pkg::*;
  import nhn_tb_pkg::*;

  typedef logic [ApbAddrW-1:0] apb_addr_t;
  typedef logic [ApbDataW-1:0] apb_data_t;
  typedef logic [ApbDataW/8-1:0] apb_strb_t;

  // register offsets
  localparam apb_addr_t RegBuildId = 12'h000;
  localparam apb_addr_t RegSfGeometry = 12'h004;
  localparam apb_addr_t RegHomeStatus = 12'h008;
  localparam apb_addr_t RegConnectCtrl = 12'h010;
  localparam apb_addr_t RegConnectStatus = 12'h014;
  localparam apb_addr_t RegConnectBusy = 12'h018;
  localparam apb_addr_t RegClassReserve = 12'h020;
  localparam apb_addr_t RegAgingThreshold = 12'h024;
  localparam apb_addr_t RegErrStatus = 12'h030;
  localparam apb_addr_t RegErrAddrLo = 12'h034;
  localparam apb_addr_t RegErrAddrHi = 12'h038;
  localparam apb_addr_t RegErrCount = 12'h03C;
  localparam apb_addr_t RegIrqEnable = 12'h040;
  localparam apb_addr_t RegIrqStatus = 12'h044;

  // cycles an access may wait for PREADY
  localparam int unsigned ApbReadyLimit = 64;

  virtual nhn_tb_apb_if apb_vif;
  bit apb_last_err;
  int unsigned apb_wait_last;
  int unsigned apb_access_count;

  function automatic void apb_idle();
    apb_vif.psel    = 1'b0;
    apb_vif.penable = 1'b0;
    apb_vif.pwrite  = 1'b0;
    apb_vif.paddr   = '0;
    apb_vif.pwdata  = '0;
    apb_vif.pstrb   = '0;
  endfunction

  // one transfer; the setup phase starts at the next falling edge, or at once when started
  // from a falling edge with at_once set
  task automatic apb_access(input bit write, input apb_addr_t addr, input apb_data_t wdata,
                            input apb_strb_t strb, output apb_data_t rdata, output bit slverr,
                            input bit at_once = 0);
    int unsigned waited = 0;
    if (!at_once) @(negedge apb_vif.clk);
    apb_vif.psel    = 1'b1;
    apb_vif.penable = 1'b0;
    apb_vif.pwrite  = write;
    apb_vif.paddr   = addr;
    apb_vif.pwdata  = write ? wdata : apb_data_t'($urandom);
    apb_vif.pstrb   = write ? strb : '0;
    @(negedge apb_vif.clk);
    apb_vif.penable = 1'b1;
    forever begin
      #1;
      if (apb_vif.pready === 1'b1) break;
      if (apb_vif.pready !== 1'b0) fail($sformatf("APB PREADY unknown at offset %h", addr));
      if (waited++ >= ApbReadyLimit) begin
        fail($sformatf("APB access to offset %h got no PREADY in %0d cycles", addr, waited));
        break;
      end
      @(negedge apb_vif.clk);
    end
    rdata  = apb_vif.prdata;
    slverr = apb_vif.pslverr;
    apb_wait_last = waited;
    apb_access_count++;
    apb_last_err = slverr;
    @(posedge apb_vif.clk);
    @(negedge apb_vif.clk);
    apb_idle();
  endtask

  task automatic apb_write(input apb_addr_t addr, input apb_data_t data,
                           input apb_strb_t strb = '1, input bit expect_err = 0);
    apb_data_t unused;
    bit slverr;
    apb_access(1'b1, addr, data, strb, unused, slverr);
    if (slverr != expect_err)
      fail($sformatf("APB write of %h to offset %h: PSLVERR %0d, expected %0d", data, addr, slverr,
                     expect_err));
  endtask

  task automatic apb_read(input apb_addr_t addr, output apb_data_t data,
                          input bit expect_err = 0);
    bit slverr;
    apb_access(1'b0, addr, '0, '0, data, slverr);
    if (slverr != expect_err)
      fail($sformatf("APB read of offset %h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
  endtask

  // a read compared under a mask
  task automatic apb_expect(input apb_addr_t addr, input apb_data_t value,
                            input apb_data_t mask = '1, input string what = "");
    apb_data_t data;
    apb_read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("%s: offset %h reads %h, expected %h under mask %h", what, addr, data, value,
                     mask));
  endtask

endpackage
