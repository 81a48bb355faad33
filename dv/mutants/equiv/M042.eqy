# Shaper charge pipeline at 16 nodes

# At the floor itself both compares choose the floor, so the written committed
# tokens are the same. The multipliers are read as black boxes on both sides,
# because the mutation does not touch them.

[gold]
read_slang --ignore-assertions --no-implicit-memories --top stm_shaper_pipe -G NODES=16 gold/rtl/common/stm_pkg.sv gold/rtl/shaper/stm_shaper_pkg.sv gold/rtl/shaper/stm_shaper_mul.sv gold/rtl/shaper/stm_shaper_pipe.sv
blackbox stm_shaper_mul
prep -top stm_shaper_pipe
memory_map
opt -fast

[gate]
read_slang --ignore-assertions --no-implicit-memories --top stm_shaper_pipe -G NODES=16 gate/rtl/common/stm_pkg.sv gate/rtl/shaper/stm_shaper_pkg.sv gate/rtl/shaper/stm_shaper_mul.sv gate/rtl/shaper/stm_shaper_pipe.sv
blackbox stm_shaper_mul
prep -top stm_shaper_pipe
memory_map
opt -fast

[strategy sat]
use sat
depth 5
