// behavioral model of the 64 x 64 register-file macro, from its liberty and lef views
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Words = 64;
  localparam int unsigned Width = 64;

  logic [Width-1:0] memory[Words];

  function automatic logic [Width-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // The output is registered on rclk and is not defined after an edge without a read. A read of the
  // word that wclk writes on the same edge is not defined either, so both return a random word.
  always @(posedge rclk) begin
    if (ren_in !== 1'b1) begin
      rdata_out <= random_word();
    end else if ($isunknown(raddr_in)) begin
      rdata_out <= 'x;
    end else if (wclk === 1'b1 && wen_in === 1'b1 && waddr_in === raddr_in) begin
      rdata_out <= random_word();
    end else begin
      rdata_out <= memory[raddr_in];
    end
  end

  // bit write mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      if ($isunknown(waddr_in)) begin
        $error("fakeregfile_64x64 %m: write with an unknown address");
      end else begin
        memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

endmodule
