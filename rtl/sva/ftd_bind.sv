// Checker binds

bind ftd_fifo ftd_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);

bind ftd_ram_sp ftd_ram_sva #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_ram_sva (
    .clk(clk),
    .read_en(en && !we),
    .write_en(en && we),
    .read_addr(addr),
    .write_addr(addr)
);

bind ftd_ram_1r1w ftd_ram_sva #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_ram_sva (
    .clk(clk),
    .read_en(re),
    .write_en(we),
    .read_addr(raddr),
    .write_addr(waddr)
);

bind ftd_siso_sched ftd_siso_inbuf_sva #(
    .OFFSET_W(OFFSET_W),
    .WRITE_INDEX_W(INDEX_W),
    .READ_INDEX_W(WIDE_INDEX_W)
) u_inbuf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tick(tick),
    .half_begin(half_begin),
    .write_en(write_en),
    .write_bank(write_bank),
    .write_addr(write_addr),
    .write_index(write_index),
    .read_en(read_en),
    .read_bank(read_bank),
    .read_addr(read_addr),
    .window_odd(window[0]),
    .fwd_index(fwd_index),
    .bwd_index(bwd_index),
    .near_index(near_index),
    .far_index(far_index)
);
