module tb_power #(
    parameter int NumBanks = 10
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [NumBanks-1:0] req,
    input  logic [NumBanks-1:0] ret,
    output logic [NumBanks-1:0] ack
);
  import tb_pkg::*;
  import pcs_sram_fault_pkg::*;

  // controller state of one bank
  typedef enum int {
    CtrlOn,
    CtrlEntering,
    CtrlOff,
    CtrlLeaving,
    CtrlLost,
    CtrlStray
  } ctrl_e;

  // request edges by kind
  localparam int EdgeRise = 0;
  localparam int EdgeFall = 1;

  // edge log kinds
  localparam int LogRequest = 0;
  localparam int LogAcknowledge = 1;

  typedef struct {
    longint at;
    int bank;
    int kind;
    bit value;
    bit spurious;
  } power_edge_t;

  typedef struct {
    int bank;
    longint at;
    int hold;
  } spurious_t;

  // behaviour, per bank
  int latency_min[NumBanks];
  int latency_max[NumBanks];
  int next_latency[NumBanks][2];
  bit silent[NumBanks][2];
  bit finish_after_reset[NumBanks];
  int high_at_reset[NumBanks];
  int spurious_interval[NumBanks];
  int spurious_hold_min[NumBanks];
  int spurious_hold_max[NumBanks];
  spurious_t spurious_plan[$];
  bit quiet;
  longint unsigned random_state;

  // controller state, per bank
  ctrl_e state[NumBanks];
  int countdown[NumBanks];
  int hold_left[NumBanks];
  bit mode[NumBanks];
  bit ack_spurious[NumBanks];
  bit drive_busy[NumBanks];
  bit late[NumBanks];

  // pins as sampled at the last edges: index 0 is the last edge
  logic req_last[NumBanks];
  logic ret_last[NumBanks];
  logic ack_seen[NumBanks][4];
  logic rst_last;
  bit reset_seen;
  int reset_run;

  // statistics since stats_from
  longint stats_from;
  longint cycles_requested[NumBanks];
  longint cycles_retained[NumBanks];
  longint cycles_powered_off[NumBanks];
  longint cycles_lost[NumBanks];
  int gatings[NumBanks];
  int wakes[NumBanks];
  int handshakes[NumBanks];
  int ack_rises[NumBanks];
  int ack_falls[NumBanks];
  int spurious_toggles[NumBanks];
  int aborted[NumBanks];
  int finished_late[NumBanks];
  int latency_low[NumBanks];
  int latency_high[NumBanks];
  longint last_request_edge[NumBanks];
  longint last_ack_edge[NumBanks];
  longint last_ack_high[NumBanks];
  int violations;
  power_edge_t edges[$];

  // boot power phase as the block must see it through its synchronizers
  localparam int PhaseCycles = 1024;
  longint phase_start;
  longint phase_end;
  logic [63:0] phase_dead;
  int phase_high_run[NumBanks];
  int phase_rises[NumBanks];
  bit phase_sync[NumBanks];
  int phase_low_run[NumBanks];
  bit in_phase;

  function automatic longint unsigned next_random();
    longint unsigned value;
    value = random_state;
    value = value ^ (value >> 12);
    value = value ^ (value << 25);
    value = value ^ (value >> 27);
    random_state = value;
    return value * 64'h2545f4914f6cdd1d;
  endfunction

  function automatic int draw(int low, int high);
    if (high <= low) begin
      return low;
    end
    return low + int'(next_random() % longint'(high - low + 1));
  endfunction

  function automatic void violation(string text);
    violations++;
    if (!quiet) begin
      tb_error(text);
    end
  endfunction

  function automatic void log_edge(int bank, int kind, bit value, bit spurious, longint at);
    power_edge_t entry;
    entry.at = at;
    entry.bank = bank;
    entry.kind = kind;
    entry.value = value;
    entry.spurious = spurious;
    edges.push_back(entry);
  endfunction

  function automatic bit bank_memory(int bank);
    return sram_exists(pcs_pkg::mem_id_t'(bank));
  endfunction

  function automatic void memory_power(int bank, sram_power_e power);
    if (bank_memory(bank)) begin
      sram_set_power(pcs_pkg::mem_id_t'(bank), power);
    end
  endfunction

  // configuration

  function automatic void defaults();
    int low = 4;
    int high = 200;
    void'($value$plusargs("power_latency_min=%d", low));
    void'($value$plusargs("power_latency_max=%d", high));
    for (int bank = 0; bank < NumBanks; bank++) begin
      latency_min[bank] = low;
      latency_max[bank] = high;
      next_latency[bank][EdgeRise] = -1;
      next_latency[bank][EdgeFall] = -1;
      silent[bank][EdgeRise] = 1'b0;
      silent[bank][EdgeFall] = 1'b0;
      finish_after_reset[bank] = 1'b0;
      high_at_reset[bank] = -1;
      spurious_interval[bank] = 0;
      spurious_hold_min[bank] = 20;
      spurious_hold_max[bank] = 200;
    end
    spurious_plan.delete();
  endfunction

  function automatic void clear_stats();
    stats_from = cycle;
    for (int bank = 0; bank < NumBanks; bank++) begin
      cycles_requested[bank] = 0;
      cycles_retained[bank] = 0;
      cycles_powered_off[bank] = 0;
      cycles_lost[bank] = 0;
      gatings[bank] = 0;
      wakes[bank] = 0;
      handshakes[bank] = 0;
      ack_rises[bank] = 0;
      ack_falls[bank] = 0;
      spurious_toggles[bank] = 0;
      aborted[bank] = 0;
      finished_late[bank] = 0;
      latency_low[bank] = -1;
      latency_high[bank] = -1;
    end
    edges.delete();
  endfunction

  // a spurious change of the acknowledge at cycle at, undone after hold cycles (never when hold is
  // negative): a rise while the bank is on, a fall while it is off; a bank in the middle of a
  // handshake takes it once the handshake is over
  function automatic void plan_spurious(int bank, longint at, int hold);
    spurious_t entry;
    entry.bank = bank;
    entry.at   = at;
    entry.hold = hold;
    spurious_plan.push_back(entry);
  endfunction

  function automatic longint cycles_off(int bank);
    return cycles_retained[bank] + cycles_powered_off[bank];
  endfunction

  function automatic real off_fraction(int bank);
    if (cycle <= stats_from) begin
      return 0.0;
    end
    return real'(cycles_off(bank)) / real'(cycle - stats_from);
  endfunction

  // state at the pins: 0 on, 1 entering, 2 off, 3 leaving
  function automatic int pin_state(int bank);
    return (req[bank] === 1'b1) ? ((ack[bank] === 1'b1) ? 2 : 1) : ((ack[bank] === 1'b1) ? 3 : 0);
  endfunction

  // first cycle from which the block can have seen every acknowledge low since the last reset,
  // leaving out the banks of the mask
  function automatic longint settled_from(longint reset_end, logic [63:0] exclude = '0);
    longint settled = reset_end;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (exclude[bank]) begin
        continue;
      end
      if (ack[bank] === 1'b1) begin
        return -1;
      end
      if (last_ack_high[bank] >= 0 && last_ack_high[bank] + 3 > settled) begin
        settled = last_ack_high[bank] + 3;
      end
    end
    return settled;
  endfunction

  // one cycle of the boot power phase: it ends once every bank that has not failed has shown its
  // acknowledge low for 1,024 cycles in a row; a bank that shows it high that long, or rises twice,
  // did not come up and no longer counts
  function automatic void phase_step(bit in_reset, bit was_reset);
    bit settled;
    if (in_reset) begin
      in_phase = 1'b0;
      phase_start = -1;
      phase_end = -1;
      phase_dead = '0;
      return;
    end
    if (was_reset) begin
      in_phase = 1'b1;
      phase_start = cycle;
      for (int bank = 0; bank < NumBanks; bank++) begin
        phase_high_run[bank] = 0;
        phase_low_run[bank] = 0;
        phase_rises[bank] = 0;
        phase_sync[bank] = 1'b0;
      end
    end
    if (!in_phase) begin
      return;
    end
    settled = 1'b1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      bit seen;
      if (phase_dead[bank]) begin
        continue;
      end
      seen = ack_seen[bank][1] === 1'b1;
      if (seen && !phase_sync[bank]) begin
        phase_rises[bank]++;
      end
      phase_high_run[bank] = seen ? phase_high_run[bank] + 1 : 0;
      phase_low_run[bank] = seen ? 0 : phase_low_run[bank] + 1;
      phase_sync[bank] = seen;
      if (phase_rises[bank] >= 2 || phase_high_run[bank] >= PhaseCycles) begin
        phase_dead[bank] = 1'b1;
      end else if (phase_low_run[bank] < PhaseCycles) begin
        settled = 1'b0;
      end
    end
    if (settled) begin
      phase_end = cycle;
      in_phase  = 1'b0;
    end
  endfunction

  function automatic void drain_memory_errors();
    while (power_errors.size() > 0) begin
      violation(power_errors.pop_front());
    end
  endfunction

  // acknowledge

  function automatic int edge_latency(int bank, int kind);
    int latency;
    if (next_latency[bank][kind] >= 0) begin
      latency = next_latency[bank][kind];
      next_latency[bank][kind] = -1;
    end else begin
      latency = draw(latency_min[bank], latency_max[bank]);
    end
    if (latency_low[bank] < 0 || latency < latency_low[bank]) begin
      latency_low[bank] = latency;
    end
    if (latency > latency_high[bank]) begin
      latency_high[bank] = latency;
    end
    return latency < 1 ? 1 : latency;
  endfunction

  function automatic bit silenced(int bank);
    return (state[bank] == CtrlEntering && silent[bank][EdgeRise]) ||
        (state[bank] == CtrlLeaving && silent[bank][EdgeFall]);
  endfunction

  // the pin changes at a random point inside the cycle, never on a clock edge, as an asynchronous
  // source would; the bank's power follows at the same instant
  task automatic drive(int bank, bit value, ctrl_e next, bit spurious);
    drive_busy[bank] = 1'b1;
    #(draw(1, 9));
    case (next)
      CtrlOff, CtrlLeaving: memory_power(bank, mode[bank] ? SramRetained : SramOff);
      CtrlLost: memory_power(bank, SramLost);
      default: memory_power(bank, SramOn);
    endcase
    if (value) begin
      ack_rises[bank]++;
    end else begin
      ack_falls[bank]++;
      last_ack_high[bank] = cycle;
    end
    if (next == CtrlOn && state[bank] == CtrlLeaving) begin
      handshakes[bank]++;
    end
    if (next == CtrlOff && late[bank]) begin
      finished_late[bank]++;
      late[bank] = 1'b0;
    end
    if (spurious) begin
      spurious_toggles[bank]++;
    end
    ack[bank] = value;
    state[bank] = next;
    last_ack_edge[bank] = cycle;
    log_edge(bank, LogAcknowledge, value, spurious, cycle);
    drive_busy[bank] = 1'b0;
  endtask

  task automatic start_drive(int bank, bit value, ctrl_e next, bit spurious);
    fork
      drive(bank, value, next, spurious);
    join_none
  endtask

  initial begin
    longint unsigned seed;
    ack = '0;
    rst_last = 1'b0;
    if (!$value$plusargs("power_seed=%d", seed)) begin
      seed = {$urandom(), $urandom()};
    end
    random_state = seed ^ 64'hd1b54a32d192ed03;
    if (random_state == 0) begin
      random_state = 1;
    end
    quiet = 1'b0;
    phase_start = -1;
    phase_end = -1;
    phase_dead = '0;
    in_phase = 1'b0;
    defaults();
    clear_stats();
    for (int bank = 0; bank < NumBanks; bank++) begin
      state[bank] = CtrlOn;
      countdown[bank] = -1;
      hold_left[bank] = -1;
      mode[bank] = 1'b0;
      ack_spurious[bank] = 1'b0;
      drive_busy[bank] = 1'b0;
      late[bank] = 1'b0;
      req_last[bank] = 1'b0;
      ret_last[bank] = 1'b0;
      last_request_edge[bank] = -1;
      last_ack_edge[bank] = -1;
      last_ack_high[bank] = -1;
      for (int index = 0; index < 4; index++) begin
        ack_seen[bank][index] = 1'b0;
      end
    end
  end

  // pin protocol: the request changes only when the acknowledge, as the block can have seen it
  // through two or three flops, equals it; the mode holds while either is high; reset drops both
  always @(posedge clk) begin
    phase_step(rst_n !== 1'b1, reset_run > 0);
    for (int bank = 0; bank < NumBanks; bank++) begin
      logic req_now;
      logic ret_now;
      req_now = req[bank];
      ret_now = ret[bank];
      if (reset_run > 0 && rst_last === 1'b0) begin
        if (req_now !== 1'b0 || ret_now !== 1'b0) begin
          violation($sformatf(
                    "bank %0d: power request %b mode %b after a reset edge", bank, req_now, ret_now
                    ));
        end
      end else if (reset_seen) begin
        if ($isunknown(req_now) || $isunknown(ret_now)) begin
          violation($sformatf("bank %0d: power request %b mode %b unknown", bank, req_now, ret_now
                    ));
        end else begin
          if (req_now != req_last[bank] && ack_seen[bank][2] !== req_last[bank] &&
              ack_seen[bank][3] !== req_last[bank]) begin
            violation($sformatf(
                      "bank %0d: power request %s while the acknowledge was %b",
                      bank,
                      req_now ? "rose" : "fell",
                      ack_seen[bank][2]
                      ));
          end
          if (ret_now != ret_last[bank] && (req_last[bank] !== 1'b0 ||
              (ack_seen[bank][2] !== 1'b0 && ack_seen[bank][3] !== 1'b0))) begin
            violation($sformatf(
                      "bank %0d: power mode changed to %b with request %b and acknowledge %b",
                      bank,
                      ret_now,
                      req_last[bank],
                      ack_seen[bank][2]
                      ));
          end
        end
      end
      if (req_now === 1'b1 && req_last[bank] !== 1'b1) begin
        gatings[bank]++;
        last_request_edge[bank] = cycle;
        log_edge(bank, LogRequest, 1'b1, 1'b0, cycle);
      end else if (req_now !== 1'b1 && req_last[bank] === 1'b1) begin
        wakes[bank]++;
        last_request_edge[bank] = cycle;
        log_edge(bank, LogRequest, 1'b0, 1'b0, cycle);
      end
      for (int index = 3; index > 0; index--) begin
        ack_seen[bank][index] = ack_seen[bank][index-1];
      end
      ack_seen[bank][0] = ack[bank];
      req_last[bank] = req_now;
      ret_last[bank] = ret_now;
    end
    if (rst_n !== 1'b1) begin
      reset_seen = 1'b1;
      reset_run++;
    end else begin
      reset_run = 0;
    end
    rst_last = rst_n;
  end

  // controller
  always @(posedge clk) begin
    for (int index = spurious_plan.size() - 1; index >= 0; index--) begin
      spurious_t entry;
      entry = spurious_plan[index];
      if (entry.at <= cycle && !drive_busy[entry.bank] &&
          ((state[entry.bank] == CtrlOn && req[entry.bank] !== 1'b1) ||
           (state[entry.bank] == CtrlOff && req[entry.bank] === 1'b1))) begin
        hold_left[entry.bank] = entry.hold;
        if (state[entry.bank] == CtrlOn) begin
          ack_spurious[entry.bank] = 1'b1;
          start_drive(entry.bank, 1'b1, CtrlLost, 1'b1);
        end else begin
          start_drive(entry.bank, 1'b0, CtrlStray, 1'b1);
        end
        spurious_plan.delete(index);
      end
    end

    for (int bank = 0; bank < NumBanks; bank++) begin
      bit request;
      request = req[bank] === 1'b1;

      // statistics of the cycle that ends here
      if (request) begin
        cycles_requested[bank]++;
      end
      if (state[bank] == CtrlOff || state[bank] == CtrlLeaving) begin
        if (mode[bank]) begin
          cycles_retained[bank]++;
        end else begin
          cycles_powered_off[bank]++;
        end
      end else if (state[bank] == CtrlLost) begin
        cycles_lost[bank]++;
      end

      if (drive_busy[bank]) begin
        continue;
      end

      // an acknowledge already high when reset comes, held for the given number of cycles
      if (rst_n !== 1'b1 && high_at_reset[bank] >= 0 && state[bank] == CtrlOn && !request) begin
        mode[bank] = 1'b0;
        countdown[bank] = high_at_reset[bank] - 1;
        high_at_reset[bank] = -1;
        start_drive(bank, 1'b1, CtrlLeaving, 1'b0);
        continue;
      end

      case (state[bank])
        CtrlOn: begin
          if (request) begin
            mode[bank] = ret[bank] === 1'b1;
            ack_spurious[bank] = 1'b0;
            countdown[bank] = edge_latency(bank, EdgeRise) - 1;
            state[bank] = CtrlEntering;
          end else if (spurious_interval[bank] > 0 && draw(1, spurious_interval[bank]) == 1) begin
            hold_left[bank] = draw(spurious_hold_min[bank], spurious_hold_max[bank]);
            ack_spurious[bank] = 1'b1;
            start_drive(bank, 1'b1, CtrlLost, 1'b1);
            continue;
          end
        end
        CtrlEntering: begin
          if (!request && !finish_after_reset[bank]) begin
            aborted[bank]++;
            state[bank] = CtrlOn;
            countdown[bank] = -1;
            continue;
          end
          late[bank] = !request;
        end
        CtrlOff: begin
          if (!request) begin
            countdown[bank] = edge_latency(bank, EdgeFall) - 1;
            state[bank] = CtrlLeaving;
          end else if (spurious_interval[bank] > 0 && draw(1, spurious_interval[bank]) == 1) begin
            hold_left[bank] = draw(spurious_hold_min[bank], spurious_hold_max[bank]);
            start_drive(bank, 1'b0, CtrlStray, 1'b1);
            continue;
          end
        end
        CtrlLost, CtrlStray: begin
          if (state[bank] == CtrlStray && !request) begin
            state[bank] = CtrlOn;
            memory_power(bank, SramOn);
            continue;
          end
          if (hold_left[bank] == 0) begin
            if (state[bank] == CtrlLost) begin
              start_drive(bank, 1'b0, CtrlOn, 1'b1);
            end else begin
              start_drive(bank, 1'b1, CtrlOff, 1'b1);
            end
          end else if (hold_left[bank] > 0) begin
            hold_left[bank]--;
          end
          continue;
        end
        default: ;
      endcase

      // the answer to the request edge, after its latency
      if ((state[bank] == CtrlEntering || state[bank] == CtrlLeaving) && !silenced(bank)) begin
        if (countdown[bank] == 0) begin
          countdown[bank] = -1;
          if (state[bank] == CtrlEntering) begin
            start_drive(bank, 1'b1, CtrlOff, 1'b0);
          end else begin
            start_drive(bank, 1'b0, CtrlOn, 1'b0);
          end
        end else if (countdown[bank] > 0) begin
          countdown[bank]--;
        end
      end
    end
  end

  // access window of every bank memory: closed while the request is high and until the block can
  // have seen a fall of the acknowledge, except after a spurious rise, when the power is lost and
  // accesses go on
  // the window is handed to the memory model only when it changes, as the lookups of every bank in
  // every cycle were a visible share of a full-size run
  bit window_closed[NumBanks];

  always @(negedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bit acknowledged;
      bit closing;
      acknowledged = ack[bank] === 1'b1 || ack_seen[bank][0] === 1'b1 || ack_seen[bank][1] === 1'b1;
      if (!acknowledged && state[bank] == CtrlOn) begin
        ack_spurious[bank] = 1'b0;
      end
      closing = req[bank] !== 1'b0 || (acknowledged && !ack_spurious[bank]);
      if (reset_seen && closing != window_closed[bank] && bank_memory(bank)) begin
        sram_close(pcs_pkg::mem_id_t'(bank), closing);
        window_closed[bank] = closing;
      end
    end
    drain_memory_errors();
  end

endmodule
