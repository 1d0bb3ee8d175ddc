module pcs_accum_map_checker
  import pcs_pkg::*;
(
    input logic                          clk_i,
    input evt_time_t                     time_i,
    input bin_map_t                      map_i,
    input hist_len_e                     length_i,
    input logic      [BinIndexWidth-1:0] bin_o,
    input logic                          in_range_o
);

  localparam int unsigned MapStages = 2;

  // the bin of the definition, in plain integers
  function automatic int unsigned defined_bin(evt_time_t time_value, bin_map_t map,
                                              int unsigned length_bins);
    int unsigned coarse_bins;
    int unsigned fine_bins;
    int unsigned window;
    coarse_bins = CoarseBins >> map.coarse;
    fine_bins = (map.zoom && length_bins > coarse_bins) ? length_bins - coarse_bins : 0;
    window = (int'(map.window) >> map.fine) << map.fine;
    if ((int'(time_value) >= window) &&
        (((int'(time_value) - window) >> map.fine) < fine_bins)) begin
      return coarse_bins + ((int'(time_value) - window) >> map.fine);
    end
    return (int'(time_value) >> FineTimeWidth) >> map.coarse;
  endfunction

  function automatic int unsigned defined_length(hist_len_e length);
    case (length)
      Len1024: return 1024;
      Len2048: return 2048;
      default: return 4096;
    endcase
  endfunction

  function automatic logic defined_result(logic [BinIndexWidth-1:0] bin, logic in_range,
                                          evt_time_t time_value, bin_map_t map, hist_len_e length);
    int unsigned length_bins;
    int unsigned expected;
    length_bins = defined_length(length);
    expected = defined_bin(time_value, map, length_bins);
    return (int'(bin) == expected) && (in_range == (expected < length_bins));
  endfunction

  // the stages have no reset: a result is checked two cycles after known inputs
  assert property (@(posedge clk_i) !$isunknown(
      {time_i, map_i, length_i}
  ) |-> ##MapStages defined_result(
      bin_o,
      in_range_o,
      $past(
          time_i, MapStages
      ),
      $past(
          map_i, MapStages
      ),
      $past(
          length_i, MapStages)
  ))
  else
    $error(
        "bin %0d, in range %b, for time %0d map %h length %0d",
        $sampled(
            bin_o
        ),
        $sampled(
            in_range_o
        ),
        $past(
            time_i, MapStages
        ),
        $past(
            map_i, MapStages
        ),
        $past(
            length_i, MapStages
        )
    );

endmodule

bind pcs_accum_map pcs_accum_map_checker u_pcs_accum_map_checker (
    .clk_i     (clk_i),
    .time_i    (time_i),
    .map_i     (map_i),
    .length_i  (length_i),
    .bin_o     (bin_o),
    .in_range_o(in_range_o)
);
