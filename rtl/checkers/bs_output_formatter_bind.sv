bind bs_output_formatter bs_output_formatter_checker #(
    .FIFO_COUNT_W(FIFO_COUNT_W)
) u_output_formatter_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (drain.cmd_valid),
    .cmd_ready  (drain.cmd_ready),
    .cmd_op     (drain.cmd_op),
    .cmd_slot   (drain.cmd_slot),
    .op         (op_q),
    .done_valid (drain.done_valid),
    .crc_busy   (state_q == ST_CRC),
    .m_tvalid   (m_tvalid),
    .m_tready   (m_tready),
    .m_tdata    (m_tdata),
    .m_tlast    (m_tlast),
    .m_tid      (m_tid),
    .m_tuser    (m_tuser),
    .slot_en    (slot.en),
    .slot_we    (slot.we),
    .slot_planes(slot.planes),
    .filled     (filled_q),
    .reserved   (reserved_q),
    .pop        (pop)
);
