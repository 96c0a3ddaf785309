dv/unit/io_port/nhn_io_model_pkg.sv
dv/unit/io_port/nhn_io_port_tb.sv
