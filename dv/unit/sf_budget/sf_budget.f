dv/unit/sf_budget/nhn_sf_budget_tb.sv
