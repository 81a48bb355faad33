-f rtl/stm_top.f
+incdir+dv/model
+incdir+dv/top
+incdir+dv/common
dv/model/stm_ref_pkg.sv
dv/regs_header/regs_header.c
dv/top/tb.sv
