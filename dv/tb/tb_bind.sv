// Properties of the formal proofs, bound into their units at the chip sizes.
bind blsu_alloc_queue blsu_alloc_queue_sva #(
    .Entries(Entries),
    .Reserve(Reserve)
) u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .strict_i      (strict_i),
    .mode_pending_i(mode_pending_i),
    .lane_take_i   (lane_take_i),
    .release_i     (release_i),
    .lane_index_i  (lane_index_o),
    .credit_one_i  (credit_one_o),
    .free_i        (free_q),
    .owner_i       (owner_q),
    .held_i        (held_q)
);

// Atomic writes share the write port but not the ring, so the ring grant is given.
bind blsu_csb blsu_csb_sva u_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .strict_i       (config_i.strict),
    .cache_wr_resp_i(cache_wr_resp_i),
    .write_req_i    (write_req),
    .grant_i        (write_grant),
    .atomic_done_i  (atomic_done),
    .write_done_i   (write_done_o),
    .accept_i       (accept),
    .merge_i        (merge),
    .target_i       (target),
    .head_i         (head_q),
    .valid_i        (valid_q)
);
