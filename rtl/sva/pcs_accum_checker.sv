module pcs_accum_checker
  import pcs_pkg::*;
#(
    parameter int unsigned Channel = 0
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                event_valid,
    input logic                                                accept,
    input logic       [   BinIndexWidth-1:0]                   event_bin,
    input evt_time_t                                           in_time,
    input bin_map_t                                            slot_bin_map,
    input hist_len_e                                           slot_length,
    input logic                                                inc_valid,
    input logic                                                inc_forward,
    input logic                                                poison_hit,
    input logic                                                slot_boundary,
    input logic                                                slot_drained,
    input bank_id_t                                            slot_bank,
    input logic                                                rd_en,
    input bank_id_t                                            rd_bank,
    input bank_addr_t                                          rd_addr,
    input logic                                                rd_valid,
    input logic                                                wr_en,
    input bank_id_t                                            wr_bank,
    input bank_addr_t                                          wr_addr,
    input word_t                                               wr_data,
    input logic                                                err_valid,
    input err_class_e                                          err_class,
    input logic       [    CounterWidth-1:0]                   accepted,
    input logic       [NumRejectReasons-1:0][CounterWidth-1:0] rejected,
    input logic       [    CounterWidth-1:0]                   poison_hits
);

  localparam int unsigned MapStages = 2;
  localparam int unsigned InputToRead = MapStages + 1;
  localparam int unsigned ReadToWrite = 7;
  localparam int unsigned InputToWrite = InputToRead + ReadToWrite;
  localparam int unsigned DrainDelay = InputToWrite + BankWriteLatency - 1;
  localparam int unsigned DrainLimit = 16;
  localparam int unsigned ReadToIncrement = BankReadLatency + 2;

  // a read meeting a write to its word in the same cycle must be replaced
  logic collision;

  assign collision = rd_en && wr_en && (rd_bank == wr_bank) && (rd_addr == wr_addr);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      collision |-> ##ReadToIncrement (inc_valid && inc_forward))
  else $error("channel %0d: a read that met a write was not replaced", Channel);

  // forwarding exactly when an older write to the word was not yet visible to the read
  logic       [ReadToWrite-1:0] rd_history_en;
  bank_id_t                     rd_history_bank  [ReadToWrite];
  bank_addr_t                   rd_history_addr  [ReadToWrite];
  logic       [ReadToWrite-1:0] wr_history_en;
  bank_id_t                     wr_history_bank  [ReadToWrite];
  bank_addr_t                   wr_history_addr  [ReadToWrite];
  logic                         forward_expected;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_history_en <= '0;
      wr_history_en <= '0;
    end else begin
      rd_history_en <= {rd_history_en[ReadToWrite-2:0], rd_en};
      wr_history_en <= {wr_history_en[ReadToWrite-2:0], wr_en};
    end
  end

  always_ff @(posedge clk_i) begin
    rd_history_bank[0] <= rd_bank;
    rd_history_addr[0] <= rd_addr;
    wr_history_bank[0] <= wr_bank;
    wr_history_addr[0] <= wr_addr;
    for (int unsigned age = 1; age < ReadToWrite; age++) begin
      rd_history_bank[age] <= rd_history_bank[age-1];
      rd_history_addr[age] <= rd_history_addr[age-1];
      wr_history_bank[age] <= wr_history_bank[age-1];
      wr_history_addr[age] <= wr_history_addr[age-1];
    end
  end

  // the read issued six cycles ago against every write since, this cycle included
  always_comb begin
    forward_expected = wr_en && (wr_bank == rd_history_bank[ReadToWrite-2]) &&
        (wr_addr == rd_history_addr[ReadToWrite-2]);
    for (int unsigned age = 0; age < ReadToWrite - 1; age++) begin
      forward_expected = forward_expected | (wr_history_en[age] &&
          (wr_history_bank[age] == rd_history_bank[ReadToWrite-2]) &&
          (wr_history_addr[age] == rd_history_addr[ReadToWrite-2]));
    end
  end

  logic forward_seen;

  always_ff @(posedge clk_i) begin
    forward_seen <= inc_forward;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_history_en[ReadToWrite-2] |-> forward_seen == forward_expected)
  else
    $error(
        "channel %0d: forwarding %0d, expected %0d",
        Channel,
        $sampled(
            forward_seen
        ),
        $sampled(
            forward_expected
        )
    );

  // history reaching back past the last reset
  int unsigned cycles_since_reset;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < 64) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // pipeline timing
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> rd_en && (rd_bank == $past(
      slot_bank, InputToRead
  )))
  else $error("channel %0d: accepted event without its read", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en |-> $past(accept))
  else $error("channel %0d: read without an accepted event", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en |-> ##BankReadLatency rd_valid)
  else $error("channel %0d: read data missing after the read latency", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_en |-> ##ReadToWrite (wr_en && (wr_bank == $past(
      rd_bank, ReadToWrite
  )) && (wr_addr == $past(
      rd_addr, ReadToWrite
  ))))
  else $error("channel %0d: read without its write", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en |-> !$isunknown(wr_data))
  else $error("channel %0d: unknown write data", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en |-> !$isunknown({rd_bank, rd_addr}))
  else $error("channel %0d: unknown read address", Channel);

  // drain, exactly one pulse per boundary
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_boundary |-> ##DrainDelay slot_drained)
  else $error("channel %0d: boundary without drained", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_drained |-> $past(
      slot_boundary, DrainDelay
  ))
  else $error("channel %0d: drained without a boundary", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_drained |-> cycles_since_reset >= DrainDelay)
  else $error("channel %0d: drained for a boundary before reset", Channel);

  // no read or write of the ending slot once drained
  logic                    epoch;
  logic [InputToWrite-1:0] epoch_pipe;
  logic                    drained_seen;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      epoch        <= 1'b0;
      drained_seen <= 1'b0;
      epoch_pipe   <= '0;
    end else begin
      epoch_pipe <= {epoch_pipe[InputToWrite-2:0], epoch ^ slot_boundary};
      if (slot_boundary) begin
        epoch        <= !epoch;
        drained_seen <= 1'b0;
      end else if (slot_drained) begin
        drained_seen <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en && (epoch_pipe[InputToWrite-1] != epoch) |-> !slot_drained && !drained_seen)
  else $error("channel %0d: write to the previous bank after drained", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_en && (epoch_pipe[InputToRead-1] != epoch) |-> !slot_drained && !drained_seen)
  else $error("channel %0d: read of the previous bank after drained", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_boundary |-> ##[0:DrainLimit] slot_drained)
  else $error("channel %0d: drained later than %0d cycles", Channel, DrainLimit);

  // bin bounds, against the map and length that the event had in the input stage
  bin_map_t    map_history   [MapStages];
  hist_len_e   length_history[MapStages];
  evt_time_t   time_history  [MapStages];
  bin_map_t    event_map;
  evt_time_t   event_time;
  evt_time_t   event_window;
  int unsigned event_bins;
  int unsigned event_coarse_bins;
  int unsigned event_fine_bins;
  int unsigned event_offset;

  always_ff @(posedge clk_i) begin
    map_history[0]    <= slot_bin_map;
    length_history[0] <= slot_length;
    time_history[0]   <= in_time;
    for (int unsigned stage = 1; stage < MapStages; stage++) begin
      map_history[stage]    <= map_history[stage-1];
      length_history[stage] <= length_history[stage-1];
      time_history[stage]   <= time_history[stage-1];
    end
  end

  always_comb begin
    event_map = map_history[MapStages-1];
    event_time = time_history[MapStages-1];
    event_window = (event_map.window >> event_map.fine) << event_map.fine;
    case (length_history[MapStages-1])
      Len1024: event_bins = 1024;
      Len2048: event_bins = 2048;
      default: event_bins = 4096;
    endcase
    event_coarse_bins = CoarseBins >> event_map.coarse;
    event_fine_bins = (event_bins > event_coarse_bins) ? event_bins - event_coarse_bins : 0;
    event_offset = int'(event_time) - int'(event_window);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> int'(event_bin) < event_bins)
  else
    $error(
        "channel %0d: accepted bin %0d not below the length %0d",
        Channel,
        $sampled(
            event_bin
        ),
        $sampled(
            event_bins
        )
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && event_map.zoom && (int'(event_bin) >= event_coarse_bins) |->
      (event_time >= event_window) && ((event_offset >> event_map.fine) < event_fine_bins))
  else
    $error(
        "channel %0d: fine bin %0d from time %0d outside the window",
        Channel,
        $sampled(
            event_bin
        ),
        $sampled(
            event_time
        )
    );

  // counters
  logic [CounterWidth-1:0] rejected_total;
  logic [CounterWidth-1:0] event_total;

  always_comb begin
    rejected_total = '0;
    for (int unsigned reason = 0; reason < NumRejectReasons; reason++) begin
      rejected_total = rejected_total + rejected[reason];
    end
  end

  assign event_total = accepted + rejected_total;

  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (accepted - $past(
      accepted
  )) == CounterWidth'($past(
      accept
  )))
  else $error("channel %0d: accepted count moved wrongly", Channel);

  for (genvar reason = 0; reason < NumRejectReasons; reason++) begin : g_reject
    assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (rejected[reason] - $past(
        rejected[reason]
    )) <= 1)
    else $error("channel %0d: rejected count %0d moved by more than one", Channel, reason);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (event_total - $past(
      event_total
  )) == CounterWidth'($past(
      event_valid
  )))
  else $error("channel %0d: an event was not counted exactly once", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 (poison_hits - $past(
      poison_hits
  )) == CounterWidth'($past(
      inc_valid && poison_hit
  )))
  else $error("channel %0d: poisoned-hit count moved wrongly", Channel);

  // reports
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid |-> err_class inside {ErrBankCe, ErrBankUe})
  else $error("channel %0d: report of class %0d", Channel, $sampled(err_class));

  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid |-> $past(
      inc_valid && !inc_forward
  ))
  else $error("channel %0d: report from a replaced read", Channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid && (err_class == ErrBankUe) |-> $past(
      inc_valid && poison_hit
  ))
  else $error("channel %0d: uncorrectable report without a poisoned hit", Channel);

  // reset clears every request and count
  assert property (@(posedge clk_i)
      !rst_ni |=> !rd_en && !wr_en && !err_valid && !slot_drained && (accepted == '0)
          && (rejected == '0) && (poison_hits == '0))
  else $error("channel %0d: state left after reset", Channel);

endmodule

bind pcs_accum pcs_accum_checker #(
    .Channel(Channel)
) u_pcs_accum_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .event_valid  (second_valid),
    .accept       (accept),
    .event_bin    (map_bin),
    .in_time      ({in_bin, in_fine}),
    .slot_bin_map (slot.bin_map),
    .slot_length  (slot.length),
    .inc_valid    (inc_valid),
    .inc_forward  (inc_forward),
    .poison_hit   (poison_hit),
    .slot_boundary(slot.boundary),
    .slot_drained (slot.drained),
    .slot_bank    (slot.bank),
    .rd_en        (bank.rd_en),
    .rd_bank      (bank.rd_bank),
    .rd_addr      (bank.rd_addr),
    .rd_valid     (bank.rd_valid),
    .wr_en        (bank.wr_en),
    .wr_bank      (bank.wr_bank),
    .wr_addr      (bank.wr_addr),
    .wr_data      (bank.wr_data),
    .err_valid    (err.valid),
    .err_class    (err.err_class),
    .accepted     (stat.accepted),
    .rejected     (stat.rejected),
    .poison_hits  (stat.poison_hits)
);
