-f build/top_audit/rtl/stm_top.f
+incdir+dv/model
+incdir+dv/top
dv/model/stm_ref_pkg.sv
dv/top/tb.sv
