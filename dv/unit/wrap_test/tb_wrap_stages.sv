// a chain of registers, 0 to 4, as an integrator places them on a bus signal group
module tb_wrap_stages #(
    parameter int Width  = 1,
    parameter int Stages = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] d,
    output logic [Width-1:0] q
);
  if (Stages == 0) begin : g_wire
    assign q = d;
  end else begin : g_chain
    logic [Width-1:0] chain[Stages];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int stage = 0; stage < Stages; stage++) chain[stage] <= '0;
      end else begin
        chain[0] <= d;
        for (int stage = 1; stage < Stages; stage++) chain[stage] <= chain[stage-1];
      end
    end

    assign q = chain[Stages-1];
  end
endmodule
