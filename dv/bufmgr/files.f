-f rtl/common.f
-f rtl/bufmgr.f
+incdir+dv/model
+incdir+dv/common
dv/bufmgr/stm_bufmgr_sva.sv
dv/model/stm_ref_pkg.sv
dv/bufmgr/stm_ram_probe.sv
dv/bufmgr/tb.sv
