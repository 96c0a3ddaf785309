dv/unit/ctrl/nhn_ctrl_tb.sv
