// boot outcome from the C model
import "DPI-C" function void pcs_boot_strap(input int boot_test);
import "DPI-C" function void pcs_boot_fuse(
  input int word,
  input int data,
  input int latency
);
import "DPI-C" function int pcs_boot_fault(
  input int bank,
  input int kind,
  input int addr,
  input int bit_index,
  input int partner_addr,
  input int partner_bit,
  input int trigger,
  input int value,
  input longint cycles
);
import "DPI-C" function void pcs_boot_clear_faults();
import "DPI-C" function int pcs_boot_predict();
import "DPI-C" function int pcs_boot_value(input int which);
import "DPI-C" function int pcs_boot_entry(
  input int bank,
  input int spare
);
import "DPI-C" function int pcs_boot_row_map(input int index);
import "DPI-C" function int pcs_boot_retired(input int bank);
import "DPI-C" function int pcs_boot_role(input int bank);
import "DPI-C" function int pcs_boot_owner(input int bank);
import "DPI-C" function int pcs_boot_live(input int channel);
import "DPI-C" function int pcs_boot_cam(input int index);
import "DPI-C" function longint pcs_boot_verdict(
  input int index,
  input int field
);
import "DPI-C" function longint pcs_boot_cycles_estimate(input longint ref_words);
import "DPI-C" function longint pcs_boot_cycles_tolerance();
import "DPI-C" function void pcs_boot_expect_reports();
import "DPI-C" function void pcs_boot_print();
import "DPI-C" function int pcs_model_boot_check();
import "DPI-C" function longint pcs_model_boot_cycles();
import "DPI-C" function void pcs_march_row_entry(
  input int spare,
  input int entry
);
import "DPI-C" function void pcs_march_cam_word(
  input int word,
  input int present
);
import "DPI-C" function void pcs_march_clear_repairs();
import "DPI-C" function int pcs_march_run_mode(
  input int boot,
  input int spare_rows
);
import "DPI-C" function int pcs_march_fail_row(input int row);
import "DPI-C" function int pcs_march_fail_total();
import "DPI-C" function int pcs_march_fail_word(input int index);

// model selectors, as in the model's header
localparam int BootFuseLoaded = 0;
localparam int BootFuseRefused = 1;
localparam int BootFuseErrors = 2;
localparam int BootSoftRows = 3;
localparam int BootCamBanks = 4;
localparam int BootRetiredBanks = 5;
localparam int BootTests = 6;
localparam int BootRetests = 7;
localparam int BootMarchFails = 8;
localparam int BootNoSpare = 9;
localparam int BootLive = 10;
localparam int BootPassing = 11;
localparam int BootCamUsed = 12;
localparam int BootAlarms = 13;
localparam int BootTestRun = 14;
localparam int BootStatusReg = 15;
localparam int BootFuseReg = 16;
localparam int BootRepairReg = 17;
localparam int BootRetired0Reg = 18;
localparam int BootRetired1Reg = 19;
localparam int BootAmbiguous = 20;
localparam int BootUndefined = 21;
localparam int BootFuseSilent = -1;
localparam int BootVerdictBank = 0;
localparam int BootVerdictEngine = 1;
localparam int BootVerdictStage = 2;
localparam int BootVerdictCycle = 3;
localparam int SpareRowBase = 32;
localparam int MarchRowStuck = 9;
localparam int MarchRowUnwritable = 10;

// the model's copy of the fuse block and the strap, taken from the macro model when each boot
// starts and again when it ends; then the boot time is judged against the model
bit boot_model_synced;
bit boot_model_checked;

// strap value of the boot for the model when a test moves boot_test during boot, -1 otherwise
int model_strap = -1;

