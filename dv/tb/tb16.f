-GNumChannels=16
-y dv/tb
-f rtl/pcs_mbist.f
-f rtl/sva.f
dv/models/pcs_sram_fault_pkg.sv
dv/models/pcs_sram_cell.sv
dv/tb/tb_pkg.sv
dv/tb/tb_sram_probe.sv
dv/tb/tb_tdc.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_fuse.sv
dv/tb/tb_safety.sv
dv/tb/tb_power.sv
dv/tb/tb_monitor.sv
dv/tb/tb_wrap_stage.sv
dv/tb/tb_wrap_user.sv
dv/tb/tb_wrap_bus.sv
dv/tb/tb_top.sv
dv/model/pcs_secded.c
dv/model/pcs_model.c
dv/model/pcs_march_model.c
dv/model/pcs_boot_model.c
dv/model/pcs_hdr.c
dv/model/pcs_model_selftest.c
dv/model/pcs_wrap_model.c
dv/model/pcs_wrap_selftest.c
