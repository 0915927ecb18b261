// ita_parser_bind: binds the checking model ita_parser_checker into every ita_parser.
bind ita_parser ita_parser_checker #(
    .CFG     (CFG),
    .REG_MASK(REG_MASK)
) u_checker (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_in_take     (in_take),
    .i_in_word     (in_word),
    .i_fwd_valid   (o_bus_valid),
    .i_fwd_ready   (i_bus_ready),
    .i_fwd_word    (fwd_word),
    .i_advance     (advance),
    .i_issue_slot  (stage_slot[0]),
    .i_result_valid(o_result_valid),
    .i_result_ready(i_result_ready),
    .i_result      (o_result)
);
