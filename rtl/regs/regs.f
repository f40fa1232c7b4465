eu_regs_pkg.sv
eu_regs_check.sv
eu_regs_map.sv
eu_regs_count.sv
eu_regs.sv
