// Checker binds

// Aging rule of each die queue
bind cfl_fsch_dieq cfl_fsch_dieq_aging #(
    .CLASSES(CLASSES),
    .CLASS_W(CLASS_W),
    .AGING_W(AGING_W)
) u_aging (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_aging_limit(i_aging_limit),
    .i_waiting    (waiting),
    .i_grant      (i_grant),
    .i_grant_class(plan_class_r),
    .i_skip       (skip_r)
);
