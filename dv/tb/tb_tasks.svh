// register map, from the C header through the model
function automatic int unsigned ch_reg(string name, int channel);
  return hdr({"PCS_CH_", name, "_BASE"}) + channel * hdr("PCS_CH_COUNTERS_STRIDE");
endfunction

function automatic int unsigned ch_cfg_reg(int channel);
  return hdr("PCS_CH_CFG_BASE") + channel * hdr("PCS_CH_CFG_STRIDE");
endfunction

function automatic int unsigned bank_state_reg(int bank);
  return hdr("PCS_BANK_STATE_BASE") + bank * hdr("PCS_BANK_STATE_STRIDE");
endfunction

function automatic int unsigned march_elem_reg(int element);
  return hdr("PCS_MARCH_ELEM_BASE") + element * hdr("PCS_MARCH_ELEM_STRIDE");
endfunction

function automatic int unsigned err_count_reg(int error_class);
  return hdr("PCS_ERR_COUNT_BASE") + error_class * hdr("PCS_ERR_COUNT_STRIDE");
endfunction

function automatic int unsigned get_field(int unsigned value, string name, int width = 0);
  int unsigned bits = width > 0 ? width : hdr({name, "_WIDTH"});
  return (value >> hdr({name, "_SHIFT"})) & ((bits >= 32) ? 32'hffff_ffff : ((32'd1 << bits) - 1));
endfunction

