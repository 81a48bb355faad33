# Table command engine at full size

[gold]
read_slang --ignore-assertions --no-implicit-memories --top stm_regs_table gold/rtl/common/stm_pkg.sv gold/rtl/regs/stm_regs_table.sv
prep -top stm_regs_table
memory_map
opt -fast

[gate]
read_slang --ignore-assertions --no-implicit-memories --top stm_regs_table gate/rtl/common/stm_pkg.sv gate/rtl/regs/stm_regs_table.sv
prep -top stm_regs_table
memory_map
opt -fast

# Leave the timer and the state register unmatched, because the mutated timer
# holds the negated count and only the state sequence that zeroes it before
# every wait makes the two designs agree. The property checker finds the
# invariant itself.
[match stm_regs_table]
gold-nomatch timer_*
gate-nomatch timer_*
gold-nomatch state_*
gate-nomatch state_*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
