[tasks]
order
conservation
progress
cover_release
cover_timeout

[options]
order: mode bmc
order: depth 19
conservation: mode bmc
conservation: depth 19
progress: mode bmc
progress: depth 35
cover_release: mode cover
cover_release: depth 20
cover_timeout: mode cover
cover_timeout: depth 30

[engines]
order: smtbmc bitwuzla
conservation: smtbmc bitwuzla
progress: smtbmc yices
cover_release: smtbmc yices
cover_timeout: smtbmc yices

[script]
order: read_slang --ignore-assertions --top stm_order_fv stm_pkg.sv stm_errmon_pkg.sv stm_secded_pkg.sv stm_secded_enc.sv stm_secded_dec.sv stm_ram_1r1w.sv stm_ram_queued.sv stm_fifo.sv stm_order_pkg.sv stm_order_wbuf.sv stm_order_tick.sv stm_order_hold.sv stm_order_restart.sv stm_order_list.sv stm_order_rob.sv stm_order.sv stm_order_fv.sv
conservation: read_slang --ignore-assertions --top stm_order_fv stm_pkg.sv stm_errmon_pkg.sv stm_secded_pkg.sv stm_secded_enc.sv stm_secded_dec.sv stm_ram_1r1w.sv stm_ram_queued.sv stm_fifo.sv stm_order_pkg.sv stm_order_wbuf.sv stm_order_tick.sv stm_order_hold.sv stm_order_restart.sv stm_order_list.sv stm_order_rob.sv stm_order.sv stm_order_fv.sv
progress: read_slang --ignore-assertions --top stm_order_fv -G COMPLETIONS=0 -G ENGINE_LIFETIME=0 -G ENQ_STALLS=0 stm_pkg.sv stm_errmon_pkg.sv stm_secded_pkg.sv stm_secded_enc.sv stm_secded_dec.sv stm_ram_1r1w.sv stm_ram_queued.sv stm_fifo.sv stm_order_pkg.sv stm_order_wbuf.sv stm_order_tick.sv stm_order_hold.sv stm_order_restart.sv stm_order_list.sv stm_order_rob.sv stm_order.sv stm_order_fv.sv
cover_timeout: read_slang --ignore-assertions --top stm_order_fv -G COMPLETIONS=0 -G ENGINE_LIFETIME=0 -G ENQ_STALLS=0 stm_pkg.sv stm_errmon_pkg.sv stm_secded_pkg.sv stm_secded_enc.sv stm_secded_dec.sv stm_ram_1r1w.sv stm_ram_queued.sv stm_fifo.sv stm_order_pkg.sv stm_order_wbuf.sv stm_order_tick.sv stm_order_hold.sv stm_order_restart.sv stm_order_list.sv stm_order_rob.sv stm_order.sv stm_order_fv.sv
cover_release: read_slang --ignore-assertions --top stm_order_fv stm_pkg.sv stm_errmon_pkg.sv stm_secded_pkg.sv stm_secded_enc.sv stm_secded_dec.sv stm_ram_1r1w.sv stm_ram_queued.sv stm_fifo.sv stm_order_pkg.sv stm_order_wbuf.sv stm_order_tick.sv stm_order_hold.sv stm_order_restart.sv stm_order_list.sv stm_order_rob.sv stm_order.sv stm_order_fv.sv
order: read_verilog -formal -D CHECK_ORDER stm_order_fv_top.v
conservation: read_verilog -formal -D CHECK_CONSERVATION stm_order_fv_top.v
progress: read_verilog -formal -D CHECK_PROGRESS stm_order_fv_top.v
cover_release: read_verilog -formal -D COVER_RELEASE stm_order_fv_top.v
cover_timeout: read_verilog -formal -D COVER_TIMEOUT stm_order_fv_top.v
prep -top stm_order_fv_top
flatten
opt -full
opt_clean -purge
memory_map
opt -fast

[files]
../../rtl/common/stm_pkg.sv
../../rtl/errmon/stm_errmon_pkg.sv
../../rtl/common/stm_secded_pkg.sv
../../rtl/common/stm_secded_enc.sv
../../rtl/common/stm_secded_dec.sv
../../rtl/common/stm_ram_1r1w.sv
../../rtl/common/stm_ram_queued.sv
../../rtl/common/stm_fifo.sv
../../rtl/order/stm_order_pkg.sv
../../rtl/order/stm_order_wbuf.sv
../../rtl/order/stm_order_tick.sv
../../rtl/order/stm_order_hold.sv
../../rtl/order/stm_order_restart.sv
../../rtl/order/stm_order_list.sv
../../rtl/order/stm_order_rob.sv
../../rtl/order/stm_order.sv
stm_order_fv.sv
stm_order_fv_top.v
