module pcs_ref_arbiter
  import pcs_pkg::*;
#(
    localparam int unsigned NumClients = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       open_i,
    input  logic      [NumClients-1:0] rd_req_i,
    input  ref_addr_t [NumClients-1:0] rd_addr_i,
    output logic      [NumClients-1:0] rd_gnt_o,
    input  logic      [NumClients-1:0] wr_req_i,
    input  ref_addr_t [NumClients-1:0] wr_addr_i,
    input  logic      [NumClients-1:0] wr_cond_i,
    output logic      [NumClients-1:0] wr_gnt_o,
    output logic                       wr_drop_o,
    input  logic                       init_req_i,
    output logic                       init_gnt_o
);

  // client numbers, also the order of aged reads
  localparam int unsigned ClientReadout = 0;
  localparam int unsigned ClientApb = 1;
  localparam int unsigned ClientScrub = 2;
  localparam int unsigned ClientTte = 3;

  localparam int unsigned WaitWidth = 6;
  localparam logic [WaitWidth-1:0] WaitMax = '1;
  localparam int unsigned AgeBit = 5;

  logic      [NumClients-1:0] blocked;
  logic      [NumClients-1:0] held;
  logic      [NumClients-1:0] wr_open;
  logic      [NumClients-1:0] eligible;
  logic      [NumClients-1:0] aged;
  logic      [NumClients-1:0] aged_pick;
  logic      [NumClients-1:0] top_pick;
  logic      [NumClients-1:0] low_pick;
  logic      [ WaitWidth-1:0] wait_q        [NumClients];
  logic                       top_turn_q;
  logic                       low_turn_q;

  logic      [NumClients-1:0] watch_hit;
  logic                       watch_valid_q;
  ref_addr_t                  watch_addr_q;
  logic                       dirty_q;

  always_comb begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      aged[client] = wait_q[client][AgeBit];
    end
  end

  // same-word hazard: a read waits while any write to its word is requested, until it has aged
  always_comb begin
    for (int unsigned reader = 0; reader < NumClients; reader++) begin
      blocked[reader] = 1'b0;
      for (int unsigned writer = 0; writer < NumClients; writer++) begin
        if (writer != ClientReadout) begin
          blocked[reader] = blocked[reader] ||
              (wr_req_i[writer] && (wr_addr_i[writer] == rd_addr_i[reader]));
        end
      end
      blocked[reader] = blocked[reader] && !aged[reader];
    end
  end

  // an aged read holds every write to its word until it is granted, because a word written
  // in every cycle would otherwise keep the read out for ever
  always_comb begin
    for (int unsigned writer = 0; writer < NumClients; writer++) begin
      held[writer] = 1'b0;
      for (int unsigned reader = 0; reader < NumClients; reader++) begin
        held[writer] = held[writer] ||
            (rd_req_i[reader] && aged[reader] && (wr_addr_i[writer] == rd_addr_i[reader]));
      end
    end
  end

  assign wr_open  = wr_req_i & ~held;

  assign eligible = open_i ? (rd_req_i & ~blocked) : '0;

  // aged reads first, lowest client number among them
  always_comb begin
    aged_pick = '0;
    for (int client = NumClients - 1; client >= 0; client--) begin
      if (eligible[client] && aged[client]) begin
        aged_pick = '0;
        aged_pick[client] = 1'b1;
      end
    end
  end

  // readout and apb share the top priority in turn
  always_comb begin
    top_pick = '0;
    if (eligible[ClientReadout] && (!eligible[ClientApb] || !top_turn_q)) begin
      top_pick[ClientReadout] = 1'b1;
    end else if (eligible[ClientApb]) begin
      top_pick[ClientApb] = 1'b1;
    end
  end

  // scrubber and transparent test take the cycles left
  always_comb begin
    low_pick = '0;
    if (eligible[ClientScrub] && (!eligible[ClientTte] || !low_turn_q)) begin
      low_pick[ClientScrub] = 1'b1;
    end else if (eligible[ClientTte]) begin
      low_pick[ClientTte] = 1'b1;
    end
  end

  always_comb begin
    if (aged_pick != '0) begin
      rd_gnt_o = aged_pick;
    end else if (top_pick != '0) begin
      rd_gnt_o = top_pick;
    end else begin
      rd_gnt_o = low_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned client = 0; client < NumClients; client++) begin
        wait_q[client] <= '0;
      end
      top_turn_q <= 1'b0;
      low_turn_q <= 1'b0;
    end else begin
      for (int unsigned client = 0; client < NumClients; client++) begin
        if (!rd_req_i[client] || rd_gnt_o[client]) begin
          wait_q[client] <= '0;
        end else if (open_i && wait_q[client] != WaitMax) begin
          wait_q[client] <= wait_q[client] + 1'b1;
        end
      end
      if (rd_gnt_o[ClientReadout]) begin
        top_turn_q <= 1'b1;
      end else if (rd_gnt_o[ClientApb]) begin
        top_turn_q <= 1'b0;
      end
      if (rd_gnt_o[ClientScrub]) begin
        low_turn_q <= 1'b1;
      end else if (rd_gnt_o[ClientTte]) begin
        low_turn_q <= 1'b0;
      end
    end
  end

  // writes in fixed order, clients only once the store is open
  always_comb begin
    wr_gnt_o   = '0;
    init_gnt_o = 1'b0;
    if (open_i && wr_open[ClientApb]) begin
      wr_gnt_o[ClientApb] = 1'b1;
    end else if (open_i && wr_open[ClientTte]) begin
      wr_gnt_o[ClientTte] = 1'b1;
    end else if (open_i && wr_open[ClientScrub]) begin
      wr_gnt_o[ClientScrub] = 1'b1;
    end else if (init_req_i) begin
      init_gnt_o = 1'b1;
    end
  end

  // scrub write-back watch: any write to the word read last makes it dirty. a write that an aged
  // scrub read overtook stays requested and goes ahead of the write-back by priority, so it
  // still marks the word
  always_comb begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      watch_hit[client] = wr_gnt_o[client] && (wr_addr_i[client] == watch_addr_q);
    end
  end

  assign wr_drop_o = wr_gnt_o[ClientScrub] && wr_cond_i[ClientScrub] &&
      (!watch_valid_q || dirty_q || (wr_addr_i[ClientScrub] != watch_addr_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      watch_addr_q <= '0;
      dirty_q <= 1'b0;
    end else if (rd_gnt_o[ClientScrub]) begin
      watch_valid_q <= 1'b1;
      watch_addr_q <= rd_addr_i[ClientScrub];
      dirty_q <= 1'b0;
    end else if (watch_hit != '0) begin
      dirty_q <= 1'b1;
    end
  end

endmodule
