module pcs_accum_map_formal
  import pcs_pkg::*;
(
    input logic      clk_i,
    input evt_time_t time_i,
    input bin_map_t  map_i,
    input hist_len_e length_i
);

  localparam int unsigned MapStages = 2;

  logic [BinIndexWidth-1:0] bin;
  logic                     in_range;

  pcs_accum_map u_map (
      .clk_i     (clk_i),
      .time_i    (time_i),
      .map_i     (map_i),
      .length_i  (length_i),
      .bin_o     (bin),
      .in_range_o(in_range)
  );

  // the definition, on plain integers
  function automatic int unsigned defined_bin(evt_time_t time_value, bin_map_t map,
                                              int unsigned length_bins);
    int unsigned coarse_bins;
    int unsigned fine_bins;
    int unsigned window;
    int unsigned offset;
    coarse_bins = CoarseBins >> map.coarse;
    fine_bins   = 0;
    if (map.zoom && length_bins > coarse_bins) begin
      fine_bins = length_bins - coarse_bins;
    end
    window = (int'(map.window) >> map.fine) << map.fine;
    offset = int'(time_value) - window;
    if (int'(time_value) >= window && (offset >> map.fine) < fine_bins) begin
      return coarse_bins + (offset >> map.fine);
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

  // the inputs of MapStages cycles ago, valid once as many cycles have passed
  evt_time_t               time_q        [MapStages];
  bin_map_t                map_q         [MapStages];
  hist_len_e               length_q      [MapStages];
  logic      [MapStages:0] filled_q = '0;

  always_ff @(posedge clk_i) begin
    filled_q <= {filled_q[MapStages-1:0], 1'b1};
    time_q[0] <= time_i;
    map_q[0] <= map_i;
    length_q[0] <= length_i;
    for (int unsigned stage = 1; stage < MapStages; stage++) begin
      time_q[stage] <= time_q[stage-1];
      map_q[stage] <= map_q[stage-1];
      length_q[stage] <= length_q[stage-1];
    end
  end

  int unsigned expected_bins;
  int unsigned expected_bin;

  assign expected_bins = defined_length(length_q[MapStages-1]);
  assign expected_bin  = defined_bin(time_q[MapStages-1], map_q[MapStages-1], expected_bins);

  always_comb begin
    if (filled_q[MapStages-1]) begin
      assert (int'(bin) == expected_bin);
      assert (in_range == (expected_bin < expected_bins));
    end
  end

  // reachability: a fine bin, the first and the last fine bin of a region, a fine region that
  // reaches past the range, and a range reject
  always_comb begin
    if (filled_q[MapStages-1]) begin
      cover (map_q[MapStages-1].zoom && expected_bin >= (CoarseBins >> map_q[MapStages-1].coarse));
      cover (map_q[MapStages-1].zoom && map_q[MapStages-1].fine == 3 && map_q[MapStages-1].window[0]
             && expected_bin == (CoarseBins >> map_q[MapStages-1].coarse));
      cover (map_q[MapStages-1].zoom && expected_bin == 4095 && length_q[MapStages-1] == Len4096
             && map_q[MapStages-1].coarse == 3);
      cover (map_q[MapStages-1].zoom && map_q[MapStages-1].window == 15'h7fff
             && time_q[MapStages-1] == 15'h7fff && in_range);
      cover (!in_range && map_q[MapStages-1].zoom);
    end
  end

endmodule
