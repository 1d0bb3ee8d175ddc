// integrator's pipeline stages on one signal group, 0 to 4 deep, chosen at run time; the stages
// have no reset, so whatever is in flight at a reset arrives after it
module tb_wrap_stage #(
    parameter int Width = 1
) (
    input  logic             clk,
    input  int               depth,
    input  logic [Width-1:0] in,
    output logic [Width-1:0] out
);
  localparam int MaxDepth = 4;

  logic [Width-1:0] line[MaxDepth];

  always @(posedge clk) begin
    line[0] <= in;
    for (int index = 1; index < MaxDepth; index++) begin
      line[index] <= line[index-1];
    end
  end

  always_comb begin
    out = depth <= 0 ? in : line[(depth>MaxDepth?MaxDepth : depth)-1];
  end

endmodule
