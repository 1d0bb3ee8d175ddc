rtl/pcs_pkg.sv
rtl/common/pcs_secded_pkg.sv
rtl/common/pcs_secded_enc.sv
rtl/common/pcs_secded_syndrome.sv
rtl/common/pcs_secded_correct.sv
dv/unit/secded/tb_secded.sv
dv/unit/secded/secded_ref.c
