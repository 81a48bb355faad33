rtl/order/stm_order_pkg.sv
rtl/order/stm_order_wbuf.sv
rtl/order/stm_order_tick.sv
rtl/order/stm_order_hold.sv
rtl/order/stm_order_restart.sv
rtl/order/stm_order_list.sv
rtl/order/stm_order_rob.sv
rtl/order/stm_order.sv
