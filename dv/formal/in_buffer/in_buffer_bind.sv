// Binds the free list properties into every lny_in_buffer

bind lny_in_buffer in_buffer_check #(
    .EntryBits($bits(entry_t))
) u_in_buffer_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .arrive      (arrive),
    .arrive_slot (arrive_slot),
    .arrived     (arrived),
    .release_any (release_any),
    .release_slot(release_slot),
    .moving      (moving),
    .free_slots_q(free_slots_q),
    .free_read_q (free_read_q),
    .free_write_q(free_write_q),
    .free_count_q(free_count_q),
    .next_q      (next_q),
    .count_q     (count_q),
    .filled_q    (filled_q),
    .position_q  (position_q),
    .back_q      (back_q)
);
