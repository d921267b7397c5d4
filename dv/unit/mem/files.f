dv/unit/mem/tb_axi_pkg.sv
