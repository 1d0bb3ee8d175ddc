module pcs_bank_map_search
  import pcs_pkg::*;
#(
    parameter  int unsigned NumBanks = 34,
    localparam int unsigned Levels   = (NumBanks > 1) ? $clog2(NumBanks) : 1,
    localparam int unsigned Leaves   = 1 << Levels
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic     [NumBanks-1:0]                   valid_i,
    input  logic     [NumBanks-1:0]                   urgent_i,
    input  logic     [NumBanks-1:0][TestSeqWidth-1:0] age_i,
    output logic                                      found_o,
    output bank_id_t                                  bank_o
);

  typedef struct packed {
    logic                    valid;
    logic                    urgent;
    logic [TestSeqWidth-1:0] age;
    bank_id_t                bank;
  } candidate_t;

  // ties go to the left child, which holds the lower bank numbers
  function automatic candidate_t better(candidate_t left, candidate_t right);
    candidate_t winner;
    if (left.valid != right.valid) begin
      winner = left.valid ? left : right;
    end else if (left.urgent != right.urgent) begin
      winner = left.urgent ? left : right;
    end else if (right.age > left.age) begin
      winner = right;
    end else begin
      winner = left;
    end
    return winner;
  endfunction

  // node k has the children 2k and 2k+1, the leaves are Leaves to 2*Leaves-1
  candidate_t node[1:2*Leaves-1];

  // key register
  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    if (leaf < NumBanks) begin : g_bank
      candidate_t key_q;

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          key_q <= '0;
        end else begin
          key_q.valid <= valid_i[leaf];
          key_q.urgent <= urgent_i[leaf];
          key_q.age <= age_i[leaf];
          key_q.bank <= bank_id_t'(leaf);
        end
      end

      assign node[Leaves+leaf] = key_q;
    end else begin : g_pad
      assign node[Leaves+leaf] = '0;
    end
  end

  // tournament, registered at even heights and at the root
  for (genvar index = 1; index < Leaves; index++) begin : g_node
    localparam int unsigned Depth = $clog2(index + 1) - 1;
    localparam int unsigned Height = Levels - Depth;

    candidate_t winner;
    assign winner = better(node[2*index], node[2*index+1]);

    if ((Height % 2 == 0) || (Depth == 0)) begin : g_stage
      candidate_t winner_q;

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          winner_q <= '0;
        end else begin
          winner_q <= winner;
        end
      end

      assign node[index] = winner_q;
    end else begin : g_comb
      assign node[index] = winner;
    end
  end

  assign found_o = node[1].valid;
  assign bank_o  = node[1].bank;

endmodule