function automatic void boot_model_sync();
  pcs_boot_strap(model_strap >= 0 ? model_strap : int'(boot_test));
  for (int word = 0; word < 2 * NumBanks; word++) begin
    if (fuse.mute || (fuse.silent_from >= 0 && word >= fuse.silent_from)) begin
      pcs_boot_fuse(word, 0, BootFuseSilent);
    end else begin
      pcs_boot_fuse(word, int'(fuse.fetch(word)), fuse.latency_max);
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    boot_model_synced  = 1'b0;
    boot_model_checked = 1'b0;
  end else begin
    if (!boot_model_synced) begin
      boot_model_sync();
      boot_model_synced = 1'b1;
    end
    if (!boot_model_checked && boot_done_cycle >= 0 && cycle > boot_done_cycle) begin
      boot_model_sync();
      void'(pcs_model_boot_check());
      boot_model_checked = 1'b1;
    end
  end
end

// a fault in a bank's memory model and in the model's fault map
function automatic void boot_fault(int bank, pcs_sram_fault_pkg::sram_fault_t fault);
  if (!pcs_sram_fault_pkg::sram_add_fault(bank, fault)) begin
    tb_error($sformatf("bank %0d refused %s", bank, pcs_sram_fault_pkg::sram_describe(fault)));
  end
  if (!pcs_boot_fault(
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

function automatic void boot_row_stuck(int bank, int row, bit value);
  boot_fault(bank, pcs_sram_fault_pkg::sram_row_fault(pcs_sram_fault_pkg::FaultRowStuck, row, value
             ));
endfunction

function automatic void boot_row_unwritable(int bank, int row);
  boot_fault(bank, pcs_sram_fault_pkg::sram_row_fault(
             pcs_sram_fault_pkg::FaultRowUnwritable, row, 1'b0));
endfunction

function automatic void boot_word_stuck(int bank, int addr, int bit_index, bit value);
  pcs_sram_fault_pkg::sram_fault_t fault;
  fault = pcs_sram_fault_pkg::sram_fault(pcs_sram_fault_pkg::FaultStuckAt, addr, bit_index);
  fault.value = value;
  boot_fault(bank, fault);
endfunction

// reset with the strap, then boot to its end
task automatic boot_with_strap(input bit strap, input string what);
  longint estimate;
  boot_test = strap;
  apply_reset(4);
  @(negedge clk);
  estimate = pcs_boot_cycles_estimate(RefWords);
  $display("%s: boot with the strap %s, the model expects about %0d cycles", what,
           strap ? "high" : "low", estimate);
  pcs_boot_print();
  wait_init(strap ? estimate + pcs_boot_cycles_tolerance() : -1);
endtask

// role of every bank, sampled twice until two sweeps agree
task automatic stable_bank_states(output int unsigned states[NumBanks]);
  int unsigned again[NumBanks];
  bit same;
  for (int attempt = 0; attempt < 8; attempt++) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      rd(bank_state_reg(bank), states[bank]);
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      rd(bank_state_reg(bank), again[bank]);
    end
    same = 1'b1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      same &= (states[bank] & 32'h0000_00f7) == (again[bank] & 32'h0000_00f7);
    end
    if (same) begin
      return;
    end
  end
  tb_error("BANK_STATE never stable over two sweeps");
endtask

// roles once rotation has settled after boot: the ready spares left by the boot test are exchanged
// at once, in bank order, for the lowest banks in service, which all have the same test age
function automatic void settled_roles(output int expected_role[NumBanks],
                                      output int expected_owner[NumBanks]);
  int in_service[$];
  int ready[$];
  for (int bank = 0; bank < NumBanks; bank++) begin
    expected_role[bank]  = pcs_boot_role(bank);
    expected_owner[bank] = pcs_boot_owner(bank);
    if (expected_role[bank] <= 1) begin
      in_service.push_back(bank);
    end else if (expected_role[bank] == 3) begin
      ready.push_back(bank);
    end
  end
  foreach (ready[index]) begin
    if (index < in_service.size()) begin
      int out = in_service[index];
      expected_role[ready[index]] = expected_role[out];
      expected_owner[ready[index]] = expected_owner[out];
      expected_role[out] = 2;
      expected_owner[out] = 0;
    end
  end
endfunction

// boot registers, table, retirements, alarms, CAM and roles against the model; registers_only
// leaves out what rotation changes after boot
task automatic check_boot_outcome(input string what, input bit settled = 1'b1,
                                  input bit registers_only = 1'b0);
  int unsigned data;
  int unsigned states[NumBanks];
  int expected_role[NumBanks];
  int expected_owner[NumBanks];
  int owned[NumChannels];
  int entries[$];
  int expected_cam[$];
  int free;
  bit same_cam;
  longint cycles;

  if (!pcs_boot_predict()) begin
    tb_error($sformatf("%s: the model cannot predict this boot", what));
  end
  if (pcs_boot_value(BootAmbiguous) != 0) begin
    tb_error($sformatf("%s: failing verdicts too close together for one expected outcome", what));
  end
  rd(BootStatusOffset, data);
  if (data != pcs_boot_value(BootStatusReg)) begin
    tb_error($sformatf(
             "%s: BOOT_STATUS 0x%08x, model 0x%08x", what, data, pcs_boot_value(BootStatusReg)));
  end
  rd(BootFuseOffset, data);
  $display("%s: BOOT_FUSE 0x%08x (model 0x%08x)", what, data, pcs_boot_value(BootFuseReg));
  if (data != pcs_boot_value(BootFuseReg)) begin
    tb_error($sformatf("%s: BOOT_FUSE 0x%08x, model 0x%08x", what, data, pcs_boot_value(BootFuseReg)
             ));
  end
  rd(BootRepairOffset, data);
  $display("%s: BOOT_REPAIR 0x%08x (model 0x%08x)", what, data, pcs_boot_value(BootRepairReg));
  if (data != pcs_boot_value(BootRepairReg)) begin
    tb_error($sformatf(
             "%s: BOOT_REPAIR 0x%08x, model 0x%08x", what, data, pcs_boot_value(BootRepairReg)));
  end
  rd(BootCyclesOffset, data);
  cycles = longint'(data);
  $display("%s: BOOT_CYCLES %0d, boot_done_o rose %0d cycles after reset, model about %0d +- %0d",
           what, cycles, boot_done_cycle - release_cycle, pcs_boot_cycles_estimate(RefWords),
           pcs_boot_cycles_tolerance());
  if (cycles != pcs_model_boot_cycles()) begin
    tb_error($sformatf(
             "%s: BOOT_CYCLES %0d, boot_done_o rose %0d cycles after reset",
             what,
             cycles,
             pcs_model_boot_cycles()
             ));
  end
  rd(BootRetired0Offset, data);
  if (data != pcs_boot_value(BootRetired0Reg)) begin
    tb_error($sformatf(
             "%s: BOOT_RETIRED0 0x%08x, model 0x%08x", what, data, pcs_boot_value(BootRetired0Reg)
             ));
  end
  for (int index = 0; 2 * index < NumBanks; index++) begin
    rd(RowMapOffset + 4 * index, data);
    if (data != pcs_boot_row_map(index) || pcs_boot_row_map(index) != 0) begin
      $display("%s: ROW_MAP[%0d] 0x%08x (model 0x%08x)", what, index, data, pcs_boot_row_map(index
               ));
    end
    if (data != pcs_boot_row_map(index)) begin
      tb_error($sformatf(
               "%s: ROW_MAP[%0d] 0x%08x, model 0x%08x", what, index, data, pcs_boot_row_map(index)
               ));
    end
  end

  if (registers_only) begin
    return;
  end

  // alarms raised by boot alone
  rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
  $display("%s: ALARM_STATUS 0x%02x (model 0x%02x)", what, data, pcs_boot_value(BootAlarms));
  if (data != pcs_boot_value(BootAlarms)) begin
    tb_error($sformatf(
             "%s: ALARM_STATUS 0x%02x, model 0x%02x", what, data, pcs_boot_value(BootAlarms)));
  end
  if (safety.shows_fault() != (pcs_boot_value(BootAlarms) != 0)) begin
    tb_error($sformatf(
             "%s: fault_o %s with ALARM_STATUS 0x%02x",
             what,
             safety.shows_fault() ? "shows fault" : "shows no fault",
             data
             ));
  end
  rd(hdr("PCS_STATUS_OFFSET"), data);
  if (get_field(data, "PCS_STATUS_RETIRED") != pcs_boot_value(BootRetiredBanks)) begin
    tb_error($sformatf(
             "%s: STATUS shows %0d retired banks, model %0d",
             what,
             get_field(
                 data, "PCS_STATUS_RETIRED"
             ),
             pcs_boot_value(
                 BootRetiredBanks
             )
             ));
  end

  // CAM entries left by boot, as a set
  for (int index = 0; pcs_boot_cam(index) >= 0; index++) begin
    expected_cam.push_back(pcs_boot_cam(index));
  end
  read_cam(entries, free);
  entries.sort();
  expected_cam.sort();
  same_cam = entries.size() == expected_cam.size();
  foreach (entries[index]) begin
    if (same_cam) begin
      same_cam = entries[index] == expected_cam[index];
    end
  end
  if (!same_cam) begin
    tb_error($sformatf(
             "%s: CAM holds %0d entries, model %0d", what, entries.size(), expected_cam.size()));
    foreach (entries[index]) begin
      $display("%s:   CAM bank %0d word %0d", what, entries[index] / 1024, entries[index] % 1024);
    end
  end

  // roles: retired and live channels exactly, and the assignment once the ready spares are in
  stable_bank_states(states);
  if (settled) begin
    settled_roles(expected_role, expected_owner);
  end else begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      expected_role[bank]  = pcs_boot_role(bank);
      expected_owner[bank] = pcs_boot_owner(bank);
    end
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    owned[channel] = 0;
  end
  for (int bank = 0; bank < NumBanks; bank++) begin
    int role_now = get_field(states[bank], "PCS_BANK_STATE_ROLE");
    int owner_now = get_field(states[bank], "PCS_BANK_STATE_OWNER");
    if (role_now <= 1 && owner_now < NumChannels) begin
      owned[owner_now]++;
    end
    if (role_now != expected_role[bank] ||
        (role_now <= 1 && owner_now != expected_owner[bank])) begin
      tb_error($sformatf(
               "%s: bank %0d has role %0d owner %0d, expected role %0d owner %0d",
               what,
               bank,
               role_now,
               owner_now,
               expected_role[bank],
               expected_owner[bank]
               ));
    end
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    if (owned[channel] != (pcs_boot_live(channel) ? 2 : 0)) begin
      tb_error($sformatf(
               "%s: channel %0d owns %0d banks, the model gives it %0d",
               what,
               channel,
               owned[channel],
               pcs_boot_live(
                   channel
               ) ? 2 : 0
               ));
    end
  end
endtask

// traffic on every channel for a while, then every packet and counter against the model
task automatic boot_traffic(input longint cycles_of_traffic, input int peak[NumChannels]);
  int popped;
  configure_channels('1, hdr("PCS_LENGTH_4096"));
  for (int channel = 0; channel < NumChannels; channel++) begin
    tdc.bin_limit[channel]   = 4096;
    tdc.burst_min[channel]   = 1;
    tdc.burst_max[channel]   = 8;
    tdc.peak_word[channel]   = peak[channel];
    tdc.peak_spread[channel] = 16;
    tdc.set_mode(channel, ModeBurst, 400);
  end
  begin_slots(cycle + 20, 8000, 1'b0, 200);
  axis.always_ready();
  wait_cycles(cycles_of_traffic);
  flush();
  check_counters();
endtask

// a physical row of a bank that no access may reach from now on
task automatic watch_row(input int bank, input int row, inout int watches[$]);
  int column = $urandom_range(31);
  watches.push_back(watch_word(bank, 32 * row + column, cycle, 1'b0));
  watches.push_back(watch_word(bank, 32 * row + column, cycle, 1'b1));
endtask

task automatic check_unreached(input int watches[$], input string what);
  foreach (watches[index]) begin
    longint hit = watch_result(watches[index]);
    if (hit >= 0) begin
      tb_error($sformatf("%s: accessed at %0d", what, hit));
    end
  end
endtask

// directed events on every word of a row, one every spacing cycles, in the background
task automatic row_hits(input int channel, input int row, input int count, input int spacing);
  fork
    begin
      for (int index = 0; index < count; index++) begin
        tdc.schedule_event(cycle + 2, channel, 4 * (32 * row + index % 32) + (index / 32) % 4);
        wait_cycles(spacing);
      end
    end
  join_none
endtask
