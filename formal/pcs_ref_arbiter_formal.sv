module pcs_ref_arbiter_formal
  import pcs_pkg::*;
#(
    localparam int unsigned NumClients = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       open_i,
    input logic      [NumClients-1:0] rd_req_i,
    input ref_addr_t [NumClients-1:0] rd_addr_i,
    input logic      [NumClients-1:0] wr_req_i,
    input ref_addr_t [NumClients-1:0] wr_addr_i,
    input logic      [NumClients-1:0] wr_cond_i
);

  localparam int unsigned ClientReadout = 0;
  localparam int unsigned ClientApb = 1;
  localparam int unsigned ClientScrub = 2;
  localparam int unsigned ClientTte = 3;

  localparam int unsigned AgeCycles = RefReadWaitMax / 2;

  // the arbiter only compares addresses, and eight values give every pattern of equal
  // addresses among seven requests and the scrub watch
  localparam int unsigned AddressValues = 8;

  logic [NumClients-1:0] rd_gnt;
  logic [NumClients-1:0] wr_gnt;
  logic                  wr_drop;
  logic                  init_gnt;

  pcs_ref_arbiter u_arbiter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .open_i    (open_i),
      .rd_req_i  (rd_req_i),
      .rd_addr_i (rd_addr_i),
      .rd_gnt_o  (rd_gnt),
      .wr_req_i  (wr_req_i),
      .wr_addr_i (wr_addr_i),
      .wr_cond_i (wr_cond_i),
      .wr_gnt_o  (wr_gnt),
      .wr_drop_o (wr_drop),
      .init_req_i(!open_i),
      .init_gnt_o(init_gnt)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // previous cycle, for the request rules
  logic                       past_valid_q;
  logic                       open_q;
  logic      [NumClients-1:0] rd_req_q;
  logic      [NumClients-1:0] rd_gnt_q;
  ref_addr_t [NumClients-1:0] rd_addr_q;
  logic      [NumClients-1:0] wr_req_q;
  logic      [NumClients-1:0] wr_gnt_q;
  ref_addr_t [NumClients-1:0] wr_addr_q;
  logic      [NumClients-1:0] wr_cond_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    open_q <= open_i;
    rd_req_q <= rd_req_i;
    rd_gnt_q <= rd_gnt;
    rd_addr_q <= rd_addr_i;
    wr_req_q <= wr_req_i;
    wr_gnt_q <= wr_gnt;
    wr_addr_q <= wr_addr_i;
    wr_cond_q <= wr_cond_i;
  end

  // read wait, counted while the store is open
  logic [6:0] wait_q[NumClients];

  always_ff @(posedge clk_i) begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (!rst_ni || !rd_req_i[client] || rd_gnt[client] || !open_i) begin
        wait_q[client] <= '0;
      end else if (wait_q[client] != '1) begin
        wait_q[client] <= wait_q[client] + 1'b1;
      end
    end
  end

  // scrub write-back rule: other writes to the word waiting at the scrub read or granted after it
  logic      scrub_read_q;
  ref_addr_t scrub_addr_q;
  logic      scrub_raced_q;
  logic      other_write_waiting;
  logic      other_write_granted;

  always_comb begin
    other_write_waiting = 1'b0;
    other_write_granted = 1'b0;
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (client != ClientScrub) begin
        other_write_waiting = other_write_waiting ||
            (wr_req_i[client] && wr_addr_i[client] == rd_addr_i[ClientScrub]);
        other_write_granted = other_write_granted ||
            (wr_gnt[client] && wr_addr_i[client] == scrub_addr_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_read_q  <= 1'b0;
      scrub_addr_q  <= '0;
      scrub_raced_q <= 1'b0;
    end else if (rd_gnt[ClientScrub]) begin
      scrub_read_q  <= 1'b1;
      scrub_addr_q  <= rd_addr_i[ClientScrub];
      scrub_raced_q <= other_write_waiting;
    end else if (other_write_granted) begin
      scrub_raced_q <= 1'b1;
    end
  end

  // environment: requests held until granted, the store opens once after reset
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assume (!open_i);
    end
    assume (!wr_req_i[ClientReadout]);
    for (int unsigned client = 0; client < NumClients; client++) begin
      assume (rd_addr_i[client] < ref_addr_t'(AddressValues));
      assume (wr_addr_i[client] < ref_addr_t'(AddressValues));
    end
    assume ((wr_cond_i & ~(NumClients'(1) << ClientScrub)) == '0);
    if (past_valid_q && rst_ni) begin
      assume (!open_q || open_i);
      for (int unsigned client = 0; client < NumClients; client++) begin
        if (rd_req_q[client] && !rd_gnt_q[client]) begin
          assume (rd_req_i[client] && rd_addr_i[client] == rd_addr_q[client]);
        end
        if (wr_req_q[client] && !wr_gnt_q[client]) begin
          assume (wr_req_i[client] && wr_addr_i[client] == wr_addr_q[client]);
          assume (wr_cond_i[client] == wr_cond_q[client]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert ((rd_gnt & (rd_gnt - 1'b1)) == '0);
      assert ((wr_gnt & (wr_gnt - 1'b1)) == '0);
      assert (!(init_gnt && wr_gnt != '0));
      assert (open_i || rd_gnt == '0);
      assert (!(wr_gnt[ClientScrub] && wr_cond_i[ClientScrub] && !wr_drop &&
                (!scrub_read_q || scrub_raced_q || wr_addr_i[ClientScrub] != scrub_addr_q)));
      for (int unsigned reader = 0; reader < NumClients; reader++) begin
        for (int unsigned writer = 0; writer < NumClients; writer++) begin
          // a read and a write of one word are never granted together
          assert (!(rd_gnt[reader] && wr_gnt[writer] && rd_addr_i[reader] == wr_addr_i[writer]));
          // a read overtakes a waiting write of its word only once it has aged
          assert (!(rd_gnt[reader] && wr_req_i[writer] && rd_addr_i[reader] == wr_addr_i[writer] &&
                    wait_q[reader] < 7'(AgeCycles)));
          // no write of the word of an aged read goes before it
          assert (!(wr_gnt[writer] && rd_req_i[reader] && rd_addr_i[reader] == wr_addr_i[writer] &&
                    wait_q[reader] >= 7'(AgeCycles)));
        end
        assert (wait_q[reader] < 7'(AgeCycles + NumClients));
        assert (wait_q[reader] < 7'(RefReadWaitMax));
        assert (wait_q[reader][5:0] == u_arbiter.wait_q[reader] && !wait_q[reader][6]);
      end
    end
  end

  // reachability of a long wait and of a read held by a write to its word
  always_comb begin
    if (rst_ni) begin
      cover (wait_q[ClientTte] == 7'(AgeCycles + 3) && rd_gnt[ClientTte]);
      cover (rd_req_i[ClientReadout] && wr_req_i[ClientApb] &&
          rd_addr_i[ClientReadout] == wr_addr_i[ClientApb] && wait_q[ClientReadout] == 7'd4);
      cover (wr_drop);
      cover (wr_gnt[ClientScrub] && wr_cond_i[ClientScrub] && !wr_drop);
      cover (rd_gnt[ClientScrub] && wait_q[ClientScrub] >= 7'(AgeCycles) && other_write_waiting);
      cover (rd_gnt[ClientReadout] && wr_req_i[ClientApb] && wr_req_i[ClientTte] &&
          rd_addr_i[ClientReadout] == wr_addr_i[ClientApb] &&
          rd_addr_i[ClientReadout] == wr_addr_i[ClientTte]);
    end
  end

endmodule
