rtl/pkg/nhn_pkg.sv
rtl/ram/nhn_ram_sp.sv
rtl/ram/nhn_ram_2p.sv
rtl/core/nhn_rr_arb.sv
rtl/core/nhn_fifo.sv
rtl/core/nhn_ingress.sv
rtl/core/nhn_sf_decide.sv
rtl/core/nhn_req_pipe.sv
rtl/core/nhn_trackers.sv
rtl/core/nhn_snoop.sv
rtl/core/nhn_rsp_in.sv
rtl/core/nhn_rsp_out.sv
rtl/core/nhn_data_path.sv
rtl/core/nhn_mem_port.sv
rtl/top/nhn_top.sv
