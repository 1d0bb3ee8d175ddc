module pcs_readout_checker
  import pcs_pkg::*;
#(
    parameter  int unsigned NumBanks       = 34,
    localparam int unsigned BeatUserWidth  = SlotSeqWidth + 1 + BinMapWidth,
    localparam int unsigned ReadCountWidth = 2
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             job_valid,
    input logic                             job_ready,
    input channel_id_t                      job_channel,
    input bank_id_t                         job_bank,
    input hist_len_e                        job_length,
    input logic        [  SlotSeqWidth-1:0] job_seq,
    input bin_map_t                         job_map,
    input logic                             done,
    input bank_id_t                         done_bank,
    input logic                             bank_rd_en,
    input bank_id_t                         bank_rd_bank,
    input bank_addr_t                       bank_rd_addr,
    input logic                             bank_wr_en,
    input bank_id_t                         bank_wr_bank,
    input bank_addr_t                       bank_wr_addr,
    input word_t                            bank_wr_data,
    input logic                             ref_rd_req,
    input ref_addr_t                        ref_rd_addr,
    input logic                             ref_rd_gnt,
    input logic                             ref_wr_req,
    input logic                             m_axis_tvalid,
    input logic                             m_axis_tready,
    input logic        [             127:0] m_axis_tdata,
    input logic                             m_axis_tlast,
    input logic        [               3:0] m_axis_tid,
    input logic        [ BeatUserWidth-1:0] m_axis_tuser,
    input logic        [      NumBanks-1:0] bank_suspect,
    input logic                             beat_pop,
    input logic                             beat_last,
    input logic                             ref_rsp_valid,
    input logic                             ref_push,
    input logic                             plan_empty,
    input logic        [ReadCountWidth-1:0] plan_head_reads
);

  localparam int unsigned BeatIndexLsb = 100;
  localparam int unsigned BeatReservedLsb = 110;
  localparam int unsigned BeatMapLsb = SlotSeqWidth + 1;
  localparam int unsigned TimeRange = 2 ** TimeWidth;

  typedef struct {
    channel_id_t             channel;
    bank_id_t                bank;
    int unsigned             words;
    logic [SlotSeqWidth-1:0] seq;
    bin_map_t                map;
  } job_t;

  // reference words that the definition reads for word w of a job, in order
  function automatic void word_reads(job_t spec, int unsigned word, ref ref_addr_t reads[$]);
    int unsigned coarse_words;
    int unsigned window;
    reads.delete();
    coarse_words = CoarseBins / Lanes >> spec.map.coarse;
    if (!spec.map.zoom || spec.words <= coarse_words || word < coarse_words) begin
      reads.push_back({spec.channel, bank_addr_t'(word)});
      return;
    end
    window = int'(spec.map.window) / (2 ** spec.map.fine) * (2 ** spec.map.fine);
    for (int unsigned bin = 0; bin < Lanes; bin++) begin
      int unsigned start;
      ref_addr_t   addr;
      start = window + ((word - coarse_words) * Lanes + bin) * (2 ** spec.map.fine);
      if (start < TimeRange) begin
        addr = {spec.channel, bank_addr_t'(start / (2 ** (spec.map.coarse + 5)))};
        if (reads.size() == 0 || reads[$] != addr) begin
          reads.push_back(addr);
        end
      end
    end
  endfunction

  job_t        packets          [        $];
  job_t        current;
  ref_addr_t   expected_reads   [        $];
  bin_map_t    packet_map_q;
  channel_id_t packet_channel_q;
  int unsigned read_limit_q;
  int unsigned word_responses_q;
  logic        busy;
  int unsigned beat_count;
  int unsigned ref_count;
  int unsigned clear_writes;
  logic        read_done        [BankWords];
  logic        cleared          [BankWords];

  // stream handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
      $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tid
  ) && $stable(
      m_axis_tuser
  ))
  else $error("stream beat changed or withdrawn before tready");

  assert property (@(posedge clk_i) !rst_ni |=> !m_axis_tvalid)
  else $error("tvalid high in the cycle after reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid && !m_axis_tlast |-> !m_axis_tuser[SlotSeqWidth])
  else $error("invalid-point flag on a beat that is not the last");

  // bin map of the packet, window aligned to the fine width
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      packet_map_q <= BinMapReset;
      packet_channel_q <= '0;
      read_limit_q <= 0;
    end else if (job_valid && job_ready) begin
      packet_map_q <= job_map;
      packet_map_q.window <= map_window(job_map);
      packet_channel_q <= job_channel;
      // a fine region reads the coarse layout only, every other word its own reference word
      if (job_map.zoom && hist_words(job_length) > (CoarseBins / Lanes >> job_map.coarse)) begin
        read_limit_q <= CoarseBins / Lanes >> job_map.coarse;
      end else begin
        read_limit_q <= hist_words(job_length);
      end
    end
  end

  a_tuser_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid |-> m_axis_tuser[BeatMapLsb+:BinMapWidth] == packet_map_q)
  else
    $error(
        "beat carries bin map %h, job map %h", m_axis_tuser[BeatMapLsb+:BinMapWidth], packet_map_q
    );

  // reference reads inside the channel's reference for the packet's map
  a_ref_read_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_rd_req |-> ref_rd_addr[RefAddrWidth-1:BankAddrWidth] == packet_channel_q &&
      32'(ref_rd_addr[BankAddrWidth-1:0]) < read_limit_q)
  else $error("reference read of word %0d outside the channel's map", ref_rd_addr);

  // every response belongs to a word that reads, and a word takes at most two
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_responses_q <= 0;
    end else if (ref_push) begin
      word_responses_q <= 0;
    end else if (ref_rsp_valid) begin
      word_responses_q <= word_responses_q + 1;
    end
  end

  a_response_planned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_rsp_valid |-> !plan_empty && plan_head_reads != '0 && word_responses_q < 2)
  else $error("reference response without a word that reads it");

  a_word_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_push |-> !plan_empty &&
      32'(plan_head_reads) == word_responses_q + 32'(ref_rsp_valid) && plan_head_reads <= 2)
  else
    $error(
        "reference entry after %0d responses for a word of %0d reads",
        word_responses_q + 32'(ref_rsp_valid),
        plan_head_reads
    );

  // power loss: a packet whose bank was suspect in any cycle from the job's first cycle until
  // its last beat is built carries the invalid-point flag
  logic     window_q;
  logic     suspect_seen_q;
  bank_id_t window_bank_q;
  localparam int unsigned SuspectIndexWidth = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  logic suspect_in_window;

  assign suspect_in_window = window_q && (32'(window_bank_q) < NumBanks) &&
      bank_suspect[window_bank_q[SuspectIndexWidth-1:0]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      suspect_seen_q <= 1'b0;
      window_bank_q <= '0;
    end else if (job_valid && job_ready) begin
      window_q <= 1'b1;
      suspect_seen_q <= 1'b0;
      window_bank_q <= job_bank;
    end else begin
      if (suspect_in_window) begin
        suspect_seen_q <= 1'b1;
      end
      if (beat_pop && beat_last) begin
        window_q <= 1'b0;
      end
    end
  end

  a_suspect_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_pop && beat_last && (suspect_seen_q || suspect_in_window) |=> m_axis_tvalid &&
      m_axis_tlast && m_axis_tuser[SlotSeqWidth])
  else $error("packet of suspect bank %0d without the invalid-point flag", window_bank_q);

  a_suspect_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_pop |-> window_q)
  else $error("beat built outside a packet");

  // reference port
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_rd_req && !ref_rd_gnt |=> ref_rd_req && $stable(
      ref_rd_addr
  ))
  else $error("reference read withdrawn or changed before its grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !ref_wr_req)
  else $error("readout requested a reference write");

  // bank port
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(bank_rd_en && bank_wr_en && bank_rd_bank == bank_wr_bank &&
        bank_rd_addr == bank_wr_addr))
  else $error("read and write of bank %0d word %0d in one cycle", bank_rd_bank, bank_rd_addr);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_wr_en |-> bank_wr_data == '0)
  else $error("clearing write of a nonzero word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !done)
  else $error("done longer than one cycle");

  // packets, bank accesses and clear, against the accepted jobs
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      packets.delete();
      busy <= 1'b0;
      beat_count <= 0;
      ref_count <= 0;
      clear_writes <= 0;
    end else begin
      if (done) begin
        assert (busy && done_bank == current.bank && clear_writes == BankWords)
        else $error("done for bank %0d after %0d clearing writes", done_bank, clear_writes);
        assert (expected_reads.size() == 0)
        else $error("done with %0d reference reads missing", expected_reads.size());
        busy <= 1'b0;
      end

      if (job_valid && job_ready) begin
        job_t accepted;
        accepted.channel = job_channel;
        accepted.bank = job_bank;
        accepted.words = hist_words(job_length);
        accepted.seq = job_seq;
        accepted.map = job_map;
        accepted.map.window = map_window(job_map);
        assert (!busy || done)
        else $error("job accepted while bank %0d is still in progress", current.bank);
        packets.push_back(accepted);
        current <= accepted;
        busy <= 1'b1;
        ref_count <= 0;
        clear_writes <= 0;
        expected_reads.delete();
        for (int unsigned word = 0; word < accepted.words; word++) begin
          ref_addr_t reads[$];
          word_reads(accepted, word, reads);
          foreach (reads[index]) expected_reads.push_back(reads[index]);
        end
        for (int unsigned word = 0; word < BankWords; word++) begin
          read_done[word] <= 1'b0;
          cleared[word]   <= 1'b0;
        end
      end

      if (bank_rd_en) begin
        assert (busy && bank_rd_bank == current.bank && int'(bank_rd_addr) < current.words)
        else $error("read of bank %0d word %0d outside the job", bank_rd_bank, bank_rd_addr);
        assert (!read_done[bank_rd_addr] && !cleared[bank_rd_addr])
        else $error("second read or read after clear of word %0d", bank_rd_addr);
        read_done[bank_rd_addr] <= 1'b1;
      end

      if (bank_wr_en) begin
        assert (busy && bank_wr_bank == current.bank)
        else $error("clearing write to bank %0d outside the job", bank_wr_bank);
        assert (!cleared[bank_wr_addr])
        else $error("word %0d cleared twice", bank_wr_addr);
        assert (read_done[bank_wr_addr] || int'(bank_wr_addr) >= current.words)
        else $error("word %0d cleared before it was read", bank_wr_addr);
        cleared[bank_wr_addr] <= 1'b1;
        clear_writes <= clear_writes + 1;
      end

      if (ref_rd_req && ref_rd_gnt) begin
        if (expected_reads.size() == 0) begin
          $error("reference read of word %0d beyond the packet", ref_rd_addr);
        end else begin
          assert (busy && ref_rd_addr == expected_reads[0])
          else
            $error(
                "reference read %0d of word %0d, expected word %0d",
                ref_count,
                ref_rd_addr,
                expected_reads[0]
            );
          void'(expected_reads.pop_front());
        end
        ref_count <= ref_count + 1;
      end

      if (m_axis_tvalid && m_axis_tready) begin
        if (packets.size() == 0) begin
          $error("beat without a job");
        end else begin
          assert (m_axis_tid == packets[0].channel &&
                  m_axis_tuser[SlotSeqWidth-1:0] == packets[0].seq &&
                  m_axis_tuser[BeatMapLsb+:BinMapWidth] == packets[0].map)
          else
            $error(
                "beat of channel %0d seq %0d, job channel %0d seq %0d",
                m_axis_tid,
                m_axis_tuser[SlotSeqWidth-1:0],
                packets[0].channel,
                packets[0].seq
            );
          assert (int'(m_axis_tdata[BeatIndexLsb+:BankAddrWidth]) == beat_count &&
                  m_axis_tdata[127:BeatReservedLsb] == '0)
          else
            $error(
                "beat %0d carries word index %0d",
                beat_count,
                m_axis_tdata[BeatIndexLsb+:BankAddrWidth]
            );
          assert (m_axis_tlast == (beat_count + 1 == packets[0].words))
          else $error("tlast %0d on beat %0d of %0d", m_axis_tlast, beat_count, packets[0].words);
          if (m_axis_tlast) begin
            void'(packets.pop_front());
            beat_count <= 0;
          end else begin
            beat_count <= beat_count + 1;
          end
        end
      end
    end
  end

endmodule

bind pcs_readout pcs_readout_checker #(
    .NumBanks(NumBanks)
) u_pcs_readout_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_valid      (job.job_valid),
    .job_ready      (job.job_ready),
    .job_channel    (job.job_channel),
    .job_bank       (job.job_bank),
    .job_length     (job.job_length),
    .job_seq        (job.job_seq),
    .job_map        (job.job_map),
    .done           (job.done),
    .done_bank      (job.done_bank),
    .bank_rd_en     (bank.rd_en),
    .bank_rd_bank   (bank.rd_bank),
    .bank_rd_addr   (bank.rd_addr),
    .bank_wr_en     (bank.wr_en),
    .bank_wr_bank   (bank.wr_bank),
    .bank_wr_addr   (bank.wr_addr),
    .bank_wr_data   (bank.wr_data),
    .ref_rd_req     (ref_port.rd_req),
    .ref_rd_addr    (ref_port.rd_addr),
    .ref_rd_gnt     (ref_port.rd_gnt),
    .ref_wr_req     (ref_port.wr_req),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tid     (m_axis_tid),
    .m_axis_tuser   (m_axis_tuser),
    .bank_suspect   (bank_suspect_i),
    .beat_pop       (beat_pop),
    .beat_last      (beat_last),
    .ref_rsp_valid  (ref_port.rsp_valid),
    .ref_push       (ref_push),
    .plan_empty     (plan_empty),
    .plan_head_reads(plan_head.reads)
);
