module pcs_readout
  import pcs_pkg::*;
#(
    parameter int unsigned NumBanks = 34,
    localparam int unsigned BeatWidth = 128,
    localparam int unsigned BeatUserWidth = SlotSeqWidth + 1 + BinMapWidth
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
           pcs_job_if.readout                      job,
           pcs_bank_if.engine                      bank,
           pcs_ref_if.client                       ref_port,
           pcs_err_if.source                       err,
    // banks whose power was lost in service
    input  logic              [      NumBanks-1:0] bank_suspect_i,
    output logic                                   m_axis_tvalid,
    input  logic                                   m_axis_tready,
    output logic              [     BeatWidth-1:0] m_axis_tdata,
    output logic                                   m_axis_tlast,
    output logic              [ChannelIdWidth-1:0] m_axis_tid,
    output logic              [ BeatUserWidth-1:0] m_axis_tuser
);

  // beat fields
  localparam int unsigned BeatHistLsb = 0;
  localparam int unsigned BeatRefLsb = 48;
  localparam int unsigned BeatHistStateLsb = 96;
  localparam int unsigned BeatRefStateLsb = 98;
  localparam int unsigned BeatIndexLsb = 100;

  // beat buffer depth covers the eight-cycle credit loop of both read paths; a word of two
  // reference reads keeps its credit one cycle longer, as it keeps the port one cycle longer
  localparam int unsigned BufferDepth = 8;
  localparam int unsigned CreditWidth = $clog2(BufferDepth + 1);
  localparam int unsigned WordCountWidth = BankAddrWidth + 1;
  localparam logic [WordCountWidth-1:0] ClearCount = WordCountWidth'(BankWords);
  localparam logic [CreditWidth-1:0] CreditLimit = CreditWidth'(BufferDepth);
  localparam int unsigned BankSlots = 2 ** BankIdWidth;

  typedef struct packed {
    word_state_e state;
    data_t       data;
  } decoded_t;

  localparam int unsigned DecodedWidth = $bits(decoded_t);
  localparam int unsigned ReadCountWidth = 2;

  // reference reads of one word and the source of each reference bin, the held first of two
  // responses or the response of the cycle
  typedef struct packed {
    logic [ReadCountWidth-1:0]       reads;
    logic [Lanes-1:0]                held;
    logic [Lanes-1:0][LaneWidth-1:0] lane;
    logic [Lanes-1:0]                valid;
  } ref_plan_t;

  localparam int unsigned RefPlanWidth = $bits(ref_plan_t);

  // job context
  logic                             active_q;
  channel_id_t                      channel_q;
  bank_id_t                         bank_q;
  logic        [WordCountWidth-1:0] words_q;
  bank_addr_t                       last_word_q;
  logic        [  SlotSeqWidth-1:0] seq_q;
  bin_map_t                         map_q;
  logic                             job_take;

  // bank reads
  logic        [WordCountWidth-1:0] read_count_q;
  logic        [   CreditWidth-1:0] hist_credit_q;
  logic                             read_issue;
  logic                             bank_rd_en_q;
  bank_addr_t                       bank_rd_addr_q;

  // decode
  logic        [WordCountWidth-1:0] returned_q;
  logic                             decode_valid_q;
  word_t                            decode_word_q;
  check_t                           decode_syndrome_q;
  bank_addr_t                       decode_addr_q;
  check_t                           read_syndrome;
  decoded_t                         hist_decoded;

  // reference plan
  logic        [WordCountWidth-1:0] plan_word;
  ref_plan_t                        plan;
  bank_addr_t                       plan_first_word;
  bank_addr_t                       plan_second_word;
  logic                             plan_pending;
  logic                             plan_advance;

  // reference reads
  logic        [   CreditWidth-1:0] ref_credit_q;
  logic                             ref_port_free;
  logic                             word_start;
  logic                             second_due_q;
  logic                             ref_load;
  logic                             ref_req_q;
  ref_addr_t                        ref_addr_q;

  // reference word assembly
  ref_plan_t                        plan_head;
  logic                             plan_empty;
  // the credits bound the plan occupancy, so the flag and count stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             plan_full;
  logic        [   CreditWidth-1:0] plan_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             rsp_first;
  logic                             held_q;
  decoded_t                         held_word_q;
  word_state_e                      first_state;
  logic                             ref_push;

  // beat buffers
  decoded_t                         hist_head;
  decoded_t                         ref_head;
  decoded_t                         ref_entry;
  logic                             hist_empty;
  logic                             ref_empty;
  // the credits bound the buffer occupancy, so flags and counts stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             hist_full;
  logic                             ref_full;
  logic        [   CreditWidth-1:0] hist_count;
  logic        [   CreditWidth-1:0] ref_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             beat_pop;
  logic                             beat_bad;
  logic                             beat_last;
  logic        [     BeatWidth-1:0] beat_data;

  // stream
  bank_addr_t                       beat_index_q;
  logic                             invalid_q;
  logic                             tvalid_q;
  logic        [     BeatWidth-1:0] tdata_q;
  logic                             tlast_q;
  channel_id_t                      tid_q;
  logic        [ BeatUserWidth-1:0] tuser_q;
  logic                             sent_q;
  logic                             last_handshake;

  // power loss of the packet's bank
  logic        [     BankSlots-1:0] suspect_slots;
  logic                             suspect_now;
  logic                             suspect_q;
  logic                             built_q;

  // clear
  logic        [WordCountWidth-1:0] clear_count_q;
  logic                             clear_issue;
  logic                             bank_wr_en_q;
  bank_addr_t                       bank_wr_addr_q;
  logic                             finish;
  logic                             done_q;

  // error report
  logic                             err_valid_q;
  err_class_e                       err_class_q;
  bank_addr_t                       err_addr_q;
  check_t                           err_syndrome_q;
  bank_id_t                         err_bank_q;

  // job intake, closed during reset
  assign job.job_ready = rst_ni && !active_q;
  assign job_take = job.job_valid && job.job_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      channel_q <= '0;
      bank_q <= '0;
      words_q <= '0;
      last_word_q <= '0;
      seq_q <= '0;
      map_q <= BinMapReset;
    end else if (job_take) begin
      active_q <= 1'b1;
      channel_q <= job.job_channel;
      bank_q <= job.job_bank;
      words_q <= WordCountWidth'(hist_words(job.job_length));
      last_word_q <= bank_addr_t'(hist_words(job.job_length) - 1);
      seq_q <= job.job_seq;
      map_q <= '{
          window: map_window(job.job_map),
          fine: job.job_map.fine,
          zoom: job.job_map.zoom,
          coarse: job.job_map.coarse
      };
    end else if (finish) begin
      active_q <= 1'b0;
    end
  end

  // bank read issue, one credit per beat buffer entry
  assign read_issue = active_q && (read_count_q != words_q) && (hist_credit_q != CreditLimit);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_count_q   <= '0;
      hist_credit_q  <= '0;
      bank_rd_en_q   <= 1'b0;
      bank_rd_addr_q <= '0;
    end else begin
      if (job_take) begin
        read_count_q <= '0;
      end else if (read_issue) begin
        read_count_q <= read_count_q + 1'b1;
      end
      hist_credit_q <= hist_credit_q + CreditWidth'(read_issue) - CreditWidth'(beat_pop);
      bank_rd_en_q  <= read_issue;
      if (read_issue) begin
        bank_rd_addr_q <= read_count_q[BankAddrWidth-1:0];
      end
    end
  end

  assign bank.rd_en   = bank_rd_en_q;
  assign bank.rd_bank = bank_q;
  assign bank.rd_addr = bank_rd_addr_q;

  // histogram decode, syndrome then correction
  pcs_secded_syndrome u_syndrome (
      .word_i    (bank.rd_data),
      .addr_i    ('0),
      .syndrome_o(read_syndrome)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      returned_q <= '0;
      decode_valid_q <= 1'b0;
    end else begin
      if (job_take) begin
        returned_q <= '0;
      end else if (bank.rd_valid) begin
        returned_q <= returned_q + 1'b1;
      end
      decode_valid_q <= bank.rd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank.rd_valid) begin
      decode_word_q <= bank.rd_data;
      decode_syndrome_q <= read_syndrome;
      decode_addr_q <= returned_q[BankAddrWidth-1:0];
    end
  end

  pcs_secded_correct u_correct (
      .word_i    (decode_word_q),
      .syndrome_i(decode_syndrome_q),
      .data_o    (hist_decoded.data),
      .state_o   (hist_decoded.state)
  );

  // histogram error report, poisoned words stay silent
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_class_q <= ErrBankCe;
      err_addr_q <= '0;
      err_syndrome_q <= '0;
      err_bank_q <= '0;
    end else begin
      err_valid_q <= decode_valid_q &&
          (hist_decoded.state == WsCorrected || hist_decoded.state == WsUncorrectable);
      if (decode_valid_q) begin
        err_class_q <= (hist_decoded.state == WsCorrected) ? ErrBankCe : ErrBankUe;
        err_addr_q <= decode_addr_q;
        err_syndrome_q <= decode_syndrome_q;
        err_bank_q <= bank_q;
      end
    end
  end

  assign err.valid = err_valid_q;
  assign err.err_class = err_class_q;
  assign err.mem = mem_id_t'(err_bank_q);
  assign err.addr = ref_addr_t'(err_addr_q);
  assign err.syndrome = err_syndrome_q;

  // reference plan of the next word to start
  pcs_readout_plan u_plan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (job_take),
      .map_i        (map_q),
      .words_i      (words_q),
      .advance_i    (plan_advance),
      .word_o       (plan_word),
      .read_count_o (plan.reads),
      .first_word_o (plan_first_word),
      .second_word_o(plan_second_word),
      .bin_held_o   (plan.held),
      .bin_lane_o   (plan.lane),
      .bin_valid_o  (plan.valid)
  );

  // reference read requests, held until granted; a word takes one credit for its one or two
  // reads, and a word with none starts without the port
  assign plan_pending = active_q && (plan_word != words_q);
  assign ref_port_free = !ref_req_q || ref_port.rd_gnt;
  assign word_start = plan_pending && !second_due_q && (ref_credit_q != CreditLimit) &&
      ((plan.reads == '0) || ref_port_free);
  assign ref_load = ref_port_free && ((word_start && (plan.reads != '0)) || second_due_q);
  assign plan_advance = (word_start && (plan.reads != ReadCountWidth'(2))) ||
      (second_due_q && ref_port_free);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_credit_q <= '0;
      second_due_q <= 1'b0;
      ref_req_q <= 1'b0;
      ref_addr_q <= '0;
    end else begin
      ref_credit_q <= ref_credit_q + CreditWidth'(word_start) - CreditWidth'(beat_pop);
      if (word_start && (plan.reads == ReadCountWidth'(2))) begin
        second_due_q <= 1'b1;
      end else if (ref_port_free) begin
        second_due_q <= 1'b0;
      end
      if (ref_load) begin
        ref_req_q  <= 1'b1;
        ref_addr_q <= {channel_q, second_due_q ? plan_second_word : plan_first_word};
      end else if (ref_port.rd_gnt) begin
        ref_req_q <= 1'b0;
      end
    end
  end

  assign ref_port.rd_req  = ref_req_q;
  assign ref_port.rd_addr = ref_addr_q;
  assign ref_port.wr_req  = 1'b0;
  assign ref_port.wr_addr = '0;
  assign ref_port.wr_word = '0;
  assign ref_port.wr_cond = 1'b0;

  // plans of the words whose reads are in flight, in read order
  pcs_fifo #(
      .Width(RefPlanWidth),
      .Depth(BufferDepth)
  ) u_plan_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (word_start),
      .data_i (plan),
      .full_o (plan_full),
      .pop_i  (ref_push),
      .data_o (plan_head),
      .empty_o(plan_empty),
      .count_o(plan_count)
  );

  // one reference entry per word from its responses; the first of two is held
  assign rsp_first = ref_port.rsp_valid && (plan_head.reads == ReadCountWidth'(2)) && !held_q;
  assign ref_push  = ref_port.rsp_valid ? !rsp_first : (!plan_empty && (plan_head.reads == '0));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (rsp_first) begin
      held_q <= 1'b1;
    end else if (ref_push) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_first) begin
      held_word_q.state <= ref_port.rsp_state;
      held_word_q.data  <= ref_port.rsp_data;
    end
  end

  always_comb begin
    // highest state of the words read, clean when none
    first_state = (plan_head.reads == ReadCountWidth'(2)) ? held_word_q.state : ref_port.rsp_state;
    if (plan_head.reads == '0) begin
      ref_entry.state = WsClean;
    end else if (ref_port.rsp_state > first_state) begin
      ref_entry.state = ref_port.rsp_state;
    end else begin
      ref_entry.state = first_state;
    end

    for (int unsigned bin = 0; bin < Lanes; bin++) begin
      if (!plan_head.valid[bin]) begin
        ref_entry.data[bin*BinWidth+:BinWidth] = '0;
      end else if (plan_head.held[bin]) begin
        ref_entry.data[bin*BinWidth+:BinWidth] =
            held_word_q.data[plan_head.lane[bin]*BinWidth+:BinWidth];
      end else begin
        ref_entry.data[bin*BinWidth+:BinWidth] =
            ref_port.rsp_data[plan_head.lane[bin]*BinWidth+:BinWidth];
      end
    end
  end

  // beat buffers
  pcs_fifo #(
      .Width(DecodedWidth),
      .Depth(BufferDepth)
  ) u_hist_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (decode_valid_q),
      .data_i (hist_decoded),
      .full_o (hist_full),
      .pop_i  (beat_pop),
      .data_o (hist_head),
      .empty_o(hist_empty),
      .count_o(hist_count)
  );

  pcs_fifo #(
      .Width(DecodedWidth),
      .Depth(BufferDepth)
  ) u_ref_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ref_push),
      .data_i (ref_entry),
      .full_o (ref_full),
      .pop_i  (beat_pop),
      .data_o (ref_head),
      .empty_o(ref_empty),
      .count_o(ref_count)
  );

  // beat assembly into the output register
  assign beat_pop = !hist_empty && !ref_empty && (!tvalid_q || m_axis_tready);
  assign beat_bad = hist_head.state inside {WsUncorrectable, WsPoisoned} ||
      ref_head.state inside {WsUncorrectable, WsPoisoned};

  always_comb begin
    beat_data = '0;
    beat_data[BeatHistLsb+:DataWidth] = hist_head.data;
    beat_data[BeatRefLsb+:DataWidth] = ref_head.data;
    beat_data[BeatHistStateLsb+:$bits(word_state_e)] = hist_head.state;
    beat_data[BeatRefStateLsb+:$bits(word_state_e)] = ref_head.state;
    beat_data[BeatIndexLsb+:BankAddrWidth] = beat_index_q;
  end

  assign beat_last = (beat_index_q == last_word_q);
  assign last_handshake = tvalid_q && m_axis_tready && tlast_q;

  // a bank that lost its power in any cycle from the job's first cycle until its last beat is
  // built marks the packet invalid; the beat waiting for tready cannot change any more
  assign suspect_slots = BankSlots'(bank_suspect_i);
  assign suspect_now = active_q && !built_q && suspect_slots[bank_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      suspect_q <= 1'b0;
      built_q   <= 1'b0;
    end else if (job_take) begin
      suspect_q <= 1'b0;
      built_q   <= 1'b0;
    end else begin
      if (suspect_now) begin
        suspect_q <= 1'b1;
      end
      if (beat_pop && beat_last) begin
        built_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
      invalid_q <= 1'b0;
      tvalid_q <= 1'b0;
      tdata_q <= '0;
      tlast_q <= 1'b0;
      tid_q <= '0;
      tuser_q <= '0;
      sent_q <= 1'b0;
    end else begin
      if (job_take) begin
        beat_index_q <= '0;
        invalid_q <= 1'b0;
        sent_q <= 1'b0;
      end else begin
        if (beat_pop) begin
          beat_index_q <= beat_index_q + 1'b1;
          invalid_q <= invalid_q || beat_bad;
        end
        if (last_handshake) begin
          sent_q <= 1'b1;
        end
      end

      if (beat_pop) begin
        tvalid_q <= 1'b1;
        tdata_q <= beat_data;
        tlast_q <= beat_last;
        tid_q <= channel_q;
        tuser_q <= {map_q, beat_last && (invalid_q || beat_bad || suspect_q || suspect_now), seq_q};
      end else if (m_axis_tready) begin
        tvalid_q <= 1'b0;
      end
    end
  end

  assign m_axis_tvalid = tvalid_q;
  assign m_axis_tdata = tdata_q;
  assign m_axis_tlast = tlast_q;
  assign m_axis_tid = tid_q;
  assign m_axis_tuser = tuser_q;

  // clear behind the read, then the words beyond the length
  assign clear_issue = active_q && (clear_count_q != ClearCount) &&
      ((clear_count_q < returned_q) || (clear_count_q >= words_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_count_q  <= '0;
      bank_wr_en_q   <= 1'b0;
      bank_wr_addr_q <= '0;
    end else begin
      if (job_take) begin
        clear_count_q <= '0;
      end else if (clear_issue) begin
        clear_count_q <= clear_count_q + 1'b1;
      end
      bank_wr_en_q <= clear_issue;
      if (clear_issue) begin
        bank_wr_addr_q <= clear_count_q[BankAddrWidth-1:0];
      end
    end
  end

  assign bank.wr_en = bank_wr_en_q;
  assign bank.wr_bank = bank_q;
  assign bank.wr_addr = bank_wr_addr_q;
  assign bank.wr_data = '0;

  // done once the last clearing write is visible and the last beat has left
  assign finish = active_q && !done_q && (clear_count_q == ClearCount) &&
      (sent_q || last_handshake);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
    end
  end

  assign job.done = done_q;
  assign job.done_bank = bank_q;

endmodule
