// Binds the ownership checker into every free list.
bind cps_buf_free cps_buf_free_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pop         (pop),
    .pop_index   (pop_index),
    .count       (count),
    .push_a      (push_a),
    .push_a_index(push_a_index),
    .push_b      (push_b),
    .push_b_index(push_b_index),
    .mark        (mark),
    .rewind      (rewind)
);
