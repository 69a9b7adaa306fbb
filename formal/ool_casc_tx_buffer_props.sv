// Cascade transmit buffer properties

// A read can wait one cycle behind a write to its bank, so the head takes one
// cycle longer than in the FIFO
bind ool_casc_tx_buffer ool_fifo_props #(
    .WIDTH       (WIDTH),
    .DEPTH_LOG2  (DEPTH_LOG2),
    .HEAD_LATENCY(3)
) u_props (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
