rtl/errmon/stm_errmon_watchdog.sv
rtl/errmon/stm_errmon_flush.sv
rtl/errmon/stm_errmon_block.sv
rtl/errmon/stm_errmon.sv
