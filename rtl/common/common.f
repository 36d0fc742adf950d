rtl/common/iv_reset_sync.sv
rtl/common/iv_fifo.sv
rtl/common/iv_fifo_head.sv
rtl/common/iv_rr_arb.sv
rtl/common/iv_err_queue.sv
rtl/common/iv_age_matrix.sv
rtl/common/iv_ram_1p.sv
rtl/common/iv_ram_1r1w.sv
rtl/common/iv_secded_enc.sv
rtl/common/iv_secded_dec.sv
rtl/common/iv_add_split.sv
rtl/common/iv_crc32_bytes.sv
rtl/common/iv_plru_pick.sv
rtl/common/iv_plru_update.sv
rtl/common/iv_secded_beat_enc.sv
