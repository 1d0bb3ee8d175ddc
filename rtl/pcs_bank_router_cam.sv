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
  logic [NumBanks-1:0][CamEntries-1:0] hit_q;
  word_t [NumBanks-1:0] wr_data_q;
  logic [CamEntries-1:0] write;
  word_t [CamEntries-1:0] write_data;
  word_t [CamEntries-1:0] entry_data;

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

  // write stage: the hit and data are registered, the entry is updated one cycle later, and
  // the data output forwards the pending write, so a read in the next cycle sees it as before
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        hit_q[bank] <= wr_hit_i[bank] & valid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wr_data_q <= wr_data_i;
  end

  // one bank owns an entry, so at most one write per entry and cycle
  always_comb begin
    for (int unsigned entry = 0; entry < CamEntries; entry++) begin
      write[entry] = 1'b0;
      write_data[entry] = '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        write[entry] |= hit_q[bank][entry];
        write_data[entry] |= {WordWidth{hit_q[bank][entry]}} & wr_data_q[bank];
      end
      entry_data[entry] = write[entry] ? write_data[entry] : data_q[entry];
    end
  end

  // a freed entry clears at once
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < CamEntries; entry++) begin
      data_q[entry] <= valid_i[entry] ? entry_data[entry] : '0;
    end
  end

  assign match_o = match_q;
  assign data_o  = entry_data;

endmodule
