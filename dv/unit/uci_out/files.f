dv/unit/mem/tb_axi_pkg.sv
dv/unit/mem/tb_axi_mem.sv
