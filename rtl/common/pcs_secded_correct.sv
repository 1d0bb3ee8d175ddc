module pcs_secded_correct
  import pcs_pkg::*;
(
    // check bits only reach the syndrome
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t       word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  check_t      syndrome_i,
    output data_t       data_o,
    output word_state_e state_o
);

  data_t flip;
  logic  check_hit;

  // single data bit
  always_comb begin
    for (int unsigned index = 0; index < DataWidth; index++) begin
      flip[index] = (syndrome_i == pcs_secded_pkg::DataColumns[index]);
    end
  end

  // single check bit
  always_comb begin
    check_hit = 1'b0;
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      check_hit = check_hit | (syndrome_i == check_t'(1 << row));
    end
  end

  always_comb begin
    if (syndrome_i == '0) begin
      state_o = WsClean;
    end else if (check_hit || (flip != '0)) begin
      state_o = WsCorrected;
    end else if (syndrome_i == PoisonSyndrome) begin
      state_o = WsPoisoned;
    end else begin
      state_o = WsUncorrectable;
    end
  end

  assign data_o = word_i[DataWidth-1:0] ^ flip;

endmodule
