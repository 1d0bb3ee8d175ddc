module pcs_accum
  import pcs_pkg::*;
#(
    // names the instance in the bound checker's messages
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned Channel = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_done_i,
    input logic                           evt_valid_i,
    input logic       [BinIndexWidth-1:0] evt_bin_i,
    input fine_time_t                     evt_fine_i,
    input logic                           slot_start_i,

    pcs_slot_if.engine slot,
    pcs_bank_if.engine bank,
    pcs_err_if.source  err,
    pcs_stat_if.engine stat
);

  // stage numbers, counted from the input register
  localparam int unsigned MapStages = 2;
  localparam int unsigned ReadStage = MapStages + 1;
  localparam int unsigned DataStage = ReadStage + BankReadLatency;
  localparam int unsigned WriteStage = DataStage + 4;

  // older operations whose writes a read cannot see yet
  localparam int unsigned WindowDepth = WriteStage + BankWriteLatency - ReadStage - 1;

  // the last read and write of an event before the boundary are done this many cycles after it
  localparam int unsigned DrainDelay = WriteStage + BankWriteLatency - 1;

  localparam int unsigned EarlyReasons = RejectRange;

  typedef struct packed {
    bank_id_t             bank;
    bank_addr_t           word;
    logic [LaneWidth-1:0] lane;
  } tag_t;

  // input register
  logic                           in_valid;
  logic                           in_start;
  logic       [BinIndexWidth-1:0] in_bin;
  fine_time_t                     in_fine;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid <= 1'b0;
      in_start <= 1'b0;
    end else begin
      in_valid <= evt_valid_i;
      in_start <= slot_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_bin  <= evt_bin_i;
    in_fine <= evt_fine_i;
  end

  assign slot.boundary = in_start & init_done_i;

  // acceptance conditions 1 to 3 on the slot context, first failing condition wins
  logic [EarlyReasons-1:0] in_reject;

  always_comb begin
    in_reject = '0;
    if (!init_done_i || !slot.in_slot) begin
      in_reject[RejectNoSlot] = in_valid;
    end else if (!slot.enable) begin
      in_reject[RejectDisabled] = in_valid;
    end else if (!slot.bank_valid) begin
      in_reject[RejectNoBank] = in_valid;
    end
  end

  // map stages, the event carried with its slot's bank
  logic                         first_valid;
  logic     [ EarlyReasons-1:0] first_reject;
  bank_id_t                     first_bank;
  logic                         second_valid;
  logic     [ EarlyReasons-1:0] second_reject;
  bank_id_t                     second_bank;
  logic     [BinIndexWidth-1:0] map_bin;
  logic                         map_in_range;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_valid   <= 1'b0;
      first_reject  <= '0;
      second_valid  <= 1'b0;
      second_reject <= '0;
    end else begin
      first_valid   <= in_valid;
      first_reject  <= in_reject;
      second_valid  <= first_valid;
      second_reject <= first_reject;
    end
  end

  always_ff @(posedge clk_i) begin
    first_bank  <= slot.bank;
    second_bank <= first_bank;
  end

  pcs_accum_map u_map (
      .clk_i     (clk_i),
      .time_i    ({in_bin, in_fine}),
      .map_i     (slot.bin_map),
      .length_i  (slot.length),
      .bin_o     (map_bin),
      .in_range_o(map_in_range)
  );

  // acceptance at the end of the map stages
  logic [NumRejectReasons-1:0] reject;
  logic                        accept;

  always_comb begin
    reject = '0;
    if (second_reject != '0) begin
      reject[EarlyReasons-1:0] = second_reject;
    end else if (!map_in_range) begin
      reject[RejectRange] = second_valid;
    end
  end

  assign accept = second_valid && (reject == '0);

  // event counters
  logic [    CounterWidth-1:0]                   accepted_count;
  logic [NumRejectReasons-1:0][CounterWidth-1:0] rejected_count;

  // the incremented counts are kept as wires so that the late accept and reject decisions only
  // select them; folded into the carry chain, they would start a 32-bit ripple
  (* keep *)logic [    CounterWidth-1:0]                   accepted_next;
  (* keep *)logic [NumRejectReasons-1:0][CounterWidth-1:0] rejected_next;

  assign accepted_next = accepted_count + 1'b1;

  always_comb begin
    for (int unsigned reason = 0; reason < NumRejectReasons; reason++) begin
      rejected_next[reason] = rejected_count[reason] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_count <= '0;
      rejected_count <= '0;
    end else begin
      if (accept) begin
        accepted_count <= accepted_next;
      end
      for (int unsigned reason = 0; reason < NumRejectReasons; reason++) begin
        if (reject[reason]) begin
          rejected_count[reason] <= rejected_next[reason];
        end
      end
    end
  end

  assign stat.accepted = accepted_count;
  assign stat.rejected = rejected_count;

  // read issue
  logic rd_valid;
  tag_t rd_tag;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_tag.bank <= second_bank;
    rd_tag.word <= map_bin[BinIndexWidth-1:LaneWidth];
    rd_tag.lane <= map_bin[LaneWidth-1:0];
  end

  assign bank.rd_en   = rd_valid;
  assign bank.rd_bank = rd_tag.bank;
  assign bank.rd_addr = rd_tag.word;

  // wait for read data
  logic [BankReadLatency-1:0] wait_valid;
  tag_t                       wait_tag   [BankReadLatency];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_valid <= '0;
    end else begin
      wait_valid <= {wait_valid[BankReadLatency-2:0], rd_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    wait_tag[0] <= rd_tag;
    for (int unsigned index = 1; index < BankReadLatency; index++) begin
      wait_tag[index] <= wait_tag[index-1];
    end
  end

  // syndrome
  check_t data_syndrome;
  logic   syn_valid;
  tag_t   syn_tag;
  word_t  syn_word;
  check_t syn_syndrome;

  pcs_secded_syndrome u_syndrome (
      .word_i    (bank.rd_data),
      .addr_i    ('0),
      .syndrome_o(data_syndrome)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      syn_valid <= 1'b0;
    end else begin
      syn_valid <= wait_valid[BankReadLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    syn_tag      <= wait_tag[BankReadLatency-1];
    syn_word     <= bank.rd_data;
    syn_syndrome <= data_syndrome;
  end

  // correction, and the window match one stage ahead of its use
  data_t                         corrected_data;
  word_state_e                   corrected_state;
  logic        [WindowDepth-1:0] match;
  logic        [WindowDepth-1:0] youngest;

  logic                          inc_valid;
  tag_t                          inc_tag;
  data_t                         inc_data;
  word_state_e                   inc_state;
  check_t                        inc_syndrome;
  logic                          inc_forward;
  logic        [WindowDepth-1:0] inc_select;

  logic        [WindowDepth-1:0] window_valid;
  tag_t                          window_tag      [WindowDepth];
  data_t                         window_data     [WindowDepth];
  logic        [WindowDepth-1:0] window_poisoned;

  pcs_secded_correct u_correct (
      .word_i    (syn_word),
      .syndrome_i(syn_syndrome),
      .data_o    (corrected_data),
      .state_o   (corrected_state)
  );

  // distance one is the operation now in the increment stage, the rest are in the window
  always_comb begin
    match[0] = inc_valid && (inc_tag.bank == syn_tag.bank) && (inc_tag.word == syn_tag.word);
    for (int unsigned index = 1; index < WindowDepth; index++) begin
      match[index] = window_valid[index-1] && (window_tag[index-1].bank == syn_tag.bank) &&
          (window_tag[index-1].word == syn_tag.word);
    end
  end

  always_comb begin
    youngest = '0;
    for (int index = WindowDepth - 1; index >= 0; index--) begin
      if (match[index]) begin
        youngest = '0;
        youngest[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inc_valid <= 1'b0;
    end else begin
      inc_valid <= syn_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    inc_tag      <= syn_tag;
    inc_data     <= corrected_data;
    inc_state    <= corrected_state;
    inc_syndrome <= syn_syndrome;
    inc_forward  <= |match;
    inc_select   <= youngest;
  end

  // increment with forwarding, the single-cycle loop through window entry 0
  data_t                      forward_data;
  logic                       forward_poisoned;
  data_t                      source_data;
  word_state_e                source_state;
  logic                       poison_hit;
  logic        [BinWidth-1:0] bin_value;
  logic        [BinWidth-1:0] bin_next;
  data_t                      result_data;

  always_comb begin
    forward_data = '0;
    forward_poisoned = 1'b0;
    for (int unsigned index = 0; index < WindowDepth; index++) begin
      forward_data = forward_data | (window_data[index] & {DataWidth{inc_select[index]}});
      forward_poisoned = forward_poisoned | (window_poisoned[index] & inc_select[index]);
    end
  end

  always_comb begin
    if (inc_forward) begin
      source_data  = forward_data;
      source_state = forward_poisoned ? WsPoisoned : WsClean;
    end else begin
      source_data  = inc_data;
      source_state = inc_state;
    end
  end

  assign poison_hit = (source_state == WsUncorrectable) || (source_state == WsPoisoned);
  assign bin_value  = source_data[BinWidth*int'(inc_tag.lane)+:BinWidth];
  assign bin_next   = (bin_value == BinMax) ? BinMax : bin_value + 1'b1;

  always_comb begin
    result_data = source_data;
    if (!poison_hit) begin
      result_data[BinWidth*int'(inc_tag.lane)+:BinWidth] = bin_next;
    end
  end

  // window of results whose writes are not yet visible
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      window_valid <= '0;
    end else begin
      window_valid <= {window_valid[WindowDepth-2:0], inc_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    window_tag[0]      <= inc_tag;
    window_data[0]     <= result_data;
    window_poisoned[0] <= poison_hit;
    for (int unsigned index = 1; index < WindowDepth; index++) begin
      window_tag[index]      <= window_tag[index-1];
      window_data[index]     <= window_data[index-1];
      window_poisoned[index] <= window_poisoned[index-1];
    end
  end

  // error report, only from a read that was not replaced
  logic       report_valid;
  logic       report_ue;
  bank_id_t   report_bank;
  bank_addr_t report_word;
  check_t     report_syndrome;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_valid <= 1'b0;
    end else begin
      report_valid <= inc_valid && !inc_forward &&
          ((inc_state == WsCorrected) || (inc_state == WsUncorrectable));
    end
  end

  always_ff @(posedge clk_i) begin
    report_ue       <= inc_state == WsUncorrectable;
    report_bank     <= inc_tag.bank;
    report_word     <= inc_tag.word;
    report_syndrome <= inc_syndrome;
  end

  assign err.valid     = report_valid;
  assign err.err_class = report_ue ? ErrBankUe : ErrBankCe;
  assign err.mem       = mem_id_t'(report_bank);
  assign err.addr      = ref_addr_t'(report_word);
  assign err.syndrome  = report_syndrome;

  // poisoned hits
  logic [CounterWidth-1:0] poison_count;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      poison_count <= '0;
    end else if (inc_valid && poison_hit) begin
      poison_count <= poison_count + 1'b1;
    end
  end

  assign stat.poison_hits = poison_count;

  // encode
  word_t      encoded_word;
  logic       write_valid;
  bank_id_t   write_bank;
  bank_addr_t write_word;
  word_t      write_data;

  pcs_secded_enc u_enc (
      .data_i  (window_data[0]),
      .addr_i  ('0),
      .poison_i(window_poisoned[0]),
      .word_o  (encoded_word)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= window_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    write_bank <= window_tag[0].bank;
    write_word <= window_tag[0].word;
    write_data <= encoded_word;
  end

  assign bank.wr_en   = write_valid;
  assign bank.wr_bank = write_bank;
  assign bank.wr_addr = write_word;
  assign bank.wr_data = write_data;

  // drain, a fixed delay covers the last read and write of the ending slot
  logic [DrainDelay-1:0] drain_pipe;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_pipe <= '0;
    end else begin
      drain_pipe <= {drain_pipe[DrainDelay-2:0], slot.boundary};
    end
  end

  assign slot.drained = drain_pipe[DrainDelay-1];

endmodule
