// Binds the FIFO properties into every lny_fifo

bind lny_fifo fifo_check #(
    .Depth      (Depth),
    .DataBits   ($bits(data_t)),
    .CountBits  (CountBits),
    .PointerBits(PointerBits)
) u_fifo_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push           (push),
    .pop            (pop),
    .data_i         (data_i),
    .data_o         (data_o),
    .count_q        (count_q),
    .write_pointer_q(write_pointer_q),
    .read_pointer_q (read_pointer_q),
    .storage_q      (storage_q)
);
