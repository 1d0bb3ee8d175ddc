module pcs_secded_enc
  import pcs_pkg::*;
(
    input  data_t     data_i,
    input  ref_addr_t addr_i,
    input  logic      poison_i,
    output word_t     word_o
);

  check_t check;

  always_comb begin
    check = pcs_secded_pkg::data_check(data_i) ^ pcs_secded_pkg::addr_fold(addr_i);
    if (poison_i) begin
      check = check ^ PoisonSyndrome;
    end
  end

  assign word_o = {check, data_i};

endmodule
