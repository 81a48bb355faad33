-f rtl/common.f
-f rtl/order.f
+incdir+dv/model
dv/model/stm_ref_pkg.sv
dv/order/tb.sv
