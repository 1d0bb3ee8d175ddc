rtl/pcs_pkg.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
rtl/common/pcs_ram_1r1w.sv
dv/unit/sram/tb_sram.sv
