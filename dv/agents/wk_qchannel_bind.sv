// Binds the Q-Channel protocol checker to the Q-Channel agent of the testbench.
bind wk_qchannel_agent wk_qchannel_sva u_qchannel_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .qreq_n(qreq_no),
    .qaccept_n(qaccept_ni),
    .qdeny(qdeny_i),
    .qactive(qactive_i)
);
