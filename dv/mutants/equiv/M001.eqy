# Hold table at full size

[gold]
read_slang --ignore-assertions --no-implicit-memories --top stm_order_hold gold/rtl/common/stm_pkg.sv gold/rtl/order/stm_order_pkg.sv gold/rtl/order/stm_order_hold.sv
prep -top stm_order_hold
memory_map
opt -fast

[gate]
read_slang --ignore-assertions --no-implicit-memories --top stm_order_hold gate/rtl/common/stm_pkg.sv gate/rtl/order/stm_order_pkg.sv gate/rtl/order/stm_order_hold.sv
prep -top stm_order_hold
memory_map
opt -fast

[strategy sat]
use sat
depth 5
