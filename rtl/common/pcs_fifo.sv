module pcs_fifo #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(Depth);

  logic [Width-1:0] storage[Depth];
  logic [PtrWidth-1:0] read_ptr;
  logic [PtrWidth-1:0] write_ptr;
  logic [CountWidth-1:0] count;
  logic do_push;
  logic do_pop;

  // a push into a full fifo is taken only with a pop
  assign do_push = push_i && (!full_o || pop_i);
  assign do_pop  = pop_i && !empty_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (do_push) begin
        write_ptr <= (write_ptr == LastEntry) ? '0 : write_ptr + 1'b1;
      end
      if (do_pop) begin
        read_ptr <= (read_ptr == LastEntry) ? '0 : read_ptr + 1'b1;
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_push) begin
      storage[write_ptr] <= data_i;
    end
  end

  assign data_o  = storage[read_ptr];
  assign full_o  = (count == CountFull);
  assign empty_o = (count == '0);
  assign count_o = count;

endmodule
