-f rtl/common.f
-f rtl/regs.f
+incdir+dv/model
+incdir+dv/common
+incdir+dv/regs
dv/model/stm_ref_pkg.sv
dv/regs/tb.sv
