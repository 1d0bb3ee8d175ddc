module pcs_sram_cell #(
    parameter  int unsigned      Words     = 1024,
    parameter  int unsigned      Width     = 55,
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

  // macro geometry
  localparam int unsigned MacroWords = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = 6;
  localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = 1 << RowWidth;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [RowWidth-1:0] rd_row;
  logic [RowWidth-1:0] wr_row;
  logic [MacroAddrWidth-1:0] rd_word;
  logic [MacroAddrWidth-1:0] wr_word;
  logic [PaddedWidth-1:0] wr_padded;
  logic [RowSlots-1:0][PaddedWidth-1:0] row_data;

  // the upper address bits pick the row, the lower six the macro word
  if (Rows > 1) begin : g_rows
    assign rd_row = rd_addr_i[AddrWidth-1:MacroAddrWidth];
    assign wr_row = wr_addr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_one_row
    assign rd_row = '0;
    assign wr_row = '0;
  end

  if (AddrWidth >= MacroAddrWidth) begin : g_full_word
    assign rd_word = rd_addr_i[MacroAddrWidth-1:0];
    assign wr_word = wr_addr_i[MacroAddrWidth-1:0];
  end else begin : g_short_word
    assign rd_word = MacroAddrWidth'(rd_addr_i);
    assign wr_word = MacroAddrWidth'(wr_addr_i);
  end

  assign wr_padded = PaddedWidth'(wr_data_i);

  // macro array, one read and one write port each
  for (genvar row = 0; row < Rows; row++) begin : g_row
    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i && (rd_row == RowWidth'(row))),
          .raddr_in (rd_word),
          .rdata_out(row_data[row][column*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i && (wr_row == RowWidth'(row))),
          .waddr_in (wr_word),
          .wdata_in (wr_padded[column*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
  end

  // A bank with its spare rows has 17 rows of macros. The row numbers past the last row read zero,
  // so that the read select is defined for every row number and not only in simulation.
  for (genvar row = Rows; row < RowSlots; row++) begin : g_no_row
    assign row_data[row] = '0;
  end

  // The macro read is registered, but its output is not defined after a cycle without a read,
  // so the wrapper keeps the last read word to hold it until the next read.
  logic rd_pending_q;
  logic [RowWidth-1:0] rd_row_q;
  logic [Width-1:0] hold_q;
  logic [Width-1:0] selected;

  always_ff @(posedge clk_i) begin
    rd_pending_q <= rd_en_i;
    if (rd_en_i) begin
      rd_row_q <= rd_row;
    end
    if (rd_pending_q) begin
      hold_q <= selected;
    end
  end

  assign selected  = row_data[rd_row_q][Width-1:0];
  assign rd_data_o = rd_pending_q ? selected : hold_q;

endmodule
