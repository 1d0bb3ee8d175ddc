module tb_monitor #(
    parameter int NumChannels = 4,
    parameter int NumBanks    = 10
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [   NumChannels-1:0] evt_valid,
    input logic [NumChannels*12-1:0] evt_bin,
    input logic [ NumChannels*3-1:0] evt_fine,
    input logic [   NumChannels-1:0] slot_start,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [              11:0] paddr,
    input logic [              31:0] pwdata,
    input logic [               3:0] pstrb,
    input logic [              31:0] prdata,
    input logic                      pready,
    input logic                      pslverr,
    input logic [      NumBanks-1:0] bank_pwr_req,
    input logic [      NumBanks-1:0] bank_pwr_ret,
    input logic [      NumBanks-1:0] bank_pwr_ack
);
  import tb_pkg::*;

  longint reset_cycles;
  longint release_cycle;
  longint apb_in_reset;
  longint apb_in_first_reset_cycle;
  bit was_reset;
  logic [NumBanks-1:0] last_req = 'x;
  logic [NumBanks-1:0] last_ret = 'x;
  logic [NumBanks-1:0] last_ack = 'x;

  // inputs go to the model in the order the specification gives within a cycle:
  // boundary, then the event, then APB writes completing in the cycle
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      pcs_model_reset(cycle);
      reset_cycles++;
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
        if (was_reset) begin
          apb_in_reset++;
          tb_error("APB transfer completed while in reset");
        end else begin
          apb_in_first_reset_cycle++;
        end
      end
      was_reset = 1'b1;
    end else begin
      if (was_reset) begin
        release_cycle = cycle;
      end
      was_reset = 1'b0;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (slot_start[channel]) begin
          pcs_model_boundary(channel, cycle);
        end
        if (evt_valid[channel]) begin
          pcs_model_event_time(channel, int'({evt_bin[channel*12+:12], evt_fine[channel*3+:3]}),
                               cycle);
        end
      end
      if (psel === 1'b1 && penable === 1'b1) begin
        if ($isunknown(pready)) begin
          tb_error("pready_o unknown in an access phase");
        end else if (pready) begin
          if ($isunknown(pslverr)) begin
            tb_error("pslverr_o unknown");
          end
          void'(pcs_model_apb(
              int'(pwrite),
              int'(paddr),
              int'(pwdata),
              int'(pstrb),
              int'(prdata),
              int'(pslverr),
              cycle
          ));
        end
      end
    end

    // power pins, handed over when they change; the model judges them once a test turns its
    // tracking on
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank_pwr_req[bank] !== last_req[bank] || bank_pwr_ret[bank] !== last_ret[bank] ||
          bank_pwr_ack[bank] !== last_ack[bank]) begin
        pcs_model_power_pin(bank, int'(bank_pwr_req[bank] === 1'b1),
                            int'(bank_pwr_ret[bank] === 1'b1), int'(bank_pwr_ack[bank] === 1'b1),
                            cycle);
      end
    end
    last_req = bank_pwr_req;
    last_ret = bank_pwr_ret;
    last_ack = bank_pwr_ack;
  end

endmodule
