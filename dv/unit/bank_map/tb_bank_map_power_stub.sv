module tb_bank_map_power_stub
  import pcs_pkg::*;
#(
    parameter int unsigned NumBanks = 34
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  power_want_e  [NumBanks-1:0] want,
    input  logic         [NumBanks-1:0] fault_set,
    input  int unsigned                 latency_min,
    input  int unsigned                 latency_max,
    output logic         [NumBanks-1:0] req,
    output logic         [NumBanks-1:0] ret,
    output logic         [NumBanks-1:0] ack,
    output logic         [NumBanks-1:0] fault,
    output power_state_e [NumBanks-1:0] state,
    output logic         [NumBanks-1:0] on
);

  longint now;
  longint ack_at[NumBanks];

  // state and on follow the registers alone, so on falls in the cycle in which a request rises
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      case ({
        req[bank], ack[bank]
      })
        2'b00:   state[bank] = PowerOn;
        2'b10:   state[bank] = PowerEntering;
        2'b11:   state[bank] = PowerOff;
        default: state[bank] = PowerLeaving;
      endcase
      on[bank] = state[bank] == PowerOn && !fault[bank];
    end
  end

  always @(posedge clk) begin
    now <= now + 1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (!rst_n) begin
        req[bank]   <= 1'b0;
        ret[bank]   <= 1'b0;
        ack[bank]   <= 1'b0;
        fault[bank] <= 1'b0;
      end else begin
        if (fault_set[bank]) fault[bank] <= 1'b1;
        // the request changes only once the acknowledge has followed it, and freezes at an error
        if (!fault[bank] && req[bank] == ack[bank]) begin
          if ((want[bank] != WantOn) != req[bank]) begin
            req[bank] <= !req[bank];
            if (!req[bank]) ret[bank] <= want[bank] == WantRetain;
            ack_at[bank] = now + 1 + $urandom_range(latency_max, latency_min);
          end
        end else if (!fault[bank] && now + 1 >= ack_at[bank]) begin
          ack[bank] <= req[bank];
        end
      end
    end
  end

  initial now = 0;

endmodule
