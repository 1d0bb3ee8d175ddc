module pcs_readout_plan
  import pcs_pkg::*;
#(
    localparam int unsigned WordCountWidth = BankAddrWidth + 1,
    localparam int unsigned ReadCountWidth = 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           start_i,
    input  bin_map_t                                       map_i,
    input  logic       [WordCountWidth-1:0]                words_i,
    input  logic                                           advance_i,
    output logic       [WordCountWidth-1:0]                word_o,
    output logic       [ReadCountWidth-1:0]                read_count_o,
    output bank_addr_t                                     first_word_o,
    output bank_addr_t                                     second_word_o,
    output logic       [         Lanes-1:0]                bin_held_o,
    output logic       [         Lanes-1:0][LaneWidth-1:0] bin_lane_o,
    output logic       [         Lanes-1:0]                bin_valid_o
);

  // a bin start carries one bit above the range, so that starts past its end stay visible
  localparam int unsigned StartWidth = TimeWidth + 1;
  localparam int unsigned ShiftWidth = 4;
  localparam logic [WordCountWidth-1:0] CoarseWords = WordCountWidth'(CoarseBins / Lanes);

  typedef logic [StartWidth-1:0] start_t;

  logic       [WordCountWidth-1:0]                word_q;
  logic       [WordCountWidth-1:0]                next_word;
  logic       [WordCountWidth-1:0]                fine_first;
  logic                                           fine_region;
  logic                                           next_fine;

  start_t     [         Lanes-1:0]                start_q;
  start_t                                         start_step;
  evt_time_t                                      window;
  logic       [    ShiftWidth-1:0]                coarse_shift;
  logic       [    ShiftWidth-1:0]                word_shift;

  logic       [         Lanes-1:0]                in_range;
  bank_addr_t [         Lanes-1:0]                ref_word;
  logic       [         Lanes-1:0][LaneWidth-1:0] ref_lane;
  logic       [         Lanes-1:0]                fine_second;
  logic       [ReadCountWidth-1:0]                fine_reads;

  logic       [ReadCountWidth-1:0]                read_count_q;
  bank_addr_t                                     first_word_q;
  bank_addr_t                                     second_word_q;
  logic       [         Lanes-1:0]                bin_held_q;
  logic       [         Lanes-1:0][LaneWidth-1:0] bin_lane_q;
  logic       [         Lanes-1:0]                bin_valid_q;

  // region of the next word
  assign next_word = word_q + 1'b1;
  assign fine_first = CoarseWords >> map_i.coarse;
  assign fine_region = map_i.zoom && (words_i > fine_first);
  assign next_fine = fine_region && (next_word >= fine_first);

  // bin starts of the next fine word, stepped by four fine bins per word; the window came
  // aligned to the fine width with the job
  assign window = map_i.window;
  assign start_step = start_t'(Lanes) << map_i.fine;

  // the coarse region holds at least 128 words, so the starts settle from the slot's map long
  // before the first fine word and no multiply is needed
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      for (int unsigned bin = 0; bin < Lanes; bin++) begin
        if (start_i || !next_fine) begin
          start_q[bin] <= start_t'(window) + (start_t'(bin) << map_i.fine);
        end else if (advance_i) begin
          start_q[bin] <= start_q[bin] + start_step;
        end
      end
    end
  end

  // fine plan: coarse bin and reference word of each bin start
  assign coarse_shift = ShiftWidth'(FineTimeWidth) + ShiftWidth'(map_i.coarse);
  assign word_shift   = coarse_shift + ShiftWidth'(LaneWidth);

  always_comb begin
    for (int unsigned bin = 0; bin < Lanes; bin++) begin
      in_range[bin] = !start_q[bin][TimeWidth];
      ref_word[bin] = bank_addr_t'(start_q[bin][TimeWidth-1:0] >> word_shift);
      ref_lane[bin] = LaneWidth'(start_q[bin][TimeWidth-1:0] >> coarse_shift);
      fine_second[bin] = (ref_word[bin] != ref_word[0]);
    end
  end

  // four fine bins span at most one reference word edge, and the end of the range is such an
  // edge, so the words of bins 0 and 3 are the only ones to read
  always_comb begin
    if (!in_range[0]) begin
      fine_reads = ReadCountWidth'(0);
    end else if (in_range[Lanes-1] && fine_second[Lanes-1]) begin
      fine_reads = ReadCountWidth'(2);
    end else begin
      fine_reads = ReadCountWidth'(1);
    end
  end

  // plan register, word 0 from the start and the next word at each advance
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_q <= '0;
      read_count_q <= ReadCountWidth'(1);
      first_word_q <= '0;
      second_word_q <= '0;
      bin_held_q <= '0;
      bin_lane_q <= '0;
      bin_valid_q <= '1;
    end else if (start_i || (advance_i && !next_fine)) begin
      word_q <= start_i ? '0 : next_word;
      read_count_q <= ReadCountWidth'(1);
      first_word_q <= start_i ? '0 : next_word[BankAddrWidth-1:0];
      second_word_q <= '0;
      bin_held_q <= '0;
      for (int unsigned bin = 0; bin < Lanes; bin++) begin
        bin_lane_q[bin] <= LaneWidth'(bin);
      end
      bin_valid_q <= '1;
    end else if (advance_i) begin
      word_q <= next_word;
      read_count_q <= fine_reads;
      first_word_q <= ref_word[0];
      second_word_q <= ref_word[Lanes-1];
      for (int unsigned bin = 0; bin < Lanes; bin++) begin
        bin_held_q[bin] <= (fine_reads == ReadCountWidth'(2)) && !fine_second[bin];
      end
      bin_lane_q  <= ref_lane;
      bin_valid_q <= in_range;
    end
  end

  assign word_o = word_q;
  assign read_count_o = read_count_q;
  assign first_word_o = first_word_q;
  assign second_word_o = second_word_q;
  assign bin_held_o = bin_held_q;
  assign bin_lane_o = bin_lane_q;
  assign bin_valid_o = bin_valid_q;

endmodule
