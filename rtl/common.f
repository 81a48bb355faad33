rtl/common/stm_pkg.sv
rtl/errmon/stm_errmon_pkg.sv
rtl/common/stm_secded_pkg.sv
rtl/common/stm_secded_enc.sv
rtl/common/stm_secded_dec.sv
rtl/common/stm_ram_1r1w.sv
rtl/common/stm_ram_queued.sv
rtl/common/stm_fifo.sv
