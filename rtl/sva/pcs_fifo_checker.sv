module pcs_fifo_checker #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_i,
    input logic [     Width-1:0] data_i,
    input logic                  full_o,
    input logic                  pop_i,
    input logic [     Width-1:0] data_o,
    input logic                  empty_o,
    input logic [CountWidth-1:0] count_o
);

  // ghost scoreboard
  logic [Width-1:0] ghost_queue[$];
  logic [Width-1:0] ghost_head;
  int unsigned ghost_count;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ghost_queue.delete();
      ghost_count <= 0;
    end else begin
      if (pop_i && ghost_queue.size() > 0) begin
        void'(ghost_queue.pop_front());
      end
      if (push_i && ghost_queue.size() < Depth) begin
        ghost_queue.push_back(data_i);
      end
      ghost_count <= ghost_queue.size();
      if (ghost_queue.size() > 0) begin
        ghost_head <= ghost_queue[0];
      end
    end
  end

  // handshake rules
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && full_o |-> pop_i)
  else $error("push into a full fifo without a pop");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("pop from an empty fifo");

  // occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= Depth)
  else $error("fifo count %0d beyond depth %0d", count_o, Depth);

  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == (count_o == CountWidth'(Depth)))
  else $error("fifo full flag disagrees with count %0d", count_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (count_o == '0))
  else $error("fifo empty flag disagrees with count %0d", count_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) == ghost_count)
  else $error("fifo count %0d, expected %0d", count_o, ghost_count);

  // data order
  assert property (@(posedge clk_i) disable iff (!rst_ni) !empty_o |-> data_o == ghost_head)
  else $error("fifo head %h, expected %h", data_o, ghost_head);

endmodule

bind pcs_fifo pcs_fifo_checker #(
    .Width(Width),
    .Depth(Depth)
) u_pcs_fifo_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .data_i (data_i),
    .full_o (full_o),
    .pop_i  (pop_i),
    .data_o (data_o),
    .empty_o(empty_o),
    .count_o(count_o)
);
