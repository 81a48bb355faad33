# Reorder buffer at 64 entries

# At the full 1,024 entries the two designs were still being read after seven
# minutes, so the proof runs at 64 entries. That is two picker groups, and the
# mutated loop still takes one group past the end.

# The RAM wrapper is read as a black box on both sides, because the mutation is
# outside it and mapping its arrays to flip-flops would not fit in the run time.

[gold]
read_slang --ignore-assertions --top stm_order_rob -G ROB_ENTRIES=64 --blackboxed-module stm_ram_1r1w --unroll-limit 100000 gold/rtl/common/stm_pkg.sv gold/rtl/common/stm_secded_pkg.sv gold/rtl/common/stm_secded_enc.sv gold/rtl/common/stm_secded_dec.sv gold/rtl/common/stm_ram_1r1w.sv gold/rtl/common/stm_fifo.sv gold/rtl/order/stm_order_pkg.sv gold/rtl/order/stm_order_wbuf.sv gold/rtl/order/stm_order_rob.sv
prep -top stm_order_rob
memory_map
opt -fast

[gate]
read_slang --ignore-assertions --top stm_order_rob -G ROB_ENTRIES=64 --blackboxed-module stm_ram_1r1w --unroll-limit 100000 gate/rtl/common/stm_pkg.sv gate/rtl/common/stm_secded_pkg.sv gate/rtl/common/stm_secded_enc.sv gate/rtl/common/stm_secded_dec.sv gate/rtl/common/stm_ram_1r1w.sv gate/rtl/common/stm_fifo.sv gate/rtl/order/stm_order_pkg.sv gate/rtl/order/stm_order_wbuf.sv gate/rtl/order/stm_order_rob.sv
prep -top stm_order_rob
memory_map
opt -fast

[strategy sat]
use sat
depth 5
