// the memory cell for the router proof: the properties concern the enables at its pins, never
// the data, so it stores nothing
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

  assign rd_data_o = '0;

endmodule
