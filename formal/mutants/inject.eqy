# read_slang ties every bus signal that a unit outside the scope drives to x, which eqy
# would take as a don't care, so these become inputs; the other bus signals become outputs
[gold]
read_slang --top pcs_inject_equiv -G NumChannels=1 -y gold/rtl -y gold/rtl/common -y gold/rtl/if --libext .sv gold/rtl/pcs_pkg.sv gold/rtl/pcs_regs_pkg.sv gold/formal/mutants/equiv_cell.sv gold/formal/mutants/pcs_inject_equiv.sv
expose -input w:role_bus.* w:power_bus.* w:stat_bus* w:cam_bus.* w:cfg_bus.boundary w:inject_bus.ref_*_fired
expose -input w:rowmap_bus.* w:rowmap_bus.entry %d w:*bank_bus*.rd_en w:*bank_bus*.rd_bank w:*bank_bus*.rd_addr w:*bank_bus*.wr_*
expose -input w:log_bus.alarm_status w:log_bus.irq_status w:log_bus.fifo_* w:log_bus.fifo_pop %d w:log_bus.head_* w:log_bus.count
expose -input w:apb_ref_bus.rd_gnt w:apb_ref_bus.rsp_* w:apb_ref_bus.wr_gnt w:apb_ref_bus.wr_drop w:*.u_cell.rd_data_o
expose -input w:wrap_bus.*
expose w:*_bus* w:inject_bus.bank_* %d w:*.u_cell.*_i %u
prep -top pcs_inject_equiv
memory_map
setundef -zero

[gate]
read_slang --top pcs_inject_equiv -G NumChannels=1 -y gate/rtl -y gate/rtl/common -y gate/rtl/if --libext .sv gate/rtl/pcs_pkg.sv gate/rtl/pcs_regs_pkg.sv gold/formal/mutants/equiv_cell.sv gold/formal/mutants/pcs_inject_equiv.sv
expose -input w:role_bus.* w:power_bus.* w:stat_bus* w:cam_bus.* w:cfg_bus.boundary w:inject_bus.ref_*_fired
expose -input w:rowmap_bus.* w:rowmap_bus.entry %d w:*bank_bus*.rd_en w:*bank_bus*.rd_bank w:*bank_bus*.rd_addr w:*bank_bus*.wr_*
expose -input w:log_bus.alarm_status w:log_bus.irq_status w:log_bus.fifo_* w:log_bus.fifo_pop %d w:log_bus.head_* w:log_bus.count
expose -input w:apb_ref_bus.rd_gnt w:apb_ref_bus.rsp_* w:apb_ref_bus.wr_gnt w:apb_ref_bus.wr_drop w:*.u_cell.rd_data_o
expose -input w:wrap_bus.*
expose w:*_bus* w:inject_bus.bank_* %d w:*.u_cell.*_i %u
prep -top pcs_inject_equiv
memory_map
setundef -zero

# the hit flag and the arm are proved together, with the arm register that the register
# block resets, because the hit flag differs only in the cycle after a reset
[match *]
gold-nomatch *.wr_inject_hit_q
gold-nomatch *wr_inject_arm*

[partition *]
amend *fi_bank_arm*
amend inject_bus.bank_wr_arm

[collect *]
join *

# yosys's sat gives up on these after a long build, so they go to the sby strategy at once
[strategy sat]
use sat
noapply pcs_inject_equiv.u_regs.shadow_q
noapply pcs_inject_equiv.u_regs.u_commit.global_active_q
noapply pcs_inject_equiv.u_regs.u_commit.global_next_q
noapply pcs_inject_equiv.u_bank_router.u_cam.write_data
noapply pcs_inject_equiv.u_regs.u_ref_encoder.check
depth 1
timeout 2

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
