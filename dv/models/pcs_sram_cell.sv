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
  import pcs_sram_fault_pkg::*;

  sram_memory memory;

  initial begin
    if (Width > SramMaxWidth) begin
      $fatal(1, "sram %0d: width %0d beyond the model's %0d", MemId, Width, SramMaxWidth);
    end
    memory = new(Words, Width, MemId);
    sram_register(memory);
  end

  // read before write, so a read sees the word as it was before the edge
  always @(posedge clk_i) begin
    memory.tick();
    if (rd_en_i === 1'b1 && !$isunknown(rd_addr_i)) begin
      memory.port_check(int'(rd_addr_i), 1'b0);
    end
    if (wr_en_i === 1'b1 && !$isunknown(wr_addr_i)) begin
      memory.port_check(int'(wr_addr_i), 1'b1);
    end
    if (rd_en_i === 1'b1) begin
      if ($isunknown(rd_addr_i)) begin
        rd_data_o <= 'x;
      end else if (!memory.port_allowed() || (wr_en_i === 1'b1 && wr_addr_i === rd_addr_i)) begin
        rd_data_o <= Width'(memory.random_word_urandom());
      end else begin
        rd_data_o <= Width'(memory.read(int'(rd_addr_i)));
      end
    end
    if (wr_en_i === 1'b1) begin
      if ($isunknown(wr_addr_i)) begin
        $error("sram %0d: write with an unknown address", MemId);
      end else if (memory.port_allowed()) begin
        memory.write(int'(wr_addr_i), sram_word_t'(wr_data_i));
      end
    end
  end

endmodule
