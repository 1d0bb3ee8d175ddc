module pcs_boot_assign
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic                          test_run_i,
    input  logic        [   NumBanks-1:0] retired_i,
    input  bank_id_t                      retired_count_i,
    // the load waits while boot still sends retire reports
    input  logic                          hold_i,
    output logic                          load_o,
    output bank_role_e  [   NumBanks-1:0] role_o,
    output channel_id_t [   NumBanks-1:0] owner_o,
    output logic        [NumChannels-1:0] live_o,
    output bank_id_t    [NumChannels-1:0] accum_bank_o,
    output bank_id_t    [NumChannels-1:0] readout_bank_o,
    output logic                          no_spare_o
);

  // banks placed per cycle of the walk
  localparam int unsigned StepBanks = 2;
  localparam int unsigned LiveWidth = $clog2(NumChannels + 1);
  localparam int unsigned Steps = (NumBanks + StepBanks - 1) / StepBanks;
  localparam bank_id_t LastStep = bank_id_t'((Steps - 1) * StepBanks);

  typedef logic [LiveWidth-1:0] live_count_t;

  typedef enum logic [2:0] {
    AsIdle,
    AsLimit,
    AsWalk,
    AsLoad,
    AsDone
  } assign_state_e;

  assign_state_e state_q;
  bank_id_t passing_q;
  live_count_t live_count_q;
  bank_id_t channel_banks_q;
  bank_id_t walk_q;
  bank_id_t rank_q;
  // retired banks from the walk position on
  logic [NumBanks-1:0] retired_left_q;

  bank_role_e [NumBanks-1:0] role_q;
  channel_id_t [NumBanks-1:0] owner_q;
  logic [NumChannels-1:0] live_q;
  bank_id_t [NumChannels-1:0] accum_bank_q;
  bank_id_t [NumChannels-1:0] readout_bank_q;

  // channels that get two banks
  live_count_t live_count;

  assign live_count = (passing_q >= bank_id_t'(2 * NumChannels)) ? live_count_t'(NumChannels)
      : live_count_t'(passing_q >> 1);

  // banks of this step and their rank among the passing banks
  bank_id_t [StepBanks-1:0] walk_bank;
  logic [StepBanks-1:0] walk_in;
  logic [StepBanks-1:0] walk_retired;
  logic [StepBanks-1:0] walk_pass;
  bank_id_t [StepBanks-1:0] walk_rank;
  bank_id_t walk_rank_next;

  always_comb begin
    bank_id_t rank;
    rank = rank_q;
    for (int unsigned offset = 0; offset < StepBanks; offset++) begin
      walk_bank[offset] = walk_q + bank_id_t'(offset);
      walk_in[offset] = walk_bank[offset] < bank_id_t'(NumBanks);
      walk_retired[offset] = retired_left_q[offset];
      walk_pass[offset] = walk_in[offset] && !walk_retired[offset];
      walk_rank[offset] = rank;
      rank = rank + bank_id_t'(walk_pass[offset]);
    end
    walk_rank_next = rank;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= AsIdle;
      passing_q <= '0;
      live_count_q <= '0;
      channel_banks_q <= '0;
      walk_q <= '0;
      rank_q <= '0;
      retired_left_q <= '0;
      live_q <= '0;
    end else begin
      case (state_q)
        AsIdle: begin
          if (start_i) begin
            state_q   <= AsLimit;
            passing_q <= bank_id_t'(NumBanks) - retired_count_i;
          end
        end
        AsLimit: begin
          state_q <= AsWalk;
          live_count_q <= live_count;
          channel_banks_q <= bank_id_t'({live_count, 1'b0});
          walk_q <= '0;
          rank_q <= '0;
          retired_left_q <= retired_i;
          for (int unsigned channel = 0; channel < NumChannels; channel++) begin
            live_q[channel] <= live_count_t'(channel) < live_count;
          end
        end
        AsWalk: begin
          if (walk_q == LastStep) begin
            state_q <= AsLoad;
          end
          walk_q <= walk_q + bank_id_t'(StepBanks);
          rank_q <= walk_rank_next;
          retired_left_q <= retired_left_q >> StepBanks;
        end
        AsLoad: begin
          if (!hold_i) begin
            state_q <= AsDone;
          end
        end
        default: begin
          state_q <= AsDone;
        end
      endcase
    end
  end

  // roles in bank order: channel pairs first, then spares
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      role_q <= '{default: RoleRetired};
      owner_q <= '0;
      accum_bank_q <= '0;
      readout_bank_q <= '0;
    end else if (state_q == AsWalk) begin
      for (int unsigned offset = 0; offset < StepBanks; offset++) begin
        if (walk_in[offset]) begin
          if (!walk_pass[offset]) begin
            role_q[walk_bank[offset]]  <= RoleRetired;
            owner_q[walk_bank[offset]] <= '0;
          end else if (walk_rank[offset] < channel_banks_q) begin
            role_q[walk_bank[offset]]  <= walk_rank[offset][0] ? RoleReadout : RoleAccum;
            owner_q[walk_bank[offset]] <= channel_id_t'(walk_rank[offset] >> 1);
            if (walk_rank[offset][0]) begin
              readout_bank_q[walk_rank[offset]>>1] <= walk_bank[offset];
            end else begin
              accum_bank_q[walk_rank[offset]>>1] <= walk_bank[offset];
            end
          end else begin
            role_q[walk_bank[offset]]  <= test_run_i ? RoleReady : RoleTesting;
            owner_q[walk_bank[offset]] <= '0;
          end
        end
      end
    end
  end

  assign load_o = (state_q == AsLoad) && !hold_i;
  assign role_o = role_q;
  assign owner_o = owner_q;
  assign live_o = live_q;
  assign accum_bank_o = accum_bank_q;
  assign readout_bank_o = readout_bank_q;
  assign no_spare_o = (state_q == AsLoad) && !hold_i
      && ((live_count_q != live_count_t'(NumChannels)) || (passing_q == channel_banks_q));

endmodule
