module pcs_ram_1r1w #(
    parameter  int unsigned      Words     = 1024,
    parameter  int unsigned      Width     = 55,
    // only the memory cell uses its identifier
    /* verilator lint_off UNUSEDPARAM */
    parameter  pcs_pkg::mem_id_t MemId     = '0,
    /* verilator lint_on UNUSEDPARAM */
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

  localparam int unsigned FlopBitsMax = 4096;

  if (Words * Width > FlopBitsMax) begin : g_cell

    pcs_sram_cell #(
        .Words(Words),
        .Width(Width),
        .MemId(MemId)
    ) u_cell (
        .clk_i(clk_i),
        .rd_en_i(rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o),
        .wr_en_i(wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i)
    );

  end else begin : g_flops

    logic [Width-1:0] memory[Words];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        memory[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= memory[rd_addr_i];
      end
    end

  end

endmodule
