# Layout switch at full size, with in-range table indices

# The mutated range check can differ only for an index beyond the table. The
# register unit refuses such an index before any owner sees it, and every
# table of the switch has at most 16 entries, so the wrapper drives a 4-bit
# index and the proof covers every request that the switch can receive.

[gold]
read_slang --ignore-assertions --no-implicit-memories --top equiv_m036 gold/rtl/common/stm_pkg.sv gold/rtl/pacer/stm_pacer_switch.sv ../../../../dv/mutants/equiv/M036.sv
prep -top equiv_m036
flatten
memory_map
opt -fast

[gate]
read_slang --ignore-assertions --no-implicit-memories --top equiv_m036 gate/rtl/common/stm_pkg.sv gate/rtl/pacer/stm_pacer_switch.sv ../../../../dv/mutants/equiv/M036.sv
prep -top equiv_m036
flatten
memory_map
opt -fast


# Keep the request nets inside the partitions, so that every partition sees
# the 4-bit index and not a free 16-bit cut
[match equiv_m036]
gold-nomatch cfg_req*
gate-nomatch cfg_req*
gold-nomatch u_switch.i_cfg_req*
gate-nomatch u_switch.i_cfg_req*
gold-nomatch u_switch.cfg_*
gate-nomatch u_switch.cfg_*

[strategy sat]
use sat
depth 5
