package tb_pkg;

  `include "tb_power_dpi.svh"
  `include "tb_wrap_dpi.svh"

  // register header and code, served by the C model
  import "DPI-C" function int pcs_hdr(input string name);
  import "DPI-C" function longint pcs_model_encode(
    input longint data,
    input int addr
  );
  import "DPI-C" function longint pcs_model_poison(
    input longint data,
    input int addr
  );
  import "DPI-C" function int pcs_model_decode_state(
    input longint word,
    input int addr
  );
  import "DPI-C" function int pcs_model_decode_syndrome(
    input longint word,
    input int addr
  );
  import "DPI-C" function longint pcs_model_decode_data(
    input longint word,
    input int addr
  );
  import "DPI-C" function longint pcs_model_tte_pattern(
    input int background,
    input int inverse
  );

  // block model
  import "DPI-C" function void pcs_model_configure(
    input int channels,
    input int spares,
    input int drop_slack
  );
  import "DPI-C" function void pcs_model_set_verbose(input int level);
  import "DPI-C" function void pcs_model_reset(input longint cycle);
  import "DPI-C" function void pcs_model_track_boot(input int enable);
  import "DPI-C" function void pcs_model_boot_done(input longint cycle);
  import "DPI-C" function void pcs_model_boundary(
    input int channel,
    input longint cycle
  );
  import "DPI-C" function void pcs_model_event_time(
    input int channel,
    input int time_value,
    input longint cycle
  );
  import "DPI-C" function int pcs_model_apb(
    input int write,
    input int addr,
    input int wdata,
    input int strb,
    input int rdata,
    input int slverr,
    input longint cycle
  );
  import "DPI-C" function int pcs_model_beat(
    input int tid,
    input longint tuser,
    input int tlast,
    input int data0,
    input int data1,
    input int data2,
    input int data3,
    input longint cycle
  );
  import "DPI-C" function int pcs_model_hist_flip(
    input int channel,
    input int word,
    input longint mask,
    input longint cycle
  );
  import "DPI-C" function int pcs_model_hist_inject(
    input int channel,
    input int word,
    input longint mask,
    input int read,
    input longint cycle
  );
  import "DPI-C" function int pcs_model_ref_flip(
    input int addr,
    input longint mask,
    input longint cycle
  );
  import "DPI-C" function int pcs_model_ref_poke(
    input int addr,
    input longint word,
    input longint cycle
  );
  import "DPI-C" function void pcs_model_ref_alias(
    input int addr,
    input int partner
  );
  import "DPI-C" function void pcs_model_cam_open(input int open);
  import "DPI-C" function void pcs_model_slot_bank(
    input int channel,
    input int bank
  );
  import "DPI-C" function longint pcs_model_hist_word(
    input int channel,
    input int word
  );
  import "DPI-C" function longint pcs_model_ref_word(input int addr);
  import "DPI-C" function int pcs_model_open_seq(input int channel);
  import "DPI-C" function int pcs_model_open_enabled(input int channel);
  import "DPI-C" function int pcs_model_open_length(input int channel);
  import "DPI-C" function int pcs_model_outstanding();
  import "DPI-C" function int pcs_model_in_packet();
  import "DPI-C" function void pcs_model_finalize();
  import "DPI-C" function longint pcs_model_expect(
    input int channel,
    input int counter
  );
  import "DPI-C" function longint pcs_model_stat(
    input int channel,
    input int which
  );
  import "DPI-C" function longint pcs_model_class_count(input int error_class);
  import "DPI-C" function longint pcs_model_ref_beat_stat(input int which);
  import "DPI-C" function int pcs_model_report_count();
  import "DPI-C" function int pcs_model_report_take(
    input int error_class,
    input int memory,
    input int addr,
    input int syndrome
  );
  import "DPI-C" function void pcs_model_report_add(
    input int error_class,
    input int memory,
    input int addr,
    input int syndrome
  );
  import "DPI-C" function void pcs_model_expect_report(
    input int error_class,
    input int memory,
    input int addr,
    input int syndrome
  );
  import "DPI-C" function void pcs_model_report_dump();
  import "DPI-C" function void pcs_model_report_clear();
  import "DPI-C" function int pcs_model_errors();
  import "DPI-C" function string pcs_model_first_error();
  import "DPI-C" function int pcs_model_selftest();

  // bin maps
  import "DPI-C" function longint pcs_model_zoom_stat(input int which);
  import "DPI-C" function longint pcs_model_zoom_cover(input int which);
  import "DPI-C" function int pcs_model_map_bin(
    input int map_reg,
    input int length_code,
    input int time_value
  );
  import "DPI-C" function int pcs_model_ref_source(
    input int map_reg,
    input int length_code,
    input int bin
  );
  import "DPI-C" function int pcs_model_map_next(input int channel);

  // march outcome
  import "DPI-C" function void pcs_march_element(
    input int index,
    input int element
  );
  import "DPI-C" function void pcs_march_control(
    input int last,
    input int background_mask
  );
  import "DPI-C" function void pcs_march_clear_faults();
  import "DPI-C" function int pcs_march_add_fault(
    input int kind,
    input int addr,
    input int bit_index,
    input int partner_addr,
    input int partner_bit,
    input int trigger,
    input int value,
    input longint cycles
  );
  import "DPI-C" function int pcs_march_run();
  import "DPI-C" function int pcs_march_first_fail();
  import "DPI-C" function longint pcs_march_operations();

  // model selectors, as in the model's header
  localparam int ModelAccepted = 0;
  localparam int ModelRejNoSlot = 1;
  localparam int ModelRejDisabled = 2;
  localparam int ModelRejNoBank = 3;
  localparam int ModelRejRange = 4;
  localparam int ModelPoisonHits = 5;
  localparam int ModelOverruns = 6;
  localparam int StatOffered = 0;
  localparam int StatSlots = 1;
  localparam int StatPackets = 2;
  localparam int StatDropped = 3;
  localparam int StatBeats = 4;
  localparam int StatDisabledSlots = 5;
  localparam int StatSkippedChecks = 6;
  localparam int RefBeatsChecked = 0;
  localparam int RefBeatsWrong = 1;
  localparam int RefBeatsInverted = 2;
  localparam int ModeOff = 0;
  localparam int ModeUniform = 1;
  localparam int ModeBurst = 2;
  localparam int ModeFull = 3;
  localparam int ModeFullBurst = 4;
  localparam int ModeTarget = 5;
  localparam int ZoomFineEvents = 0;
  localparam int ZoomCoarseEvents = 1;
  localparam int ZoomFineBeats = 2;
  localparam int ZoomTwoReadBeats = 3;
  localparam int ZoomNoReadBeats = 4;
  localparam int ZoomMappedSlots = 5;
  localparam int ZoomMappedRangeRejects = 6;
  localparam int ZoomMapChanges = 7;
  localparam int CoverCoarse = 0;
  localparam int CoverFine = 4;
  localparam int CoverZoomOff = 8;
  localparam int CoverZoomOn = 9;
  localparam int CoverNoFine = 10;
  localparam int CoverEdge = 11;
  localparam int MarchStuckAt = 0;
  localparam int MarchTransition = 1;

  // bin map in the CH_BIN_MAP format: [1:0] k, [4] zoom, [9:8] f, [30:16] W
  localparam int TimeTicks = 32768;

  function automatic int unsigned bin_map_value(int coarse, bit zoom, int fine, int window);
    return (32'(coarse & 3)) | (32'(zoom) << 4) | (32'(fine & 3) << 8) | (32'(window & 16'h7fff) << 16);
  endfunction

  function automatic int map_coarse(int unsigned map);
    return int'(map[1:0]);
  endfunction

  function automatic bit map_zoom(int unsigned map);
    return map[4];
  endfunction

  function automatic int map_fine(int unsigned map);
    return int'(map[9:8]);
  endfunction

  // window start with its low f bits taken as zero
  function automatic int map_start(int unsigned map);
    return int'(map[30:16]) & ~((1 << map_fine(map)) - 1);
  endfunction

  // the register value as stored: unused bits and the low f bits of W read as zero
  function automatic int unsigned map_stored(int unsigned map);
    return bin_map_value(map_coarse(map), map_zoom(map), map_fine(map), map_start(map));
  endfunction

  function automatic int map_coarse_bins(int unsigned map);
    return 4096 >> map_coarse(map);
  endfunction

  function automatic int map_fine_bins(int unsigned map, int length_code);
    int length = 1024 << length_code;
    return map_zoom(map) && length > map_coarse_bins(map) ? length - map_coarse_bins(map) : 0;
  endfunction

  // the bin of a time under a map, -1 for a range reject, written from the specification on its
  // own so that the model's mapping is checked against a second reading
  function automatic int spec_map_bin(int unsigned map, int length_code, int time_value);
    int length = 1024 << length_code;
    int coarse_bins = map_coarse_bins(map);
    int fine_bins = map_fine_bins(map, length_code);
    int start = map_start(map);
    int bin;
    if (fine_bins > 0 && time_value >= start && ((time_value - start) >> map_fine(
            map
        )) < fine_bins) begin
      bin = coarse_bins + ((time_value - start) >> map_fine(map));
    end else begin
      bin = (time_value >> 3) >> map_coarse(map);
    end
    return bin < length ? bin : -1;
  endfunction

  // start time of a fine bin, or of the coarse bin itself in the coarse region
  function automatic int spec_bin_start(int unsigned map, int length_code, int bin);
    int coarse_bins = map_coarse_bins(map);
    if (map_fine_bins(map, length_code) == 0 || bin < coarse_bins) begin
      return bin << (map_coarse(map) + 3);
    end
    return map_start(map) + ((bin - coarse_bins) << map_fine(map));
  endfunction

  // (reference word << 2) | lane of the reference bin that goes with a bin, -1 for zero
  function automatic int spec_ref_source(int unsigned map, int length_code, int bin);
    int start;
    if (map_fine_bins(map, length_code) == 0 || bin < map_coarse_bins(map)) begin
      return bin;
    end
    start = spec_bin_start(map, length_code, bin);
    return start >= TimeTicks ? -1 : start >> (map_coarse(map) + 3);
  endfunction

  // a packet as the peak detector saw it
  typedef struct {
    int channel;
    int seq;
    int unsigned map;
    int words;
    bit invalid;
    longint first_beat;
    longint last_beat;
    // coarse totals with the fine bins added back, and their peak
    int peak_bin;
    int peak_count;
  } packet_t;

  // current cycle: the cycle that ends at the next rising edge
  longint cycle;

  // testbench errors
  int errors;
  string first_error;

  function automatic void tb_error(string text);
    if (errors == 0) begin
      first_error = text;
    end
    errors++;
    if (errors <= 30) begin
      $display("ERROR %0d: %s", cycle, text);
    end
  endfunction

  function automatic int unsigned hdr(string name);
    return int'(pcs_hdr(name));
  endfunction

  // memory access probes: the first read of a watched word after a given cycle
  localparam int MaxWatches = 32;
  bit watch_write[MaxWatches];
  int watch_mem[MaxWatches];
  int watch_addr[MaxWatches];
  longint watch_after[MaxWatches];
  longint watch_hit[MaxWatches];
  bit watch_active[MaxWatches];
  int active_watches;
  longint reads[64];
  longint writes[64];

  function automatic int watch_word(int mem, int addr, longint after, bit write = 1'b0);
    for (int index = 0; index < MaxWatches; index++) begin
      if (!watch_active[index]) begin
        watch_write[index] = write;
        watch_mem[index] = mem;
        watch_addr[index] = addr;
        watch_after[index] = after;
        watch_hit[index] = -1;
        watch_active[index] = 1'b1;
        active_watches++;
        return index;
      end
    end
    tb_error("no free memory watch");
    return 0;
  endfunction

  function automatic longint watch_result(int index);
    if (watch_active[index]) begin
      active_watches--;
    end
    watch_active[index] = 1'b0;
    return watch_hit[index];
  endfunction

  function automatic void watch_access(int mem, int addr, longint at, bit write);
    for (int index = 0; index < MaxWatches; index++) begin
      if (watch_active[index] && watch_hit[index] < 0 && watch_write[index] == write &&
          watch_mem[index] == mem &&
          watch_addr[index] == addr && at >= watch_after[index]) begin
        watch_hit[index] = at;
      end
    end
  endfunction

  // access trace of one memory over an address range
  typedef struct {
    longint at;
    int addr;
    bit write;
  } trace_entry_t;
  bit trace_on;
  int trace_mem;
  int trace_low;
  int trace_high;
  trace_entry_t trace[$];

  function automatic void trace_start(int mem, int low, int high);
    trace.delete();
    trace_mem  = mem;
    trace_low  = low;
    trace_high = high;
    trace_on   = 1'b1;
  endfunction

  function automatic void trace_stop();
    trace_on = 1'b0;
  endfunction

  function automatic void trace_access(int mem, int addr, longint at, bit write);
    trace_entry_t entry;
    if (trace_on && mem == trace_mem && addr >= trace_low && addr <= trace_high) begin
      entry.at = at;
      entry.addr = addr;
      entry.write = write;
      trace.push_back(entry);
    end
  endfunction

  function automatic void probe_read(int mem, int addr, longint at);
    trace_access(mem, addr, at, 1'b0);
    if (mem < 64) begin
      reads[mem]++;
    end
    if (active_watches != 0) begin
      watch_access(mem, addr, at, 1'b0);
    end
  endfunction

  function automatic void probe_write(int mem, int addr, longint at);
    trace_access(mem, addr, at, 1'b1);
    if (mem < 64) begin
      writes[mem]++;
    end
    if (active_watches != 0) begin
      watch_access(mem, addr, at, 1'b1);
    end
  endfunction

endpackage
