`include "nhn_assert.svh"

module nhn_cover_io_slots
  import nhn_cfg_pkg::*;
  import nhn_io_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    rd_demand_i,
    input logic                    wr_demand_i,
    input logic [IoSlotCountW-1:0] read_count,
    input logic [IoSlotCountW-1:0] write_count
);

  // The arms of slot_reserve that end in a return are not counted by the line coverage, so
  // each case of the reservation is counted here instead
  localparam int unsigned Half = NumIoSlots / 2;

  `NHN_COVER(c_io_reserve_idle_free, !rd_demand_i && (read_count == '0))
  `NHN_COVER(c_io_reserve_idle_held, !rd_demand_i && (read_count != '0))
  `NHN_COVER(c_io_reserve_floor, rd_demand_i && (32'(read_count) + 1 >= Half))
  `NHN_COVER(c_io_reserve_half, rd_demand_i && (32'(read_count) + 1 < Half))
  `NHN_COVER(c_io_reserve_write_floor, wr_demand_i && (32'(write_count) + 1 >= Half))

endmodule

bind nhn_io_slots nhn_cover_io_slots u_cover_io_slots (.*);
