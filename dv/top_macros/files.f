+define+STM_RAM_MACROS
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeram7_256x34.sv
rtl/common/asap7/fakeram7_64x28.sv
-f rtl/asap7.f
-f rtl/stm_top.f
+incdir+dv/model
+incdir+dv/top
+incdir+dv/common
dv/model/stm_ref_pkg.sv
dv/regs_header/regs_header.c
dv/top/tb.sv
