# Reorder buffer at 16 entries

# At the full 1,024 entries the two designs were still being read after seven
# minutes, and at 64 entries the proof had done 415 of its 4,651 partitions
# after three minutes, so it runs at the 16 entries of the unit bench. The
# mutated loop still takes one picker group past the end.

# The RAM wrapper is read as a black box on both sides, because the mutation is
# outside it and mapping its arrays to flip-flops would not fit in the run time.

[gold]
read_slang --ignore-assertions --no-implicit-memories --top stm_order_rob -G ROB_ENTRIES=16 --blackboxed-module stm_ram_1r1w --unroll-limit 100000 gold/rtl/common/stm_pkg.sv gold/rtl/common/stm_secded_pkg.sv gold/rtl/common/stm_secded_enc.sv gold/rtl/common/stm_secded_dec.sv gold/rtl/common/stm_ram_1r1w.sv gold/rtl/common/stm_fifo.sv gold/rtl/order/stm_order_pkg.sv gold/rtl/order/stm_order_wbuf.sv gold/rtl/order/stm_order_list.sv gold/rtl/order/stm_order_rob.sv
prep -top stm_order_rob
memory_map
opt -fast

[gate]
read_slang --ignore-assertions --no-implicit-memories --top stm_order_rob -G ROB_ENTRIES=16 --blackboxed-module stm_ram_1r1w --unroll-limit 100000 gate/rtl/common/stm_pkg.sv gate/rtl/common/stm_secded_pkg.sv gate/rtl/common/stm_secded_enc.sv gate/rtl/common/stm_secded_dec.sv gate/rtl/common/stm_ram_1r1w.sv gate/rtl/common/stm_fifo.sv gate/rtl/order/stm_order_pkg.sv gate/rtl/order/stm_order_wbuf.sv gate/rtl/order/stm_order_list.sv gate/rtl/order/stm_order_rob.sv
prep -top stm_order_rob
memory_map
opt -fast

[strategy sat]
use sat
depth 5
