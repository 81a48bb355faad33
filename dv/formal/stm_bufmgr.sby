[tasks]
conservation
cover

[options]
conservation: mode bmc
conservation: depth 22
cover: mode cover
cover: depth 24

[engines]
conservation: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top stm_bufmgr_fv stm_pkg.sv stm_errmon_pkg.sv stm_secded_pkg.sv stm_secded_enc.sv stm_secded_dec.sv stm_ram_1r1w.sv stm_ram_queued.sv stm_fifo.sv stm_bufmgr_pkg.sv stm_bufmgr_fwd.sv stm_bufmgr_free.sv stm_bufmgr_scrub.sv stm_bufmgr_scrub_link.sv stm_bufmgr_input.sv stm_bufmgr_meet.sv stm_bufmgr_store.sv stm_bufmgr.sv stm_bufmgr_fv.sv
conservation: read_verilog -formal -D CHECK_CONSERVATION stm_bufmgr_fv_top.v
cover: read_verilog -formal -D COVER stm_bufmgr_fv_top.v
prep -top stm_bufmgr_fv_top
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
../../rtl/bufmgr/stm_bufmgr_pkg.sv
../../rtl/bufmgr/stm_bufmgr_fwd.sv
../../rtl/bufmgr/stm_bufmgr_free.sv
../../rtl/bufmgr/stm_bufmgr_scrub.sv
../../rtl/bufmgr/stm_bufmgr_scrub_link.sv
../../rtl/bufmgr/stm_bufmgr_input.sv
../../rtl/bufmgr/stm_bufmgr_meet.sv
../../rtl/bufmgr/stm_bufmgr_store.sv
../../rtl/bufmgr/stm_bufmgr.sv
stm_bufmgr_fv.sv
stm_bufmgr_fv_top.v
