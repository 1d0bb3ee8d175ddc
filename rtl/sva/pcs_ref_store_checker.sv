module pcs_ref_store_checker
  import pcs_pkg::*;
#(
    parameter int unsigned NumClients = 4,
    parameter int unsigned MemAddrWidth = 14,
    parameter int unsigned ClientWidthMax = 2
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_done,
    input logic      [    NumClients-1:0] rd_req,
    input ref_addr_t [    NumClients-1:0] rd_addr,
    input logic      [    NumClients-1:0] rd_gnt,
    input logic      [    NumClients-1:0] wr_req,
    input ref_addr_t [    NumClients-1:0] wr_addr,
    input word_t     [    NumClients-1:0] wr_word,
    input logic      [    NumClients-1:0] wr_cond,
    input logic      [    NumClients-1:0] wr_gnt,
    input logic                           wr_drop,
    input logic                           init_gnt,
    input logic                           readout_wr_req,
    input logic      [    NumClients-1:0] rsp_valid,
    input logic                           ram_rd_en,
    input logic      [  MemAddrWidth-1:0] ram_rd_addr,
    input logic                           ram_wr_en,
    input logic      [  MemAddrWidth-1:0] ram_wr_addr,
    input logic                           seg_lock,
    input logic      [SegmentIdWidth-1:0] seg_segment,
    input logic                           restore_req,
    input logic                           access_valid,
    input logic      [ClientWidthMax-1:0] access_client,
    input ref_addr_t                      access_addr,
    input logic                           from_buffer
);

  localparam int unsigned ClientScrub = 2;
  localparam int unsigned ClientTte = 3;
  localparam int unsigned AgeCycles = RefReadWaitMax / 2;
  logic [SegmentWords-1:0] tte_dirty;

  function automatic logic locked_word(logic [SegmentIdWidth-1:0] addr_segment, logic lock,
                                       logic [SegmentIdWidth-1:0] segment);
    return lock && addr_segment == segment;
  endfunction

  // words the test engine has written and the write-back has not yet restored
  always @(posedge clk_i) begin
    if (!rst_ni || !seg_lock) begin
      tte_dirty <= '0;
    end else if (wr_gnt[ClientTte]) begin
      tte_dirty[wr_addr[ClientTte][SegmentAddrWidth-1:0]] <= !restore_req;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_gnt[ClientTte] && !restore_req && seg_lock |-> locked_word(
      wr_addr[ClientTte][RefAddrWidth-1:SegmentAddrWidth], seg_lock, seg_segment
  ))
  else $error("test engine write outside its locked segment");

  // no other reader ever takes a word in its test state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_valid && access_client != ClientWidthMax'(ClientTte) &&
      locked_word(
      access_addr[RefAddrWidth-1:SegmentAddrWidth], seg_lock, seg_segment
  ) && tte_dirty[access_addr[SegmentAddrWidth-1:0]] |-> from_buffer)
  else $error("word %0d read from memory while in its test state", access_addr);

  // every word the test engine wrote is written back before the unlock
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(seg_lock) |-> tte_dirty == '0)
  else $error("segment unlocked with test states in words %h", tte_dirty);

  // a scrub write-back never lands in a locked segment
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_gnt[ClientScrub] && !wr_drop |-> !locked_word(
      wr_addr[ClientScrub][RefAddrWidth-1:SegmentAddrWidth], seg_lock, seg_segment
  ))
  else $error("scrub write-back into locked word %0d", wr_addr[ClientScrub]);


  int unsigned wait_count[NumClients];

  // one read and one write per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_gnt))
  else $error("several reads granted: %b", rd_gnt);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({wr_gnt, init_gnt}))
  else $error("several writes granted: %b %b", wr_gnt, init_gnt);

  // nothing read before the clear has finished
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> rd_gnt == '0)
  else $error("read granted during initialization");

  // one word: a read and a write are never granted together, a read overtakes a waiting write
  // only once it has aged, and then no write of its word goes before it
  for (genvar reader = 0; reader < NumClients; reader++) begin : g_reader
    for (genvar writer = 1; writer < NumClients; writer++) begin : g_writer
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(rd_gnt[reader] && wr_gnt[writer] && rd_addr[reader] == wr_addr[writer]))
      else
        $error(
            "read of client %0d and write of client %0d granted together on word %0d",
            reader,
            writer,
            rd_addr[reader]
        );

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_gnt[reader] && wr_req[writer] && rd_addr[reader] == wr_addr[writer]
          |-> wait_count[reader] >= AgeCycles)
      else
        $error(
            "read of client %0d granted after %0d cycles while client %0d writes word %0d",
            reader,
            wait_count[reader],
            writer,
            rd_addr[reader]
        );

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          wr_gnt[writer] && rd_req[reader] && rd_addr[reader] == wr_addr[writer]
          |-> wait_count[reader] < AgeCycles)
      else
        $error(
            "write of client %0d granted on word %0d past the aged read of client %0d",
            writer,
            wr_addr[writer],
            reader
        );
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ram_rd_en && ram_wr_en && ram_rd_addr == ram_wr_addr))
  else $error("memory read and write of word %0d in one cycle", ram_rd_addr);

  for (genvar client = 0; client < NumClients; client++) begin : g_client
    // client request rules
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req[client] && !rd_gnt[client] |=> rd_req[client] && $stable(
        rd_addr[client]
    ))
    else $error("client %0d withdrew or changed a read before its grant", client);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_req[client] && !wr_gnt[client] && !(client == ClientTte && restore_req)
        |=> wr_req[client] && $stable(
        wr_addr[client]
    ) && $stable(
        wr_word[client]
    ) && $stable(
        wr_cond[client]
    ))
    else $error("client %0d withdrew or changed a write before its grant", client);

    // responses exactly at the read latency, so in grant order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_gnt[client] |-> ##RefReadLatency rsp_valid[client])
    else $error("client %0d response missing %0d cycles after its grant", client, RefReadLatency);

    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid[client] |-> $past(
        rd_gnt[client], RefReadLatency
    ))
    else $error("client %0d response without a grant", client);

    // read wait bound, counted once the store is open
    always @(posedge clk_i) begin
      if (!rst_ni || !rd_req[client] || rd_gnt[client] || !init_done) begin
        wait_count[client] <= 0;
      end else begin
        wait_count[client] <= wait_count[client] + 1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_count[client] < RefReadWaitMax)
    else $error("client %0d read waiting %0d cycles", client, wait_count[client]);

    // aged reads go in client order, so a read is granted within one cycle per client of aging
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_count[client] < AgeCycles + NumClients)
    else
      $error("client %0d read waiting %0d cycles, past the aged order", client, wait_count[client]);
  end

  // conditional writes: a write-back goes to memory only if no other write to its word was
  // waiting at the scrub read or granted after it
  logic scrub_read;
  ref_addr_t scrub_addr;
  logic scrub_raced;
  logic other_waiting;
  logic other_granted;

  always_comb begin
    other_waiting = 1'b0;
    other_granted = 1'b0;
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (client != ClientScrub) begin
        other_waiting = other_waiting || (wr_req[client] && wr_addr[client] == rd_addr[ClientScrub]);
        other_granted = other_granted || (wr_gnt[client] && wr_addr[client] == scrub_addr);
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_read  <= 1'b0;
      scrub_addr  <= '0;
      scrub_raced <= 1'b0;
    end else if (rd_gnt[ClientScrub]) begin
      scrub_read  <= 1'b1;
      scrub_addr  <= rd_addr[ClientScrub];
      scrub_raced <= other_waiting;
    end else if (other_granted) begin
      scrub_raced <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_gnt[ClientScrub] && wr_cond[ClientScrub] && !wr_drop
      |-> scrub_read && !scrub_raced && wr_addr[ClientScrub] == scrub_addr)
  else
    $error("scrub write-back of word %0d not dropped after a racing write", wr_addr[ClientScrub]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_drop |-> wr_gnt[ClientScrub] && wr_cond[ClientScrub])
  else $error("write dropped that was not a conditional scrub write");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_req & wr_cond & ~(NumClients'(1) << ClientScrub)) == '0)
  else $error("conditional write from a client other than the scrubber");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !readout_wr_req)
  else $error("write request on the readout port");

endmodule

bind pcs_ref_store pcs_ref_store_checker #(
    .NumClients(NumClients),
    .MemAddrWidth(MemAddrWidth),
    .ClientWidthMax(ClientWidth)
) u_pcs_ref_store_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done     (init_done_q),
    .rd_req        (rd_req),
    .rd_addr       (rd_addr),
    .rd_gnt        (rd_gnt),
    .wr_req        (wr_req),
    .wr_addr       (wr_addr),
    .wr_word       (wr_word),
    .wr_cond       (wr_cond),
    .wr_gnt        (wr_gnt),
    .wr_drop       (wr_drop),
    .init_gnt      (init_gnt),
    .readout_wr_req(readout_port.wr_req),
    .rsp_valid     (rsp_valid_q),
    .ram_rd_en     (access_valid_q),
    .ram_rd_addr   (macro_rd_addr_q),
    .ram_wr_en     (store_valid_q),
    .ram_wr_addr   (store_addr_q[MemAddrWidth-1:0]),
    .seg_lock      (seg.lock),
    .seg_segment   (seg.segment),
    .restore_req   (restore_req),
    .access_valid  (access_valid_q),
    .access_client (access_client_q),
    .access_addr   (access_addr_q),
    .from_buffer   (from_buffer)
);
