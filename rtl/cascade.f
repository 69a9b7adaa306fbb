rtl/ool_casc_crc.v
rtl/ool_casc_rx_parse.v
rtl/ool_casc_rx_buffer.v
rtl/ool_casc_rx.v
rtl/ool_casc_gate.v
rtl/ool_casc_tx_buffer.v
rtl/ool_casc_tx.v
rtl/ool_casc_period.v
