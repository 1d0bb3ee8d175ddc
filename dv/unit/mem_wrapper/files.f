rtl/pcs_pkg.sv
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
rtl/common/pcs_ram_1r1w.sv
rtl/pcs_mem_wrapper.sv
rtl/sva/pcs_mem_wrapper_checker.sv
dv/unit/mem_wrapper/tb_mem_wrapper.sv
