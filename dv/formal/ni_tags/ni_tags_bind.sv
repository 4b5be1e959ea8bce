// Binds the tag ownership properties into every lny_ni_tags

bind lny_ni_tags ni_tags_check #(
    .Tags     (Tags),
    .TagBits  (lny_pkg::TagBits),
    .CountBits(CountBits)
) u_ni_tags_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .alloc_i    (alloc_i),
    .alloc_tag  (alloc_tag),
    .busy_q     (busy_q),
    .live_q     (live_q),
    .fresh_q    (fresh_q),
    .in_use_q   (in_use_q),
    .free_slots (u_free_list.storage_q),
    .free_count (u_free_list.count_q),
    .free_read_q(u_free_list.read_pointer_q)
);
