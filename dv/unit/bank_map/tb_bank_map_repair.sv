module tb_bank_map_repair;
  tb_bank_map #(.RepairEnable(1'b1)) u_tb ();
endmodule
