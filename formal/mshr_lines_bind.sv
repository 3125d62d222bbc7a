// MSHR ownership and answer checker on every slice.
bind cb_mshr mshr_lines_check #(
    .Entries(Entries),
    .Targets(Targets)
) u_lines_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_q     (valid_q),
    .active_q    (active_q),
    .line_q      (line_q),
    .retire      (retire),
    .tgt_valid_q (tgt_valid_q),
    .tgt_due_q   (tgt_due_q),
    .commit_k1   (commit_k1),
    .is_request  (is_request),
    .stale       (stale),
    .hit         (k1_q.hit),
    .act         (act),
    .alloc_new   (alloc_new),
    .new_idx     (new_idx),
    .match_idx   (match_idx),
    .next_target (next_target),
    .rd_clear    (rd_clear),
    .rd_clear_idx(rd_clear_idx),
    .rd_clear_tgt(rd_clear_tgt),
    .wr_clear    (wr_clear),
    .wr_clear_idx(wr_clear_idx),
    .wr_clear_tgt(wr_clear_tgt)
);
