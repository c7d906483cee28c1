rtl/bs_popcount.sv
rtl/bs_sense_rx.sv
rtl/bs_slot_buffer.sv
rtl/bs_crc32_128.sv
rtl/bs_output_formatter.sv
