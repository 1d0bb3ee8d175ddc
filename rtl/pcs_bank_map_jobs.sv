module pcs_bank_map_jobs
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks    = 2 * NumChannels + pcs_pkg::NumSpares
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic        [ NumChannels-1:0]                   seal_i,
    input  bank_id_t    [ NumChannels-1:0]                   seal_bank_i,
    input  hist_len_e   [ NumChannels-1:0]                   seal_length_i,
    input  bin_map_t    [ NumChannels-1:0]                   seal_map_i,
    input  logic        [ NumChannels-1:0][SlotSeqWidth-1:0] seal_seq_i,
    input  logic        [    NumBanks-1:0]                   draining_i,
    output logic                                             job_valid_o,
    input  logic                                             job_ready_i,
    output channel_id_t                                      job_channel_o,
    output bank_id_t                                         job_bank_o,
    output hist_len_e                                        job_length_o,
    output bin_map_t                                         job_map_o,
    output logic        [SlotSeqWidth-1:0]                   job_seq_o,
    output logic                                             order_overflow_o,
    output logic        [ NumChannels-1:0]                   channel_overflow_o
);

  // a channel holds at most two unread slots, so the queues never fill
  localparam int unsigned OrderDepth = 2 * NumChannels;
  localparam int unsigned ChannelDepth = 2;
  localparam int unsigned OrderCountWidth = $clog2(OrderDepth + 1);
  localparam int unsigned ChannelCountWidth = $clog2(ChannelDepth + 1);

  typedef struct packed {
    bank_id_t                bank;
    hist_len_e               length;
    bin_map_t                map;
    logic [SlotSeqWidth-1:0] seq;
  } job_entry_t;

  localparam int unsigned EntryWidth = $bits(job_entry_t);

  logic [NumChannels-1:0] order_head;
  logic order_empty;
  logic order_full;
  logic order_pop;
  logic [OrderCountWidth-1:0] order_count;

  logic [NumChannels-1:0] group_q;
  logic [NumChannels-1:0] group_rest;
  logic [NumChannels-1:0] pick;
  logic [NumChannels-1:0] take;
  logic pick_ready;
  logic pick_draining;
  logic load;
  channel_id_t pick_channel;
  job_entry_t pick_entry;

  job_entry_t [NumChannels-1:0] channel_head;
  logic [NumChannels-1:0] channel_full;
  logic [NumChannels-1:0] channel_empty;
  logic [NumChannels-1:0][ChannelCountWidth-1:0] channel_count;

  logic job_valid_q;
  channel_id_t job_channel_q;
  job_entry_t job_entry_q;

  // boundary order, one channel mask per boundary cycle
  pcs_fifo #(
      .Width(NumChannels),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (|seal_i),
      .data_i (seal_i),
      .full_o (order_full),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  // sealed slots of each channel
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    job_entry_t entry;

    assign entry.bank   = seal_bank_i[channel];
    assign entry.length = seal_length_i[channel];
    assign entry.map    = seal_map_i[channel];
    assign entry.seq    = seal_seq_i[channel];

    pcs_fifo #(
        .Width(EntryWidth),
        .Depth(ChannelDepth)
    ) u_slots (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (seal_i[channel]),
        .data_i (entry),
        .full_o (channel_full[channel]),
        .pop_i  (take[channel]),
        .data_o (channel_head[channel]),
        .empty_o(channel_empty[channel]),
        .count_o(channel_count[channel])
    );
  end

  // lowest channel of the oldest boundary cycle
  always_comb begin
    pick = '0;
    pick_channel = '0;
    for (int unsigned channel = NumChannels; channel > 0; channel--) begin
      if (group_q[channel-1]) begin
        pick = '0;
        pick[channel-1] = 1'b1;
        pick_channel = channel_id_t'(channel - 1);
      end
    end
  end

  always_comb begin
    pick_entry = '0;
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      pick_entry |= job_entry_t'({EntryWidth{pick[channel]}} & EntryWidth'(channel_head[channel]));
    end
  end

  // the readout takes a bank only after its last accumulate write
  // every channel head is looked up in parallel to keep the lookup off the pick path
  logic [NumChannels-1:0] head_draining;

  always_comb begin
    head_draining = '0;
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (channel_head[channel].bank == bank_id_t'(bank)) begin
          head_draining[channel] = draining_i[bank];
        end
      end
    end
  end

  assign pick_draining = |(pick & head_draining);

  assign pick_ready = (|group_q) && !pick_draining;
  assign load = pick_ready && (!job_valid_q || job_ready_i);
  assign take = load ? pick : '0;
  assign group_rest = group_q & ~take;
  // the next group is loaded in the cycle after the last take, which keeps the pick and the
  // drain lookup off the order fifo's pointers and storage
  assign order_pop = (group_q == '0) && !order_empty;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else if (order_pop) begin
      group_q <= order_head;
    end else begin
      group_q <= group_rest;
    end
  end

  // job register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_valid_q   <= 1'b0;
      job_channel_q <= '0;
      job_entry_q   <= '0;
    end else if (load) begin
      job_valid_q   <= 1'b1;
      job_channel_q <= pick_channel;
      job_entry_q   <= pick_entry;
    end else if (job_ready_i) begin
      job_valid_q <= 1'b0;
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_channel_o = job_channel_q;
  assign job_bank_o = job_entry_q.bank;
  assign job_length_o = job_entry_q.length;
  assign job_map_o = job_entry_q.map;
  assign job_seq_o = job_entry_q.seq;

  assign order_overflow_o = order_full && (|seal_i) && !order_pop;
  assign channel_overflow_o = channel_full & seal_i & ~take;

  // the counts only feed the overflow checks through full
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_counts;
  assign unused_counts = ^{order_count, channel_count, channel_empty};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
