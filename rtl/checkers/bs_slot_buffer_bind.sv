bind bs_slot_buffer bs_slot_buffer_checker #(
    .NUM_CLIENTS(NUM_CLIENTS)
) u_slot_buffer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .client_en    (client_en),
    .client_slot  (client_slot),
    .client_planes(client_planes),
    .client_addr  (client_addr),
    .client_reads (client_reads),
    .client_writes(client_writes)
);
