-f rtl/common.f
-f rtl/order.f
-f rtl/regs.f
+incdir+dv/model
+incdir+dv/common
+incdir+dv/order
dv/order/stm_order_sva.sv
dv/model/stm_ref_pkg.sv
dv/order_timeout/tb.sv
