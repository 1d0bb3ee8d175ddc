module pcs_bank_router_cam
  import pcs_pkg::*;
#(
    parameter int unsigned NumBanks = 34
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic     [CamEntries-1:0]                 valid_i,
    input  bank_id_t [CamEntries-1:0]                 bank_i,
    input  logic     [  NumBanks-1:0][CamEntries-1:0] wr_hit_i,
    input  word_t    [  NumBanks-1:0]                 wr_data_i,
    output logic     [  NumBanks-1:0][CamEntries-1:0] match_o,
    output word_t    [CamEntries-1:0]                 data_o
);

  logic [NumBanks-1:0][CamEntries-1:0] match_q;
  word_t [CamEntries-1:0] data_q;
  word_t [CamEntries-1:0] data_d;
  logic [CamEntries-1:0] any_hit;

  // entries of each bank, registered: an entry is allocated several cycles before its bank is tested again
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned entry = 0; entry < CamEntries; entry++) begin
          match_q[bank][entry] <= valid_i[entry] && (bank_i[entry] == bank_id_t'(bank));
        end
      end
    end
  end

  // entry data: one bank owns an entry, so at most one write per entry and cycle
  always_comb begin
    for (int unsigned entry = 0; entry < CamEntries; entry++) begin
      data_d[entry]  = '0;
      any_hit[entry] = 1'b0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        data_d[entry] |= {WordWidth{wr_hit_i[bank][entry]}} & wr_data_i[bank];
        any_hit[entry] |= wr_hit_i[bank][entry];
      end
      if (!any_hit[entry]) begin
        data_d[entry] = data_q[entry];
      end
      if (!valid_i[entry]) begin
        data_d[entry] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  assign match_o = match_q;
  assign data_o  = data_q;

endmodule
