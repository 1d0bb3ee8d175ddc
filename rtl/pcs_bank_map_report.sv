module pcs_bank_map_report
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [   NumBanks-1:0] retire_i,
    input  logic                         no_spare_i,
    input  logic       [NumChannels-1:0] overrun_i,
    input  bank_id_t   [NumChannels-1:0] overrun_bank_i,
    output logic                         valid_o,
    output err_class_e                   class_o,
    output mem_id_t                      mem_o,
    output ref_addr_t                    addr_o,
    output check_t                       syndrome_o,
    output logic       [   NumBanks-1:0] retire_pending_o,
    output logic                         retire_valid_o,
    output bank_id_t                     retire_bank_o,
    output logic                         overrun_lost_o
);

  logic [NumBanks-1:0] retire_pending_q;
  logic [NumBanks-1:0] retire_pick;
  logic retire_any;
  bank_id_t retire_bank;
  logic no_spare_pending_q;
  logic [NumChannels-1:0] overrun_pending_q;
  bank_id_t [NumChannels-1:0] overrun_bank_q;

  logic no_spare_any;
  logic [NumChannels-1:0] overrun_any;
  logic [NumChannels-1:0] overrun_pick;
  bank_id_t [NumChannels-1:0] overrun_bank;
  channel_id_t overrun_channel;
  bank_id_t overrun_pick_bank;

  logic valid_q;
  logic retire_valid_q;
  err_class_e class_q;
  mem_id_t mem_q;
  ref_addr_t addr_q;

  assign retire_any   = |retire_pending_q;
  assign no_spare_any = no_spare_i || no_spare_pending_q;
  assign overrun_any  = overrun_i | overrun_pending_q;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    assign overrun_bank[channel] = overrun_i[channel] ? overrun_bank_i[channel]
        : overrun_bank_q[channel];
  end

  // lowest pending retirement: retirements of one cycle wait here and are reported one a cycle
  always_comb begin
    retire_pick = '0;
    retire_bank = '0;
    for (int unsigned bank = NumBanks; bank > 0; bank--) begin
      if (retire_pending_q[bank-1]) begin
        retire_pick = '0;
        retire_pick[bank-1] = 1'b1;
        retire_bank = bank_id_t'(bank - 1);
      end
    end
  end

  // lowest pending overrun
  always_comb begin
    overrun_pick = '0;
    overrun_channel = '0;
    overrun_pick_bank = '0;
    for (int unsigned channel = NumChannels; channel > 0; channel--) begin
      if (overrun_any[channel-1]) begin
        overrun_pick = '0;
        overrun_pick[channel-1] = 1'b1;
        overrun_channel = channel_id_t'(channel - 1);
        overrun_pick_bank = overrun_bank[channel-1];
      end
    end
  end

  // retire, then no spare, then overruns: the alarm classes go first
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      retire_valid_q <= 1'b0;
      class_q <= ErrRetire;
      mem_q <= '0;
      addr_q <= '0;
      retire_pending_q <= '0;
      no_spare_pending_q <= 1'b0;
      overrun_pending_q <= '0;
    end else begin
      valid_q <= retire_any || no_spare_any || (|overrun_any);
      retire_valid_q <= retire_any;
      retire_pending_q <= (retire_pending_q & ~retire_pick) | retire_i;
      no_spare_pending_q <= no_spare_any && retire_any;
      overrun_pending_q <= overrun_any;
      if (retire_any) begin
        class_q <= ErrRetire;
        mem_q   <= mem_id_t'(retire_bank);
        addr_q  <= '0;
      end else if (no_spare_any) begin
        class_q <= ErrNoSpare;
        mem_q   <= '0;
        addr_q  <= '0;
      end else if (|overrun_any) begin
        class_q <= ErrOverrun;
        mem_q <= mem_id_t'(overrun_pick_bank);
        addr_q <= ref_addr_t'(overrun_channel);
        overrun_pending_q <= overrun_any & ~overrun_pick;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      if (overrun_i[channel]) begin
        overrun_bank_q[channel] <= overrun_bank_i[channel];
      end
    end
  end

  assign valid_o = valid_q;
  assign class_o = class_q;
  assign mem_o = mem_q;
  assign addr_o = addr_q;
  assign syndrome_o = '0;
  assign retire_pending_o = retire_pending_q;
  assign retire_valid_o = retire_valid_q;
  assign retire_bank_o = bank_id_t'(mem_q);
  assign overrun_lost_o = |(overrun_i & overrun_pending_q);

endmodule
