# Scheduler at 64 queues, 8 groups and 4 ports

# At the full size (4,096 queues, 256 groups) partitioning had not finished
# after seven minutes, so the proof runs at the small size of the unit bench.
# The reset loop of the group table keeps its extra group past the end.

# The RAM wrapper, the list unit, the level unit, the hold unit and the shaping unit are read
# as black boxes on both sides. The mutation is outside them, the RAM arrays would not fit in the
# run time as flip-flops, and the reader does not take the list unit's output
# arguments.

[gold]
read_slang --ignore-assertions --no-implicit-memories --top stm_sched -G QUEUES=64 -G GROUPS=8 -G PORTS=4 --blackboxed-module stm_ram_1r1w --blackboxed-module stm_ram_queued --blackboxed-module stm_sched_list --blackboxed-module stm_sched_level --blackboxed-module stm_sched_shape --blackboxed-module stm_sched_hold --blackboxed-module stm_shaper --blackboxed-module stm_wheel gold/rtl/common/stm_pkg.sv gold/rtl/common/stm_secded_pkg.sv gold/rtl/common/stm_secded_enc.sv gold/rtl/common/stm_secded_dec.sv gold/rtl/common/stm_ram_1r1w.sv gold/rtl/common/stm_fifo.sv gold/rtl/shaper/stm_shaper_pkg.sv gold/rtl/shaper/stm_shaper_mul.sv gold/rtl/shaper/stm_shaper_div.sv gold/rtl/shaper/stm_shaper_pipe.sv gold/rtl/shaper/stm_shaper_table.sv gold/rtl/shaper/stm_shaper.sv gold/rtl/wheel/stm_wheel_cursor.sv gold/rtl/wheel/stm_wheel_mem.sv gold/rtl/wheel/stm_wheel.sv gold/rtl/sched/stm_sched_pkg.sv gold/rtl/common/stm_ram_queued.sv gold/rtl/sched/stm_sched_list.sv gold/rtl/sched/stm_sched_walk.sv gold/rtl/sched/stm_sched_level.sv gold/rtl/sched/stm_sched_charges.sv gold/rtl/sched/stm_sched_shape.sv gold/rtl/sched/stm_sched_hold.sv gold/rtl/sched/stm_sched.sv
prep -top stm_sched
memory_map
opt -fast

[gate]
read_slang --ignore-assertions --no-implicit-memories --top stm_sched -G QUEUES=64 -G GROUPS=8 -G PORTS=4 --blackboxed-module stm_ram_1r1w --blackboxed-module stm_ram_queued --blackboxed-module stm_sched_list --blackboxed-module stm_sched_level --blackboxed-module stm_sched_shape --blackboxed-module stm_sched_hold --blackboxed-module stm_shaper --blackboxed-module stm_wheel gate/rtl/common/stm_pkg.sv gate/rtl/common/stm_secded_pkg.sv gate/rtl/common/stm_secded_enc.sv gate/rtl/common/stm_secded_dec.sv gate/rtl/common/stm_ram_1r1w.sv gate/rtl/common/stm_fifo.sv gate/rtl/shaper/stm_shaper_pkg.sv gate/rtl/shaper/stm_shaper_mul.sv gate/rtl/shaper/stm_shaper_div.sv gate/rtl/shaper/stm_shaper_pipe.sv gate/rtl/shaper/stm_shaper_table.sv gate/rtl/shaper/stm_shaper.sv gate/rtl/wheel/stm_wheel_cursor.sv gate/rtl/wheel/stm_wheel_mem.sv gate/rtl/wheel/stm_wheel.sv gate/rtl/sched/stm_sched_pkg.sv gate/rtl/common/stm_ram_queued.sv gate/rtl/sched/stm_sched_list.sv gate/rtl/sched/stm_sched_walk.sv gate/rtl/sched/stm_sched_level.sv gate/rtl/sched/stm_sched_charges.sv gate/rtl/sched/stm_sched_shape.sv gate/rtl/sched/stm_sched_hold.sv gate/rtl/sched/stm_sched.sv
prep -top stm_sched
memory_map
opt -fast

[strategy sat]
use sat
depth 5
