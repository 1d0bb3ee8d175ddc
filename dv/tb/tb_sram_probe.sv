module tb_sram_probe #(
    parameter  int unsigned      Words     = 1024,
    parameter  int unsigned      Width     = 55,
    parameter  pcs_pkg::mem_id_t MemId     = '0,
    localparam int unsigned      AddrWidth = $clog2(Words)
) (
    input logic                 clk_i,
    input logic                 rd_en_i,
    input logic [AddrWidth-1:0] rd_addr_i,
    input logic                 wr_en_i,
    input logic [AddrWidth-1:0] wr_addr_i
);

  // the edge that takes an access closes cycle tb_pkg::cycle
  always @(posedge clk_i) begin
    if (rd_en_i === 1'b1 && !$isunknown(rd_addr_i)) begin
      tb_pkg::probe_read(int'(MemId), int'(rd_addr_i), tb_pkg::cycle);
    end
    if (wr_en_i === 1'b1 && !$isunknown(wr_addr_i)) begin
      tb_pkg::probe_write(int'(MemId), int'(wr_addr_i), tb_pkg::cycle);
    end
  end

endmodule

bind pcs_sram_cell tb_sram_probe #(
    .Words(Words),
    .Width(Width),
    .MemId(MemId)
) tb_probe (
    .clk_i(clk_i),
    .rd_en_i(rd_en_i),
    .rd_addr_i(rd_addr_i),
    .wr_en_i(wr_en_i),
    .wr_addr_i(wr_addr_i)
);
