// Binds the ownership checker into every free list.
bind cps_buf_free cps_buf_free_checker #(
    .DEPTH  (DEPTH),
    .RETURNS(RETURNS),
    .REWIND (REWIND)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .pop       (pop),
    .pop_index (pop_index),
    .count     (count),
    .empty     (empty),
    .free_map  (free_map),
    .push      (push),
    .push_index(push_index),
    .mark      (mark),
    .rewind    (rewind)
);
