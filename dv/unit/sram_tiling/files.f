rtl/pcs_pkg.sv
dv/unit/sram_tiling/fakeregfile_64x64_model.sv
syn/pcs_sram_cell.sv
dv/unit/sram_tiling/tb_sram_tiling.sv
