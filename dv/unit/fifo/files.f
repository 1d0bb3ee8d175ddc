rtl/common/pcs_fifo.sv
rtl/sva/pcs_fifo_checker.sv
dv/unit/fifo/tb_fifo.sv
