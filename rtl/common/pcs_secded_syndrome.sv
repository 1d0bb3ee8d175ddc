module pcs_secded_syndrome
  import pcs_pkg::*;
(
    input  word_t     word_i,
    input  ref_addr_t addr_i,
    output check_t    syndrome_o
);

  data_t  data;
  check_t check;

  assign data = word_i[DataWidth-1:0];
  assign check = word_i[WordWidth-1:DataWidth];
  assign syndrome_o = check ^ pcs_secded_pkg::data_check(data) ^ pcs_secded_pkg::addr_fold(addr_i);

endmodule