function automatic int unsigned cfg_value(bit enable, int length_code);
  return (int'(enable) << hdr("PCS_CH_CFG_ENABLE_SHIFT")) |
      (length_code << hdr("PCS_CH_CFG_LENGTH_SHIFT"));
endfunction

// register access
task automatic rd(input int unsigned addr, output int unsigned data);
  bit slverr;
  apb.read(addr, data, slverr);
  if (slverr && !apb.last_aborted) begin
    tb_error($sformatf("read of 0x%03x ended with pslverr", addr));
  end
endtask

task automatic wr(input int unsigned addr, input int unsigned data);
  bit slverr;
  apb.write(addr, data, slverr);
  if (slverr && !apb.last_aborted) begin
    tb_error($sformatf("write of 0x%08x to 0x%03x ended with pslverr", data, addr));
  end
endtask

task automatic wr_refused(input int unsigned addr, input int unsigned data);
  bit slverr;
  apb.write(addr, data, slverr);
  if (!slverr) begin
    tb_error($sformatf("write of 0x%08x to 0x%03x was accepted, pslverr expected", data, addr));
  end
endtask

task automatic wait_cycles(input longint count);
  repeat (count) @(negedge clk);
endtask

task automatic wait_until(input longint target);
  while (cycle < target) begin
    @(negedge clk);
  end
endtask

// reset and initialization
longint release_cycle;
longint init_cycle;

task automatic apply_reset(input int cycles);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
  release_cycle = cycle;
endtask

// boot ends when boot_done_o rises: without the boot test at most 32 cycles after the later of the
// reference clear and the end of the fuse load; limit, when given, bounds it from reset instead
task automatic wait_init(input longint limit = -1);
  int unsigned status;
  longint bound;
  while (boot_done_cycle < 0) begin
    @(negedge clk);
  end
  init_cycle = boot_done_cycle;
  bound = limit;
  if (limit < 0 && !boot_test) begin
    bound = (fuse.load_end - release_cycle > RefWords ? fuse.load_end - release_cycle : RefWords) + 32;
  end
  $display("boot_done_o rose %0d cycles after reset (limit %0d, fuse load ended at %0d)",
           init_cycle - release_cycle, bound, fuse.load_end - release_cycle);
  if (fuse.load_end < 0) begin
    tb_error("boot ended without a fuse load");
  end
  if (bound >= 0 && init_cycle - release_cycle > bound) begin
    tb_error($sformatf("boot took %0d cycles, more than %0d", init_cycle - release_cycle, bound));
  end
  rd(hdr("PCS_STATUS_OFFSET"), status);
  if (!get_field(status, "PCS_STATUS_INIT_DONE", 1)) begin
    tb_error("STATUS.init_done reads 0 after boot_done_o rose");
  end
  wait_cycles(8);
endtask

task automatic reset_and_init();
  apply_reset(4);
  wait_init();
endtask

// boot registers
localparam int unsigned BootStatusOffset = 13 * 4;
localparam int unsigned BootFuseOffset = 14 * 4;
localparam int unsigned BootRepairOffset = 15 * 4;
localparam int unsigned BootCyclesOffset = 104 * 4;
localparam int unsigned BootRetired0Offset = 105 * 4;
localparam int unsigned BootRetired1Offset = 106 * 4;
localparam int unsigned RowMapOffset = 544 * 4;
localparam int BootPhaseClear = 0;
localparam int BootPhaseFuse = 1;
localparam int BootPhaseTest = 2;
localparam int BootPhaseAssign = 3;
localparam int BootPhaseDone = 4;
localparam int BootPhasePower = 5;
localparam int BootPowerCycles = 1024;
localparam int AlarmFuseBit = 7;
localparam int PhysWordsPerBank = 1088;
localparam int FuseTimeoutCycles = 256;
localparam int ClassFuse = 11;

// fuse records, programmed into the fuse macro model before reset is released
localparam int FuseKindBlank = 0;
localparam int FuseKindUnused = 1;
localparam int FuseKindMap = 2;
localparam int FuseKindBad = 3;
localparam int FuseErrCheck = 1;
localparam int FuseErrDuplicate = 2;
localparam int FuseErrTimeout = 3;

function automatic int fuse_word(int bank, int spare);
  return 2 * bank + spare;
endfunction

function automatic void fuse_map(int bank, int spare, int row);
  fuse.set_record(fuse_word(bank, spare), fuse.record(fuse_word(bank, spare), FuseKindMap, row));
endfunction

function automatic void fuse_mark_bad(int bank, int spare);
  fuse.set_record(fuse_word(bank, spare), fuse.record(fuse_word(bank, spare), FuseKindBad, 0));
endfunction

function automatic void fuse_unused(int bank, int spare);
  fuse.set_record(fuse_word(bank, spare), fuse.record(fuse_word(bank, spare), FuseKindUnused, 0));
endfunction

// a record of the given kind and row with check bit 7 + flip inverted
function automatic void fuse_bad_check(int bank, int spare, int kind, int row, int flip);
  logic [15:0] value;
  value = fuse.record(fuse_word(bank, spare), kind, row);
  value[7+flip] = !value[7+flip];
  fuse.set_record(fuse_word(bank, spare), value);
endfunction

// blank kind with a check that matches, so only the kind refuses it
function automatic void fuse_blank(int bank, int spare, int row);
  fuse.set_record(fuse_word(bank, spare), fuse.record(fuse_word(bank, spare), FuseKindBlank, row));
endfunction

function automatic void fuse_defaults();
  fuse.reset_records();
  fuse.mute = 1'b0;
  fuse.silent_from = -1;
  fuse.stray_acks = 1'b0;
  fuse.all_zero = 1'b0;
  fuse.stuck_bit = -1;
endfunction

// row-repair table entry as ROW_MAP shows it: row [4:0], source [5] (1 soft), valid [6], bad [7]
function automatic logic [7:0] row_entry(bit valid, bit bad, bit soft_source, int row);
  return {bad, valid, soft_source, 5'(row)};
endfunction

// expected outcome of the fuse load, from the words the macro model returns
typedef struct {
  logic [7:0] entry[NumBanks][2];
  int loaded;
  int refused;
  int words_read;
  bit timed_out;
} fuse_outcome_t;

function automatic void predict_fuse_load(output fuse_outcome_t outcome, input bit expect_reports);
  for (int bank = 0; bank < NumBanks; bank++) begin
    outcome.entry[bank][0] = '0;
    outcome.entry[bank][1] = '0;
  end
  outcome.loaded = 0;
  outcome.refused = 0;
  outcome.words_read = 0;
  outcome.timed_out = 1'b0;
  for (int word = 0; word < 2 * NumBanks; word++) begin
    logic [15:0] value;
    int bank = word / 2;
    int spare = word % 2;
    int kind;
    int row;
    if (fuse.mute || (fuse.silent_from >= 0 && word >= fuse.silent_from)) begin
      outcome.timed_out = 1'b1;
      if (expect_reports) begin
        pcs_model_expect_report(ClassFuse, bank, word, FuseErrTimeout);
      end
      break;
    end
    outcome.words_read++;
    value = fuse.fetch(word);
    kind = int'(value[1:0]);
    row = int'(value[6:2]);
    if (value !== fuse.record(word, kind, row) || kind == FuseKindBlank) begin
      outcome.refused++;
      if (expect_reports) begin
        pcs_model_expect_report(ClassFuse, bank, word, FuseErrCheck);
      end
    end else if (kind == FuseKindBad) begin
      outcome.entry[bank][spare] = row_entry(1'b0, 1'b1, 1'b0, 0);
      outcome.loaded++;
    end else if (kind == FuseKindMap) begin
      if (spare == 1 && outcome.entry[bank][0][6] && int'(outcome.entry[bank][0][4:0]) == row) begin
        outcome.refused++;
        if (expect_reports) begin
          pcs_model_expect_report(ClassFuse, bank, word, FuseErrDuplicate);
        end
      end else begin
        outcome.entry[bank][spare] = row_entry(1'b1, 1'b0, 1'b0, row);
        outcome.loaded++;
      end
    end
  end
endfunction

task automatic read_boot_status(output int phase, output bit test_run, output bit done);
  int unsigned data;
  rd(BootStatusOffset, data);
  phase = int'(data[2:0]);
  test_run = data[3];
  done = data[4];
  if (data[31:5] != 0) begin
    tb_error($sformatf("BOOT_STATUS 0x%08x has unused bits set", data));
  end
endtask

task automatic read_boot_fuse(output int loaded, output int refused);
  int unsigned data;
  rd(BootFuseOffset, data);
  loaded  = int'(data[7:0]);
  refused = int'(data[15:8]);
endtask

task automatic read_boot_repair(output int soft_rows, output int cam_banks, output int retired);
  int unsigned data;
  rd(BootRepairOffset, data);
  soft_rows = int'(data[7:0]);
  cam_banks = int'(data[15:8]);
  retired = int'(data[23:16]);
endtask

task automatic read_boot_cycles(output longint cycles);
  int unsigned data;
  rd(BootCyclesOffset, data);
  cycles = longint'(data);
endtask

task automatic read_boot_retired(output logic [63:0] retired);
  int unsigned low;
  int unsigned high;
  rd(BootRetired0Offset, low);
  rd(BootRetired1Offset, high);
  retired = {high, low};
endtask

task automatic read_row_map(input int bank, output logic [7:0] entry[2]);
  int unsigned data;
  rd(RowMapOffset + 4 * (bank / 2), data);
  entry[0] = data[16*(bank%2)+:8];
  entry[1] = data[16*(bank%2)+8+:8];
endtask

// every ROW_MAP entry against the expected table
task automatic check_row_map(input logic [7:0] expected[NumBanks][2], input string what);
  for (int bank = 0; bank < NumBanks; bank++) begin
    logic [7:0] entry[2];
    read_row_map(bank, entry);
    for (int spare = 0; spare < 2; spare++) begin
      if (entry[spare] !== expected[bank][spare]) begin
        tb_error($sformatf("%s: ROW_MAP bank %0d entry %0d is 0x%02x, expected 0x%02x", what, bank,
                           spare, entry[spare], expected[bank][spare]));
      end
    end
  end
endtask

// BOOT_FUSE, BOOT_STATUS after boot and BOOT_CYCLES against the boot_done_o rise
task automatic check_boot_registers(input int loaded, input int refused, input bit test_run,
                                    input string what);
  int phase;
  bit run;
  bit done;
  int seen_loaded;
  int seen_refused;
  longint cycles;
  read_boot_fuse(seen_loaded, seen_refused);
  if (seen_loaded != loaded || seen_refused != refused) begin
    tb_error($sformatf("%s: BOOT_FUSE shows %0d loaded, %0d refused, expected %0d and %0d", what,
                       seen_loaded, seen_refused, loaded, refused));
  end
  read_boot_status(phase, run, done);
  if (phase != BootPhaseDone || run != test_run || !done) begin
    tb_error($sformatf("%s: BOOT_STATUS phase %0d test_run %0d done %0d, expected %0d %0d 1", what,
                       phase, run, done, BootPhaseDone, test_run));
  end
  read_boot_cycles(cycles);
  $display("%s: BOOT_CYCLES %0d, boot_done_o rose %0d cycles after reset", what, cycles,
           boot_done_cycle - release_cycle);
  if (cycles != boot_done_cycle - release_cycle) begin
    tb_error($sformatf("%s: BOOT_CYCLES %0d, boot_done_o rose %0d cycles after reset", what, cycles,
                       boot_done_cycle - release_cycle));
  end
endtask

// BOOT_STATUS polled from reset release until it shows boot done
typedef struct {
  longint start;
  longint done;
  int phase;
  bit test_run;
  bit done_bit;
} boot_sample_t;
boot_sample_t boot_samples[$];

// gap: idle cycles between reads, so that other processes get the APB master
task automatic poll_boot_status(input int gap = 0);
  boot_samples.delete();
  forever begin
    boot_sample_t sample;
    sample.start = cycle;
    read_boot_status(sample.phase, sample.test_run, sample.done_bit);
    sample.done = apb.last_done;
    boot_samples.push_back(sample);
    if (sample.done_bit) begin
      break;
    end
    if (boot_done_cycle >= 0 && cycle > boot_done_cycle + 16 + gap) begin
      tb_error($sformatf("BOOT_STATUS.done still 0 at %0d, boot_done_o rose at %0d", cycle,
                         boot_done_cycle));
      break;
    end
    wait_cycles(gap);
  end
endtask

// order of the boot phases: the power phase keeps the next free code but runs first
function automatic int boot_phase_rank(int phase);
  case (phase)
    BootPhasePower: return 0;
    BootPhaseClear: return 1;
    BootPhaseFuse: return 2;
    BootPhaseTest: return 3;
    BootPhaseAssign: return 4;
    BootPhaseDone: return 5;
    default: return -1;
  endcase
endfunction

// last cycle of the boot power phase as the power controller model predicts it from the
// acknowledges, -1 while it lasts
function automatic longint boot_power_end();
  return power.phase_end;
endfunction

// phases in order, each seen where the fuse port says it must be, and the done bit with boot_done_o
task automatic check_boot_phases();
  longint power_end = boot_power_end();
  int last = BootPhasePower;
  bit fuse_seen = 1'b0;
  longint widest_gap = 0;
  string trail = "";
  if (boot_samples.size() == 0) begin
    tb_error("BOOT_STATUS never read during boot");
    return;
  end
  foreach (boot_samples[index]) begin
    boot_sample_t sample = boot_samples[index];
    if (index == 0 || sample.phase != last) begin
      trail = {trail, $sformatf(" %0d@%0d", sample.phase, sample.done - release_cycle)};
    end
    if (boot_phase_rank(sample.phase) < boot_phase_rank(last) || boot_phase_rank(sample.phase) < 0) begin
      tb_error($sformatf("BOOT_STATUS.phase %0d at %0d after phase %0d", sample.phase, sample.done,
                         last));
    end
    if (sample.phase != BootPhasePower && (power_end < 0 || sample.done < power_end - 4)) begin
      tb_error($sformatf("BOOT_STATUS shows phase %0d at %0d, the power phase ends at %0d",
                         sample.phase, sample.done, power_end));
    end
    if (sample.phase == BootPhasePower && power_end >= 0 && sample.start > power_end + 8) begin
      tb_error($sformatf("BOOT_STATUS shows the power phase at %0d, it ends at %0d", sample.done,
                         power_end));
    end
    if (sample.phase == BootPhaseTest && !boot_test) begin
      tb_error($sformatf("BOOT_STATUS shows the test phase at %0d with the strap low", sample.done));
    end
    if (sample.phase == BootPhaseClear && fuse.first_request >= 0 &&
        sample.done > fuse.first_request + 2) begin
      tb_error($sformatf("BOOT_STATUS shows the clear phase at %0d, fuse word 0 requested at %0d",
                         sample.done, fuse.first_request));
    end
    if (sample.phase == BootPhaseFuse) begin
      fuse_seen = 1'b1;
      if (sample.done < fuse.first_request - 2 || sample.start > fuse.load_end + 2) begin
        tb_error($sformatf(
                 "BOOT_STATUS shows the fuse phase at %0d, fuse requests from %0d to %0d",
                 sample.done,
                 fuse.first_request,
                 fuse.load_end
                 ));
      end
    end
    if (boot_phase_rank(sample.phase) > boot_phase_rank(BootPhaseFuse) &&
        sample.start < fuse.load_end - 2) begin
      tb_error($sformatf("BOOT_STATUS shows phase %0d at %0d, the fuse load ended at %0d",
                         sample.phase, sample.done, fuse.load_end));
    end
    if (sample.done_bit && (sample.phase != BootPhaseDone || boot_done_cycle < 0 ||
                            boot_done_cycle > sample.done)) begin
      tb_error($sformatf("BOOT_STATUS shows done in phase %0d at %0d, boot_done_o rose at %0d",
                         sample.phase, sample.done, boot_done_cycle));
    end
    if (!sample.done_bit && boot_done_cycle >= 0 && boot_done_cycle < sample.done - 2) begin
      tb_error($sformatf("BOOT_STATUS shows done 0 at %0d, boot_done_o rose at %0d", sample.done,
                         boot_done_cycle));
    end
    if (sample.test_run && !boot_test) begin
      tb_error($sformatf("BOOT_STATUS.test_run set at %0d with the strap low", sample.done));
    end
    if (index > 0 && sample.done - boot_samples[index-1].done > widest_gap) begin
      widest_gap = sample.done - boot_samples[index-1].done;
    end
    last = sample.phase;
  end
  $display("BOOT_STATUS phases (phase@cycles after reset):%s", trail);
  if (boot_samples[0].phase != BootPhasePower) begin
    tb_error($sformatf("BOOT_STATUS.phase %0d in the first cycles after reset",
                       boot_samples[0].phase));
  end
  // a fuse phase shorter than the polling gap may fall between two reads
  if (!fuse_seen && fuse.load_end - fuse.first_request >= widest_gap + 8) begin
    tb_error("BOOT_STATUS never showed the fuse phase");
  end
endtask

// the load starts after the power phase and the 1,088-cycle clear, reads the words in order and
// takes two cycles per word beyond the macro's latency
task automatic check_fuse_port(input fuse_outcome_t outcome);
  longint power_end = boot_power_end();
  if (power_end < 0 || fuse.first_request < power_end + PhysWordsPerBank - 4 ||
      fuse.first_request > power_end + PhysWordsPerBank + 16) begin
    tb_error($sformatf(
             "fuse word 0 requested %0d cycles after reset, the power phase ends %0d cycles after reset and the clear takes %0d",
             fuse.first_request - release_cycle,
             power_end - release_cycle,
             PhysWordsPerBank
             ));
  end
  if (fuse.reads.size() != outcome.words_read || fuse.timeouts != int'(outcome.timed_out)) begin
    tb_error($sformatf("%0d fuse words read and %0d timeouts, expected %0d and %0d",
                       fuse.reads.size(), fuse.timeouts, outcome.words_read, outcome.timed_out));
  end
  if (outcome.timed_out && fuse.timeout_addr != outcome.words_read) begin
    tb_error($sformatf("fuse timeout at word %0d, expected word %0d", fuse.timeout_addr,
                       outcome.words_read));
  end
  for (int index = 1; index < fuse.reads.size(); index++) begin
    if (fuse.reads[index].requested - fuse.reads[index-1].answered > 2) begin
      tb_error($sformatf("fuse word %0d requested %0d cycles after word %0d was answered",
                         fuse.reads[index].addr,
                         fuse.reads[index].requested - fuse.reads[index-1].answered,
                         fuse.reads[index-1].addr));
    end
  end
  $display("fuse load: words %0d to %0d cycles after reset, %0d read, %0d timeouts, latency %0d to %0d",
           fuse.first_request - release_cycle, fuse.load_end - release_cycle, fuse.reads.size(),
           fuse.timeouts, fuse.latency_low, fuse.latency_high);
endtask

// reset, boot with the programmed fuse block, and check the phases and the fuse port
task automatic boot_with_fuses(output fuse_outcome_t outcome);
  apply_reset(4);
  predict_fuse_load(outcome, 1'b1);
  poll_boot_status();
  wait_init();
  check_boot_phases();
  check_fuse_port(outcome);
endtask

// channel configuration through the shadow registers and a commit
task automatic configure_channels(input int unsigned enable_mask, input int length_code);
  for (int channel = 0; channel < NumChannels; channel++) begin
    wr(ch_cfg_reg(channel), cfg_value(enable_mask[channel], length_code));
  end
  wr(hdr("PCS_COMMIT_OFFSET"), (1 << NumChannels) - 1);
endtask

task automatic program_march(input int unsigned elements[$], input int background_mask);
  for (int index = 0; index < elements.size(); index++) begin
    wr(march_elem_reg(index), elements[index]);
    pcs_march_element(index, int'(elements[index]));
  end
  wr(hdr("PCS_MARCH_CTRL_OFFSET"), (elements.size() - 1) | (background_mask << hdr(
     "PCS_MARCH_CTRL_BG_MASK_SHIFT")));
  pcs_march_control(elements.size() - 1, background_mask);
endtask

// one element: up, write background then read it
task automatic program_short_march();
  int unsigned elements[$];
  elements.push_back(32'h0000_00a0);
  program_march(elements, 1);
endtask

// transparent program in the shadow registers, applied by the next commit
task automatic program_tte(input int unsigned elements[$], input int background_mask);
  for (int index = 0; index < elements.size(); index++) begin
    wr(hdr("PCS_TTE_ELEM_BASE") + index * hdr("PCS_TTE_ELEM_STRIDE"), elements[index]);
  end
  wr(hdr("PCS_TTE_CTRL_OFFSET"), (elements.size() - 1) | (background_mask << hdr(
     "PCS_TTE_CTRL_BG_MASK_SHIFT")));
endtask

// the default transparent program without its retention pause, over the given backgrounds
task automatic program_tte_pause_free(input int background_mask = 1);
  int unsigned elements[$] = '{32'h0000_0090, 32'h0000_0620, 32'h0000_0320, 32'h0000_0621,
                               32'h0000_0321, 32'h0000_0010};
  program_tte(elements, background_mask);
endtask

// the model checks both against the committed values
task automatic check_active_program();
  int unsigned data;
  rd(hdr("PCS_ACTIVE_MARCH_CTRL_OFFSET"), data);
  $display("ACTIVE_MARCH_CTRL 0x%08x", data);
  rd(hdr("PCS_ACTIVE_TEST_CTRL_OFFSET"), data);
  rd(hdr("PCS_STATUS_OFFSET"), data);
  rd(hdr("PCS_COMMIT_PENDING_OFFSET"), data);
endtask

task automatic begin_slots(input longint first, input int length, input bit aligned,
                           input int jitter = 0);
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.start_slots(channel, first + (aligned ? 0 : $urandom_range(length - 1)), length, jitter);
  end
endtask

// bank of the open slot of every channel, told to the model
task automatic observe_channels(output int bank[NumChannels]);
  int unsigned state;
  for (int channel = 0; channel < NumChannels; channel++) begin
    rd(ch_reg("STATE", channel), state);
    bank[channel] = get_field(state, "PCS_CH_STATE_HAS_BANK", 1) ?
        get_field(state, "PCS_CH_STATE_BANK") : -1;
    if (bank[channel] >= 0) begin
      pcs_model_slot_bank(channel, bank[channel]);
    end
  end
endtask

// end of traffic: a last boundary on every channel, then every packet
task automatic flush(input int unsigned channel_mask = '1, input longint idle_limit = 30000);
  longint final_start;
  longint idle_since;
  longint beats_seen;
  int bank[NumChannels];
  tdc.all_off();
  tdc.stop_slots();
  wait_cycles(2);
  final_start = cycle + 4;
  for (int channel = 0; channel < NumChannels; channel++) begin
    if (channel_mask[channel]) begin
      longint at;
      at = final_start;
      // late enough that the last readout has finished and the final slot gets its bank
      if (at < tdc.last_slot[channel] + 1500) begin
        at = tdc.last_slot[channel] + 1500;
      end
      tdc.schedule_slot(at, channel);
      if (at > final_start) begin
        final_start = at;
      end
    end
  end
  axis.always_ready();
  wait_until(final_start + 8);
  idle_since = cycle;
  beats_seen = axis.beats;
  while (pcs_model_outstanding() > 0 && cycle - idle_since < idle_limit) begin
    wait_cycles(64);
    if (axis.beats != beats_seen) begin
      beats_seen = axis.beats;
      idle_since = cycle;
    end
  end
  wait_cycles(200);
  observe_channels(bank);
  pcs_model_finalize();
endtask

// every per-channel counter against the model
task automatic check_counters(input bit print = 1'b1);
  string names[7] = '{
      "ACCEPTED",
      "REJ_NOSLOT",
      "REJ_DISABLED",
      "REJ_NOBANK",
      "REJ_RANGE",
      "POISON_HITS",
      "OVERRUNS"
  };
  for (int channel = 0; channel < NumChannels; channel++) begin
    longint value[7];
    for (int counter = 0; counter < 7; counter++) begin
      int unsigned data;
      longint expected;
      expected = pcs_model_expect(channel, counter);
      rd(ch_reg(names[counter], channel), data);
      value[counter] = data;
      if (longint'(data) != expected) begin
        tb_error(
            $sformatf(
            "channel %0d CH_%s is %0d, model expects %0d", channel, names[counter], data, expected
            ));
      end
    end
    if (print) begin
      $display(
          "channel %2d: offered %0d accepted %0d rejected noslot %0d disabled %0d nobank %0d range %0d, poisoned hits %0d, overruns %0d, slots %0d, packets %0d, dropped %0d, lost accept cycles %0d",
          channel, pcs_model_stat(channel, StatOffered), value[0], value[1], value[2], value[3],
          value[4], value[5], value[6], pcs_model_stat(channel, StatSlots), pcs_model_stat(
          channel, StatPackets), pcs_model_stat(channel, StatDropped), pcs_model_expect(
          channel, ModelAccepted) - value[0]);
    end
  end
endtask

// error class counters that the model predicts
task automatic check_class_counts(input int unsigned classes);
  for (int error_class = 0; error_class < 16; error_class++) begin
    int unsigned data;
    if (!classes[error_class]) begin
      continue;
    end
    rd(err_count_reg(error_class), data);
    if (longint'(data) != pcs_model_class_count(error_class)) begin
      tb_error($sformatf(
               "ERR_COUNT[%0d] is %0d, model expects %0d",
               error_class,
               data,
               pcs_model_class_count(
                   error_class
               )
               ));
    end
  end
endtask

task automatic check_zero_counts(input int unsigned classes);
  for (int error_class = 0; error_class < 16; error_class++) begin
    int unsigned data;
    if (classes[error_class]) begin
      rd(err_count_reg(error_class), data);
      if (data != 0) begin
        tb_error($sformatf("ERR_COUNT[%0d] is %0d, expected none", error_class, data));
      end
    end
  end
endtask

// bank roles and test engines, judged by the C model
import "DPI-C" function void pcs_model_bank_state(
  input int bank,
  input int value
);
import "DPI-C" function int pcs_model_roles_check(
  input longint first_cycle,
  input longint snapshot_cycle
);
import "DPI-C" function longint pcs_model_rotation_stat(input int which);
import "DPI-C" function longint pcs_model_rotation_start(
  input int bank,
  input int late
);
import "DPI-C" function int pcs_model_rotation_engine(input int bank);
import "DPI-C" function int pcs_model_bank_field(
  input int value,
  input int which
);
import "DPI-C" function int pcs_model_rotation_selftest();

localparam int RotSnapshots = 0;
localparam int RotTwoUnderTest = 1;
localparam int RotStartsEngine0 = 2;
localparam int RotStartsEngine1 = 3;
localparam int RotSkipped = 4;
localparam int RotLongestWait = 5;

function automatic bit under_test(int unsigned state);
  return pcs_model_bank_field(int'(state), 0) != 0;
endfunction

function automatic int test_engine(int unsigned state);
  return pcs_model_bank_field(int'(state), 1);
endfunction

// bank roles, sampled twice so that a change in the middle of a sweep is not judged
int role[NumBanks];
int owner[NumBanks];
int test_seq[NumBanks];
int first_test_seq[NumBanks];
bit seen_testing[NumBanks];
bit back_in_service[NumBanks];
bit seen_retired[NumBanks];
int exchanges_seen;
int exchanges_of[NumChannels];
int snapshots;
int unstable_snapshots;
bit sampler_on;

// with sample_power set, each sweep also reads BANK_POWER and hands it to the model
bit sample_power;

task automatic sample_roles(output bit stable);
  int unsigned first[NumBanks + 1];
  int unsigned second[NumBanks + 1];
  int unsigned power_first[NumBanks];
  int unsigned power_second[NumBanks];
  int accumulate[NumChannels];
  int owned[NumChannels];
  int count[5];
  int armed;
  int unsigned mask = 32'hffff_7fff;
  longint first_cycle = cycle;
  for (int pass = 0; pass < 2; pass++) begin
    for (int bank = 0; bank <= NumBanks; bank++) begin
      int unsigned data;
      rd(bank < NumBanks ? bank_state_reg(bank) : hdr("PCS_STATUS_OFFSET"), data);
      if (pass == 0) begin
        first[bank] = data;
      end else begin
        second[bank] = data;
      end
      if (sample_power && bank < NumBanks) begin
        rd(bank_power_reg(bank), data);
        if (pass == 0) begin
          power_first[bank] = data;
        end else begin
          power_second[bank] = data;
        end
      end
    end
  end
  stable = 1'b1;
  for (int bank = 0; bank < NumBanks; bank++) begin
    if ((first[bank] & mask) != (second[bank] & mask) ||
        (sample_power && power_first[bank] != power_second[bank])) begin
      stable = 1'b0;
    end
  end
  if ((first[NumBanks] & 32'h003f_ff00) != (second[NumBanks] & 32'h003f_ff00)) begin
    stable = 1'b0;
  end
  if (!stable) begin
    unstable_snapshots++;
    return;
  end
  snapshots++;
  for (int index = 0; index < 5; index++) begin
    count[index] = 0;
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    accumulate[channel] = 0;
    owned[channel] = 0;
  end
  armed = 0;
  for (int bank = 0; bank < NumBanks; bank++) begin
    int unsigned data;
    int bank_role;
    int bank_owner;
    int seq;
    data = second[bank];
    bank_role = get_field(data, "PCS_BANK_STATE_ROLE");
    bank_owner = get_field(data, "PCS_BANK_STATE_OWNER");
    seq = get_field(data, "PCS_BANK_STATE_TEST_SEQ");
    if (bank_role > 4) begin
      tb_error($sformatf("bank %0d has role code %0d", bank, bank_role));
      continue;
    end
    count[bank_role]++;
    if (bank_role <= 1) begin
      if (bank_owner >= NumChannels) begin
        tb_error($sformatf("bank %0d owned by channel %0d", bank, bank_owner));
      end else begin
        owned[bank_owner]++;
        accumulate[bank_owner] += bank_role == 0;
      end
    end
    if (get_field(data, "PCS_BANK_STATE_DRAINING", 1) && bank_role != 1) begin
      tb_error($sformatf("bank %0d draining in role %0d", bank, bank_role));
    end
    if (get_field(data, "PCS_BANK_STATE_QUEUED", 1) && bank_role != 1) begin
      tb_error($sformatf("bank %0d queued for readout in role %0d", bank, bank_role));
    end
    if (get_field(data, "PCS_BANK_STATE_ARMED", 1)) begin
      armed++;
      if (bank_role > 1) begin
        tb_error($sformatf("bank %0d armed in role %0d", bank, bank_role));
      end
    end
    if (bank_role == 2) begin
      seen_testing[bank] = 1'b1;
    end
    if (bank_role == 4) begin
      seen_retired[bank] = 1'b1;
    end
    if (bank_role <= 1 && (seen_testing[bank] || seq != first_test_seq[bank])) begin
      back_in_service[bank] = 1'b1;
    end
    if (bank_role != role[bank] && bank_role == 2 && role[bank] <= 1) begin
      exchanges_seen++;
      if (owner[bank] < NumChannels) begin
        exchanges_of[owner[bank]]++;
      end
    end
    role[bank] = bank_role;
    owner[bank] = bank_owner;
    test_seq[bank] = seq;
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    if (owned[channel] != 2) begin
      tb_error($sformatf("channel %0d owns %0d banks", channel, owned[channel]));
    end
    if (accumulate[channel] > 1) begin
      tb_error($sformatf("channel %0d has %0d accumulate banks", channel, accumulate[channel]));
    end
  end
  if (count[2] + count[3] + count[4] != NumSpares) begin
    tb_error($sformatf(
             "%0d banks testing, ready or retired, expected %0d",
             count[2] + count[3] + count[4],
             NumSpares
             ));
  end
  if (armed > 1) begin
    tb_error($sformatf("%0d banks armed", armed));
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    pcs_model_bank_state(bank, int'(second[bank]));
    if (sample_power) begin
      pcs_model_power_snapshot(bank, int'(power_second[bank]));
    end
  end
  void'(pcs_model_roles_check(first_cycle, cycle));
  if (get_field(
          second[NumBanks], "PCS_STATUS_READY"
      ) != count[3] || get_field(
          second[NumBanks], "PCS_STATUS_TESTING"
      ) != count[2] || get_field(
          second[NumBanks], "PCS_STATUS_RETIRED"
      ) != count[4]) begin
    tb_error($sformatf(
             "STATUS 0x%08x disagrees with BANK_STATE: %0d ready, %0d testing, %0d retired",
             second[NumBanks],
             count[3],
             count[2],
             count[4]
             ));
  end
endtask

task automatic init_roles();
  for (int bank = 0; bank < NumBanks; bank++) begin
    role[bank] = bank < 2 * NumChannels ? bank % 2 : 2;
    owner[bank] = bank < 2 * NumChannels ? bank / 2 : 0;
    test_seq[bank] = 0;
    first_test_seq[bank] = 0;
    seen_testing[bank] = bank >= 2 * NumChannels;
    back_in_service[bank] = 1'b0;
    seen_retired[bank] = 1'b0;
  end
endtask

task automatic check_initial_roles();
  for (int bank = 0; bank < NumBanks; bank++) begin
    int unsigned data;
    rd(bank_state_reg(bank), data);
    if (get_field(
            data, "PCS_BANK_STATE_ROLE"
        ) != (bank < 2 * NumChannels ? bank % 2 : 2) || (bank < 2 * NumChannels && get_field(
            data, "PCS_BANK_STATE_OWNER"
        ) != bank / 2)) begin
      tb_error($sformatf("bank %0d starts as 0x%08x, not in its initial role", bank, data));
    end
  end
endtask

// background role sampling until sampler_on clears
task automatic start_sampler(input int period);
  sampler_on = 1'b1;
  fork
    begin
      bit stable;
      while (sampler_on) begin
        sample_roles(stable);
        wait_cycles(period);
      end
    end
  join_none
endtask

task automatic stop_sampler();
  sampler_on = 1'b0;
  wait_cycles(4 * NumBanks + 16);
endtask

task automatic tests_done(output int done);
  int unsigned data;
  rd(hdr("PCS_ROT_STATUS_OFFSET"), data);
  done = get_field(data, "PCS_ROT_STATUS_TESTS_DONE");
endtask

// alarms
task automatic clear_alarms();
  wr(hdr("PCS_ALARM_STATUS_OFFSET"), 32'hffff_ffff);
  wr(hdr("PCS_IRQ_STATUS_OFFSET"), 32'hffff_ffff);
  wait_cycles(4);
  if (safety.shows_fault()) begin
    tb_error("fault_o still shows fault after the alarms were cleared");
  end
endtask

task automatic measure_alarm(input longint cause, input string what, input int limit,
                             output longint latency);
  longint seen = -1;
  for (int wait_count = 0; wait_count < 200 && seen < 0; wait_count++) begin
    seen = safety.fault_from(cause);
    if (seen < 0) begin
      wait_cycles(1);
    end
  end
  latency = seen < 0 ? -1 : seen - cause;
  $display("alarm latency, %s: %0d cycles (limit %0d)", what, latency, limit);
  if (seen < 0) begin
    tb_error($sformatf("%s: fault_o never showed the fault", what));
  end else if (latency > limit) begin
    tb_error($sformatf("%s: fault_o after %0d cycles, more than %0d", what, latency, limit));
  end
endtask

// every fifo entry against the reports the model expects
task automatic drain_fifo(output int popped, input bit expect_all = 1'b1);
  int unsigned head;
  int unsigned lost;
  popped = 0;
  rd(hdr("PCS_FIFO_LOST_OFFSET"), lost);
  if (model_verbose > 0) begin
    int unsigned status;
    rd(hdr("PCS_FIFO_STATUS_OFFSET"), status);
    $display("fifo before draining: FIFO_STATUS 0x%03x, FIFO_LOST %0d, %0d reports expected",
             status, lost, pcs_model_report_count());
    pcs_model_report_dump();
  end
  forever begin
    rd(hdr("PCS_FIFO_HEAD_OFFSET"), head);
    if (!get_field(head, "PCS_FIFO_HEAD_VALID", 1)) begin
      break;
    end
    popped++;
    if (model_verbose > 0) begin
      $display("fifo entry %0d: class %0d memory %0d word %0d syndrome 0x%02x", popped, get_field(
               head, "PCS_FIFO_HEAD_CLASS"), get_field(head, "PCS_FIFO_HEAD_MEMORY"), get_field(
               head, "PCS_FIFO_HEAD_ADDR"), get_field(head, "PCS_FIFO_HEAD_SYNDROME"));
    end
    if (!pcs_model_report_take(
            get_field(
                head, "PCS_FIFO_HEAD_CLASS"
            ),
            get_field(
                head, "PCS_FIFO_HEAD_MEMORY"
            ),
            get_field(
                head, "PCS_FIFO_HEAD_ADDR"
            ),
            get_field(
                head, "PCS_FIFO_HEAD_SYNDROME")
        )) begin
      tb_error($sformatf(
               "unexpected fifo report: class %0d memory %0d word %0d syndrome 0x%02x",
               get_field(
                   head, "PCS_FIFO_HEAD_CLASS"
               ),
               get_field(
                   head, "PCS_FIFO_HEAD_MEMORY"
               ),
               get_field(
                   head, "PCS_FIFO_HEAD_ADDR"
               ),
               get_field(
                   head, "PCS_FIFO_HEAD_SYNDROME"
               )
               ));
      pcs_model_report_dump();
    end
    wr(hdr("PCS_FIFO_POP_OFFSET"), 1);
    // the effect of a pop on FIFO_HEAD is checked on its own in ecc_errors
    wait_cycles(4);
    if (model_verbose > 0) begin
      int unsigned status;
      rd(hdr("PCS_FIFO_STATUS_OFFSET"), status);
      $display("fifo after pop %0d: FIFO_STATUS 0x%03x", popped, status);
    end
    if (popped > 64) begin
      tb_error("fifo does not empty");
      break;
    end
  end
  if (expect_all && pcs_model_report_count() != int'(lost)) begin
    tb_error(
        $sformatf(
        "%0d expected reports never reached the fifo, FIFO_LOST %0d", pcs_model_report_count(), lost
        ));
    pcs_model_report_dump();
  end
endtask

// reference store through REF_CMD
task automatic ref_write(input int addr, input longint data);
  wr(hdr("PCS_REF_ADDR_OFFSET"), addr);
  wr(hdr("PCS_REF_WDATA0_OFFSET"), data[31:0]);
  wr(hdr("PCS_REF_WDATA1_OFFSET"), data[47:32]);
  wr(hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_WRITE_SHIFT"));
endtask

task automatic ref_read(input int addr, output longint data, output int state, output int waits);
  int unsigned low;
  int unsigned high;
  int unsigned status;
  int unsigned rdata;
  bit slverr;
  wr(hdr("PCS_REF_ADDR_OFFSET"), addr);
  apb.transfer(1'b1, hdr("PCS_REF_CMD_OFFSET"), 1 << hdr("PCS_REF_CMD_READ_SHIFT"), 4'hf, rdata,
               slverr, waits);
  if (slverr) begin
    tb_error($sformatf("REF_CMD read of word %0d ended with pslverr", addr));
  end
  rd(hdr("PCS_REF_RDATA0_OFFSET"), low);
  rd(hdr("PCS_REF_RDATA1_OFFSET"), high);
  rd(hdr("PCS_REF_RSTATUS_OFFSET"), status);
  data  = {16'h0, high[15:0], low};
  state = get_field(status, "PCS_REF_RSTATUS_STATE");
endtask

// power gating
//
// registers: read_bank_power, read_pace, read_power_counts, read_active_power_ctrl, and
// commit_power (shadow writes and a commit, the values in force at the next boundary of the lowest
// channel of the mask) with wait_global_applied; wait_bank_power polls BANK_POWER over APB and
// wait_pin_power watches the pins without APB traffic.
// power controller model, per bank (-1 for every bank): power_defaults, power_latency (random
// range of both answers), power_answer_after (exact latency of the next rising or falling request's
// answer, also past the timeout), power_silent (never answer that edge until cleared),
// power_finish_after_reset, power_spurious_at and power_spurious_random (spontaneous acknowledge
// changes), power_high_at_reset; power_retention_flip and power_fault change a bank memory and
// tell the model; expect_power_error tells the model of a power report; sample_power adds
// BANK_POWER to the role sweeps. The monitor hands the pins to the model, which judges them once
// pcs_model_power_track(1) is called. boot_power_end and power.phase_dead give the boot power phase
// that the acknowledges call for.
// statistics since power_clear_stats: power.gatings, wakes, handshakes, cycles_requested,
// cycles_retained, cycles_powered_off, cycles_off() and off_fraction() per bank, and the edge log
// power.edges; power_report prints them.
localparam int unsigned PwrCtrlOffset = 'h080;
localparam int unsigned PwrPaceOffset = 'h084;
localparam int unsigned PwrTimeoutOffset = 'h088;
localparam int unsigned ActivePwrCtrlOffset = 'h08c;
localparam int unsigned PaceStatusOffset = 'h310;
localparam int unsigned PaceSlotOffset = 'h314;
localparam int unsigned PwrGatingsOffset = 'h320;
localparam int unsigned PwrWakesOffset = 'h324;
localparam int unsigned PwrWakeFailsOffset = 'h328;
localparam int unsigned PwrErrorsOffset = 'h32c;
localparam int unsigned BankPowerBase = 'h340;
localparam int unsigned StatusGlobalPendingBit = 2;
localparam int PwrGateSpares = 1;
localparam int PwrGateRetired = 2;
localparam int PwrCtrlReset = PwrGateRetired;
localparam int PwrTimeoutReset = 1024;
localparam int PwrTimeoutMin = 16;
localparam int PaceUnit = 1024;
localparam int PowerOn = 0;
localparam int PowerEntering = 1;
localparam int PowerOff = 2;
localparam int PowerLeaving = 3;
localparam int WantOn = 0;
localparam int WantRetain = 1;
localparam int WantOff = 2;
localparam int ClassPower = 12;
localparam int AlarmPowerBit = 8;
localparam int PowerErrTimeoutEnter = 1;
localparam int PowerErrTimeoutLeave = 2;
localparam int PowerErrRiseOn = 3;
localparam int PowerErrFallOff = 4;
localparam int PowerErrBoot = 5;
localparam int EdgeRise = 0;
localparam int EdgeFall = 1;
localparam int EveryBank = -1;

typedef struct {
  int state;
  bit retention;
  bit fault;
  bit suspect;
  bit chosen;
  bit waking;
  int want;
  int unsigned raw;
} bank_power_t;

function automatic int unsigned bank_power_reg(int bank);
  return BankPowerBase + 4 * bank;
endfunction

function automatic bank_power_t decode_bank_power(int unsigned data);
  bank_power_t value;
  value.raw = data;
  value.state = int'(data[1:0]);
  value.retention = data[2];
  value.fault = data[3];
  value.suspect = data[4];
  value.chosen = data[5];
  value.waking = data[6];
  value.want = int'(data[9:8]);
  return value;
endfunction

task automatic read_bank_power(input int bank, output bank_power_t value);
  int unsigned data;
  rd(bank_power_reg(bank), data);
  value = decode_bank_power(data);
  if (data[31:10] != 0 || data[7] || value.want == 3) begin
    tb_error($sformatf("BANK_POWER[%0d] 0x%08x has unused bits or codes set", bank, data));
  end
endtask

// pace in force and measured slot length, in cycles
task automatic read_pace(output longint pace, output longint slot, output bit measured);
  int unsigned data;
  rd(PaceStatusOffset, data);
  pace = longint'(data[25:0]);
  if (data[31:26] != 0) begin
    tb_error($sformatf("PACE_STATUS 0x%08x has unused bits set", data));
  end
  rd(PaceSlotOffset, data);
  slot = longint'(data[25:0]);
  measured = data[31];
  if (data[30:26] != 0) begin
    tb_error($sformatf("PACE_SLOT 0x%08x has unused bits set", data));
  end
endtask

task automatic read_power_counts(output int unsigned gatings, output int unsigned wakes,
                                 output int unsigned wake_fails, output int unsigned power_errors);
  rd(PwrGatingsOffset, gatings);
  rd(PwrWakesOffset, wakes);
  rd(PwrWakeFailsOffset, wake_fails);
  rd(PwrErrorsOffset, power_errors);
endtask

task automatic read_active_power_ctrl(output int unsigned value);
  rd(ActivePwrCtrlOffset, value);
endtask

// shadow values, then a commit of the channels of the mask
task automatic commit_power(input int unsigned ctrl, input int unsigned pace = 0,
                            input int unsigned timeout = PwrTimeoutReset,
                            input int unsigned channel_mask = (1 << NumChannels) - 1);
  wr(PwrCtrlOffset, ctrl);
  wr(PwrPaceOffset, pace);
  wr(PwrTimeoutOffset, timeout);
  wr(hdr("PCS_COMMIT_OFFSET"), channel_mask);
endtask

// STATUS.global_pending clears once a boundary of the committed mask has applied the values
task automatic wait_global_applied(input longint limit, output bit applied);
  longint deadline = cycle + limit;
  int unsigned data;
  applied = 1'b0;
  while (cycle < deadline) begin
    rd(hdr("PCS_STATUS_OFFSET"), data);
    if (!data[StatusGlobalPendingBit]) begin
      applied = 1'b1;
      return;
    end
    wait_cycles(16);
  end
  tb_error($sformatf("global commit still pending after %0d cycles", limit));
endtask

// BANK_POWER.state of a bank until it shows the state, polled every gap cycles
task automatic wait_bank_power(input int bank, input int state, input longint limit,
                               output bit reached, input int gap = 16);
  longint deadline = cycle + limit;
  bank_power_t value;
  reached = 1'b0;
  while (cycle < deadline) begin
    read_bank_power(bank, value);
    if (value.state == state) begin
      reached = 1'b1;
      return;
    end
    wait_cycles(gap);
  end
endtask

// the same at the pins: 0 on, 1 entering, 2 off, 3 leaving
task automatic wait_pin_power(input int bank, input int state, input longint limit,
                              output bit reached);
  longint deadline = cycle + limit;
  reached = 1'b0;
  while (cycle < deadline) begin
    if (power.pin_state(bank) == state) begin
      reached = 1'b1;
      return;
    end
    wait_cycles(1);
  end
endtask

function automatic void power_defaults();
  power.defaults();
endfunction

function automatic void power_latency(input int bank, input int low, input int high);
  for (int index = 0; index < NumBanks; index++) begin
    if (bank == EveryBank || bank == index) begin
      power.latency_min[index] = low;
      power.latency_max[index] = high;
    end
  end
endfunction

// the next request edge of that kind is answered exactly cycles cycles after the cycle in which
// the request changed
function automatic void power_answer_after(input int bank, input int edge_kind, input int cycles);
  for (int index = 0; index < NumBanks; index++) begin
    if (bank == EveryBank || bank == index) begin
      power.next_latency[index][edge_kind] = cycles;
    end
  end
endfunction

function automatic void power_silent(input int bank, input int edge_kind, input bit silent);
  for (int index = 0; index < NumBanks; index++) begin
    if (bank == EveryBank || bank == index) begin
      power.silent[index][edge_kind] = silent;
    end
  end
endfunction

// a handshake cut by reset before its acknowledge rose is finished: the acknowledge rises after
// its latency and falls after another one
function automatic void power_finish_after_reset(input int bank, input bit finish);
  for (int index = 0; index < NumBanks; index++) begin
    if (bank == EveryBank || bank == index) begin
      power.finish_after_reset[index] = finish;
    end
  end
endfunction

// spontaneous acknowledge change at cycle at (a rise on a bank that is on, a fall on one that is
// off), undone after hold cycles, never when hold is negative
function automatic void power_spurious_at(input int bank, input longint at, input int hold);
  power.plan_spurious(bank, at, hold);
endfunction

// the same at random: about once per interval cycles while the bank is on or off, 0 for never
function automatic void power_spurious_random(input int bank, input int interval,
                                              input int hold_min, input int hold_max);
  for (int index = 0; index < NumBanks; index++) begin
    if (bank == EveryBank || bank == index) begin
      power.spurious_interval[index] = interval;
      power.spurious_hold_min[index] = hold_min;
      power.spurious_hold_max[index] = hold_max;
    end
  end
endfunction

// at the next reset the acknowledge rises, the bank loses power, and it comes back hold cycles
// later (0 for the usual latency)
function automatic void power_high_at_reset(input int bank, input int hold);
  for (int index = 0; index < NumBanks; index++) begin
    if (bank == EveryBank || bank == index) begin
      power.high_at_reset[index] = hold;
    end
  end
endfunction

// bits of physical word addr that flip during the bank's next retention, in the memory and the
// model's prediction of the wake check
function automatic void power_retention_flip(input int bank, input int addr, input longint mask);
  pcs_sram_fault_pkg::sram_add_retention_flip(pcs_pkg::mem_id_t'(bank), addr,
                                              pcs_sram_fault_pkg::sram_word_t'(mask));
  if (!pcs_model_power_retention_flip(bank, addr, mask)) begin
    tb_error($sformatf("model refused a retention flip of bank %0d word %0d", bank, addr));
  end
endfunction

// a fault added after boot, in the memory and the model's prediction of the wake checks
function automatic void power_fault(input int bank, input pcs_sram_fault_pkg::sram_fault_t fault);
  if (!pcs_sram_fault_pkg::sram_add_fault(pcs_pkg::mem_id_t'(bank), fault)) begin
    tb_error($sformatf("bank %0d refused %s", bank, pcs_sram_fault_pkg::sram_describe(fault)));
  end
  if (!pcs_model_power_fault(
          bank,
          int'(fault.kind),
          int'(fault.addr),
          int'(fault.bit_index),
          int'(fault.partner_addr),
          int'(fault.partner_bit),
          int'(fault.trigger),
          int'(fault.value),
          longint'(fault.cycles)
      )) begin
    tb_error($sformatf(
             "model refused %s in bank %0d", pcs_sram_fault_pkg::sram_describe(fault), bank));
  end
endfunction

// a power error report that the logger must show: memory = bank, address 0, syndrome = reason
function automatic void expect_power_error(input int bank, input int reason);
  pcs_model_expect_report(ClassPower, bank, 0, reason);
endfunction

function automatic void power_clear_stats();
  power.clear_stats();
endfunction

task automatic power_report(input string what);
  for (int bank = 0; bank < NumBanks; bank++) begin
    if (power.gatings[bank] != 0 || power.ack_rises[bank] != 0) begin
      $display(
          "%s: bank %2d: %0d gatings, %0d wakes, %0d handshakes, %0d spurious, off %.3f of %0d cycles (%0d retained, %0d powered off), latency %0d to %0d",
          what, bank, power.gatings[bank], power.wakes[bank], power.handshakes[bank],
          power.spurious_toggles[bank], power.off_fraction(bank), cycle - power.stats_from,
          power.cycles_retained[bank], power.cycles_powered_off[bank], power.latency_low[bank],
          power.latency_high[bank]);
    end
  end
endtask

// end of every test
task automatic end_test();
  int model_errors;
  if (finished) begin
    return;
  end
  finished = 1'b1;
  power.drain_memory_errors();
  model_errors = pcs_model_errors();
  $display("simulated %0d cycles, %0d packets, %0d beats, %0d APB transfers (longest wait %0d)",
           cycle, axis.packets, axis.beats, apb.transfers, apb.max_waits);
  if (errors == 0 && model_errors == 0) begin
    $display("PASS %s", run_name);
    $finish;
  end else begin
    $display("FAIL %s: %s (%0d testbench errors, %0d model errors)", run_name,
             errors != 0 ? first_error : pcs_model_first_error(), errors, model_errors);
    $fatal(1, "test failed");
  end
endtask
