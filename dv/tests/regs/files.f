-GNumChannels=16
-f rtl/pcs_mbist.f
-f rtl/sva.f
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
dv/tests/regs/tb_regs_pkg.sv
dv/tests/regs/tb_regs.sv
dv/tests/regs/regs_hdr.c
