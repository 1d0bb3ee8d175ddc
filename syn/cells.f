syn/pcs_sram_cell.sv
