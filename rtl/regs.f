rtl/regs/stm_regs_pkg.sv
rtl/regs/stm_regs_table.sv
rtl/regs/stm_regs.sv
