module pcs_accum_map
  import pcs_pkg::*;
(
    input logic clk_i,

    // the event and its slot's map and length, as the input stage holds them
    input evt_time_t time_i,
    input bin_map_t  map_i,
    input hist_len_e length_i,

    // two cycles later
    output logic [BinIndexWidth-1:0] bin_o,
    output logic                     in_range_o
);

  localparam int unsigned CountWidth = BinIndexWidth + 1;

  typedef logic [CountWidth-1:0] count_t;

  // stage 1 register
  evt_time_t first_time;
  bin_map_t  first_map;
  hist_len_e first_length;

  always_ff @(posedge clk_i) begin
    first_time   <= time_i;
    first_map    <= map_i;
    first_length <= length_i;
  end

  // window offset, coarse bin and the sizes of both regions
  logic      [BinIndexWidth-1:0] first_bin;
  evt_time_t                     first_window;
  logic      [    TimeWidth-1:0] first_offset;
  logic                          first_borrow;
  logic      [BinIndexWidth-1:0] first_coarse;
  count_t                        first_bins;
  count_t                        first_coarse_bins;
  logic      [BinIndexWidth-1:0] first_fine_bins;
  logic                          first_coarse_in_range;

  assign first_bin = first_time[TimeWidth-1:FineTimeWidth];
  assign first_window = first_map.window & ~((evt_time_t'(1) << first_map.fine) - 1'b1);
  assign {first_borrow, first_offset} = {1'b0, first_time} - {1'b0, first_window};
  assign first_coarse = first_bin >> first_map.coarse;
  assign first_bins = count_t'(hist_words(first_length) * Lanes);
  assign first_coarse_bins = count_t'(CoarseBins) >> first_map.coarse;
  assign first_coarse_in_range = {1'b0, first_coarse} < first_bins;

  always_comb begin
    first_fine_bins = '0;
    if (first_map.zoom && (first_bins > first_coarse_bins)) begin
      first_fine_bins = BinIndexWidth'(first_bins - first_coarse_bins);
    end
  end

  // stage 2 register
  // with a fine region the coarse region has at most 2,048 bins, so the base fits a bin index
  logic       [    TimeWidth-1:0] second_offset;
  logic                           second_inside;
  map_shift_t                     second_fine;
  logic       [BinIndexWidth-1:0] second_coarse;
  logic                           second_coarse_in_range;
  logic       [BinIndexWidth-1:0] second_base;
  logic       [BinIndexWidth-1:0] second_fine_bins;

  always_ff @(posedge clk_i) begin
    second_offset          <= first_offset;
    second_inside          <= !first_borrow;
    second_fine            <= first_map.fine;
    second_coarse          <= first_coarse;
    second_coarse_in_range <= first_coarse_in_range;
    second_base            <= BinIndexWidth'(first_coarse_bins);
    second_fine_bins       <= first_fine_bins;
  end

  // fine bin and selection
  logic [TimeWidth-1:0] second_index;
  logic                 second_fine_hit;

  assign second_index = second_offset >> second_fine;
  assign second_fine_hit = second_inside && (second_index < TimeWidth'(second_fine_bins));

  assign bin_o = second_fine_hit ? second_base + second_index[BinIndexWidth-1:0] : second_coarse;
  assign in_range_o = second_fine_hit || second_coarse_in_range;

endmodule
