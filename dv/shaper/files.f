-f rtl/common.f
-f rtl/shaper.f
+incdir+dv/model
dv/model/stm_ref_pkg.sv
dv/shaper/tb.sv
