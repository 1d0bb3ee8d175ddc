// the memory cell for the equivalence checks stores nothing: the configs make its read data an
// input that gold and gate share, which stands for any content that equal writes leave, and
// its other pins outputs that eqy compares
module pcs_sram_cell #(
    parameter  int unsigned      Words     = 1024,
    parameter  int unsigned      Width     = 55,
    parameter  pcs_pkg::mem_id_t MemId     = '0,
    localparam int unsigned      AddrWidth = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

endmodule
