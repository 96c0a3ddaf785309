// nhn_connect alone proves its own a_connect_set_range, which the pipeline harness assumes
bind nhn_connect nhn_formal_reset u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
