+define+STM_RAM_MACROS
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeram7_256x34.sv
rtl/common/asap7/fakeram7_64x28.sv
-f rtl/common.f
-f rtl/asap7.f
-f rtl/order.f
-f rtl/regs.f
+incdir+dv/model
+incdir+dv/common
+incdir+dv/order
dv/order/stm_order_sva.sv
dv/model/stm_ref_pkg.sv
dv/order_timeout/tb.sv
