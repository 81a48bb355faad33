rtl/bufmgr/stm_bufmgr_pkg.sv
rtl/bufmgr/stm_bufmgr_fwd.sv
rtl/bufmgr/stm_bufmgr_free.sv
rtl/bufmgr/stm_bufmgr_scrub.sv
rtl/bufmgr/stm_bufmgr_scrub_link.sv
rtl/bufmgr/stm_bufmgr_input.sv
rtl/bufmgr/stm_bufmgr_meet.sv
rtl/bufmgr/stm_bufmgr_store.sv
rtl/bufmgr/stm_bufmgr.sv
