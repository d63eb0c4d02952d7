// Whole-message and wait checks in every alb_host_merger
bind alb_host_merger alb_host_merger_sva #(
    .SOURCES(SOURCES)
) u_merger_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_src_valid(i_src_valid),
    .o_src_ready(o_src_ready),
    .i_src(i_src),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_beat(o_beat)
);
