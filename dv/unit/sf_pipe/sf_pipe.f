dv/unit/sf_pipe/nhn_sf_model_pkg.sv
dv/unit/sf_pipe/nhn_sf_pipe_tb.sv
