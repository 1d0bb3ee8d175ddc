module tb_regs #(
    parameter int NumChannels = 16,
    parameter int NumSpares   = 2
);
  import tb_regs_pkg::*;

  localparam int NumBanks = 2 * NumChannels + NumSpares;
  localparam int RefWords = 1024 * NumChannels;
  localparam longint InitBound = 1024 * NumChannels + 32;
  localparam int ApbWaitLimit = 400;
  localparam int ErrorLimit = 40;

  import "DPI-C" function longint regs_hdr(input string name);

  // ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [NumChannels-1:0] evt_valid_i = '0;
  logic [NumChannels*12-1:0] evt_bin_i = '0;
  logic [NumChannels*3-1:0] evt_fine_i = '0;
  logic [NumChannels-1:0] slot_start_i = '0;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b1;
  logic [127:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [3:0] m_axis_tid;
  logic [36:0] m_axis_tuser;
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [11:0] paddr_i = '0;
  logic [31:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic [31:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic [1:0] fault_o;
  logic irq_o;
  logic fuse_req_o;
  logic [6:0] fuse_addr_o;
  logic fuse_ack_i = 1'b0;
  logic [15:0] fuse_data_i = '0;
  logic boot_test_i = 1'b0;
  logic boot_done_o;
  logic [NumBanks-1:0] bank_pwr_req_o;
  logic [NumBanks-1:0] bank_pwr_ret_o;
  logic [NumBanks-1:0] bank_pwr_ack_i = '0;
  // no wrapper answers on the memory test bus, and every wrapper's mode stays off
  logic mtb_valid_o;
  logic [2:0] mtb_id_o;
  logic [1:0] mtb_op_o;
  logic [11:0] mtb_addr_o;
  logic [64:0] mtb_wdata_o;
  logic mtb_keep_o;
  logic [DefaultWrappers-1:0] mtb_own_o;
  logic [DefaultWrappers-1:0] mtb_ack_i = '0;
  logic [DefaultWrappers-1:0] mtb_rvalid_i = '0;
  logic [DefaultWrappers-1:0][64:0] mtb_rdata_i = '0;
  logic [DefaultWrappers-1:0][1:0] mtb_err_i = '0;

  pcs_mbist #(
      .NumChannels(NumChannels),
      .NumSpares  (NumSpares)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .evt_valid_i(evt_valid_i),
      .evt_bin_i(evt_bin_i),
      .evt_fine_i(evt_fine_i),
      .slot_start_i(slot_start_i),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tid(m_axis_tid),
      .m_axis_tuser(m_axis_tuser),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .fault_o(fault_o),
      .irq_o(irq_o),
      .fuse_req_o(fuse_req_o),
      .fuse_addr_o(fuse_addr_o),
      .fuse_ack_i(fuse_ack_i),
      .fuse_data_i(fuse_data_i),
      .boot_test_i(boot_test_i),
      .boot_done_o(boot_done_o),
      .bank_pwr_req_o(bank_pwr_req_o),
      .bank_pwr_ret_o(bank_pwr_ret_o),
      .bank_pwr_ack_i(bank_pwr_ack_i),
      .mtb_valid_o(mtb_valid_o),
      .mtb_id_o(mtb_id_o),
      .mtb_op_o(mtb_op_o),
      .mtb_addr_o(mtb_addr_o),
      .mtb_wdata_o(mtb_wdata_o),
      .mtb_keep_o(mtb_keep_o),
      .mtb_own_o(mtb_own_o),
      .mtb_ack_i(mtb_ack_i),
      .mtb_rvalid_i(mtb_rvalid_i),
      .mtb_rdata_i(mtb_rdata_i),
      .mtb_err_i(mtb_err_i)
  );

  always #5 clk_i = ~clk_i;

  // cycle t ends at the rising edge that samples it; at the falling edge inside cycle t the
  // counter reads t, outputs show their cycle-t values and inputs set there are sampled in t
  longint cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  string test_name = "regs";
  int errors = 0;
  int notes = 0;
  string first_error = "";
  longint watchdog_limit = 100_000;

  function automatic void fail(string message);
    errors++;
    if (first_error == "") first_error = message;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void note(string message);
    notes++;
    $display("NOTE cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check_value(string what, logic [31:0] seen, logic [31:0] expected,
                                      logic [31:0] mask = 32'hffff_ffff);
    if ((seen & mask) !== (expected & mask)) begin
      fail($sformatf("%s: read 0x%08x, expected 0x%08x (mask 0x%08x)", what, seen, expected, mask));
    end
  endfunction

  always @(posedge clk_i) begin
    if (cycle > watchdog_limit) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // reset and stimulus schedule, applied at the falling edges
  longint rst_from = 0;
  longint rst_until = 64'h1 << 40;
  bit [NumChannels-1:0] stim_slot[longint];
  bit [NumChannels-1:0] stim_valid[longint];
  bit [NumChannels*12-1:0] stim_bins[longint];
  bit [NumChannels*3-1:0] stim_fine[longint];

  function automatic bit in_reset(longint t);
    return t >= rst_from && t < rst_until;
  endfunction

  function automatic void schedule_slot(longint t, int channel);
    if (t <= cycle) fail($sformatf("slot start scheduled for past cycle %0d", t));
    if (!stim_slot.exists(t)) stim_slot[t] = '0;
    stim_slot[t][channel] = 1'b1;
  endfunction

  function automatic void schedule_event(longint t, int channel, int bin, int fine = 0);
    if (t <= cycle) fail($sformatf("event scheduled for past cycle %0d", t));
    if (!stim_valid.exists(t)) begin
      stim_valid[t] = '0;
      stim_bins[t]  = '0;
      stim_fine[t]  = '0;
    end
    stim_valid[t][channel] = 1'b1;
    stim_bins[t][12*channel+:12] = 12'(bin);
    stim_fine[t][3*channel+:3] = 3'(fine);
  endfunction

  always @(negedge clk_i) begin
    bit [NumChannels-1:0] slots;
    bit [NumChannels-1:0] valids;
    bit [NumChannels*12-1:0] packed_bins;
    bit [NumChannels*3-1:0] packed_fine;
    slots = stim_slot.exists(cycle) ? stim_slot[cycle] : '0;
    valids = stim_valid.exists(cycle) ? stim_valid[cycle] : '0;
    packed_bins = stim_bins.exists(cycle) ? stim_bins[cycle] : '0;
    packed_fine = stim_fine.exists(cycle) ? stim_fine[cycle] : '0;
    if (stim_slot.exists(cycle)) stim_slot.delete(cycle);
    if (stim_valid.exists(cycle)) begin
      stim_valid.delete(cycle);
      stim_bins.delete(cycle);
      stim_fine.delete(cycle);
    end
    rst_ni = !in_reset(cycle);
    slot_start_i = slots;
    evt_valid_i = valids;
    evt_bin_i = packed_bins;
    evt_fine_i = packed_fine;
  end

  // the model takes the cycle's inputs at the rising edge, after every access that completed in
  // the cycle, so a commit in the slot-start cycle is always ordered after it
  always @(posedge clk_i) begin
    if (!in_reset(cycle)) begin
      for (int c = 0; c < NumChannels; c++) if (slot_start_i[c]) model_boundary(c, cycle);
      for (int c = 0; c < NumChannels; c++) begin
        if (evt_valid_i[c]) model_event(c, int'(evt_bin_i[12*c+:12]), int'(evt_fine_i[3*c+:3]));
      end
    end
  end

  // fuse block: each request is answered one to four cycles later with the planned record, and
  // the acknowledge lasts one cycle; the boot test strap stays low
  int fuse_wait = -1;
  int fuse_words_served = 0;
  always @(negedge clk_i) begin
    fuse_ack_i = 1'b0;
    if (in_reset(cycle)) begin
      fuse_wait = -1;
      fuse_words_served = 0;
    end else if (fuse_req_o === 1'b1 && fuse_wait == -2) begin
      fail("fuse_req_o still high in the cycle after its acknowledge");
      fuse_wait = -1;
    end else if (fuse_req_o === 1'b1 && fuse_wait == -1) begin
      fuse_wait = $urandom_range(0, 3);
    end else if (fuse_req_o === 1'b1 && fuse_wait == 0) begin
      int unsigned kind;
      int unsigned row;
      fuse_plan(NumChannels, int'(fuse_addr_o), kind, row);
      fuse_data_i = fuse_record(int'(fuse_addr_o), kind, row);
      fuse_ack_i  = 1'b1;
      fuse_wait   = -2;
      fuse_words_served++;
    end else if (fuse_req_o === 1'b1 && fuse_wait > 0) begin
      fuse_wait--;
    end else if (fuse_req_o !== 1'b1) begin
      fuse_wait = -1;
    end
  end

  // power controller: each acknowledge follows its request one to six cycles later; the
  // requests are counted, since these tests gate nothing
  int pwr_wait[NumBanks];
  int pwr_requests = 0;
  always @(negedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_pwr_req_o[b] !== 1'b0 && bank_pwr_req_o[b] !== 1'b1) continue;
      if (bank_pwr_req_o[b] === bank_pwr_ack_i[b]) begin
        pwr_wait[b] = $urandom_range(1, 6);
      end else if (pwr_wait[b] > 0) begin
        pwr_wait[b]--;
      end else begin
        bank_pwr_ack_i[b] = bank_pwr_req_o[b];
        if (bank_pwr_req_o[b]) pwr_requests++;
      end
    end
  end

  // outputs while in reset and dual-rail code
  bit reset_seen = 1'b0;
  bit rst_low_prev = 1'b0;
  longint fault_ok_first = -1;
  longint fault_after_ok = 0;
  always @(posedge clk_i) begin
    if (rst_low_prev) begin
      if (pready_o !== 1'b0) fail("pready_o not low in reset");
      if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid not low in reset");
      if (fault_o !== 2'b10) fail($sformatf("fault_o %b in reset, expected 10", fault_o));
      if (irq_o !== 1'b0) fail("irq_o not low in reset");
    end else if (reset_seen) begin
      if ($isunknown({pready_o, pslverr_o, m_axis_tvalid, fault_o, irq_o})) begin
        fail("unknown value on a control output");
      end
      if (fault_o == 2'b00 || fault_o == 2'b11) fail($sformatf("fault_o drives %b", fault_o));
      if (fault_o == 2'b01 && fault_ok_first < 0) fault_ok_first = cycle;
      if (fault_o == 2'b10 && fault_ok_first >= 0) fault_after_ok++;
    end
    if (!rst_ni) begin
      reset_seen = 1'b1;
      fault_ok_first = -1;
      fault_after_ok = 0;
    end
    rst_low_prev = !rst_ni;
  end

  // expected packets and the stream monitor
  class exp_packet;
    int channel;
    int seq;
    int words;
    logic [31:0] map;
    int hist[int];
  endclass

  exp_packet expected_packets[$];
  exp_packet current_packet;
  int beat_index = 0;
  int packets_seen = 0;

  always @(posedge clk_i) begin
    if (!in_reset(cycle) && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      if (current_packet == null) begin
        if (expected_packets.size() == 0) begin
          fail($sformatf("unexpected packet from channel %0d", m_axis_tid));
        end else begin
          current_packet = expected_packets.pop_front();
          beat_index = 0;
          if (m_axis_tid != 4'(current_packet.channel)) begin
            fail($sformatf(
                 "packet tid %0d, expected channel %0d", m_axis_tid, current_packet.channel));
          end
        end
      end
      if (current_packet != null) begin
        bit last;
        last = (beat_index == current_packet.words - 1);
        if (m_axis_tuser[15:0] != 16'(current_packet.seq)) begin
          fail($sformatf(
               "channel %0d beat %0d seq %0d, expected %0d",
               current_packet.channel,
               beat_index,
               m_axis_tuser[15:0],
               current_packet.seq
               ));
        end
        if (m_axis_tuser[16] !== 1'b0) fail("invalid-point flag set on a clean packet");
        if (m_axis_tuser[36:17] !== map_tuser(current_packet.map)) begin
          fail($sformatf(
               "channel %0d slot %0d beat %0d map 0x%05x in m_axis_tuser, expected 0x%05x",
               current_packet.channel,
               current_packet.seq,
               beat_index,
               m_axis_tuser[36:17],
               map_tuser(
                   current_packet.map
               )
               ));
        end
        if (m_axis_tdata[109:100] != 10'(beat_index) || m_axis_tdata[127:110] != '0) begin
          fail($sformatf(
               "channel %0d beat %0d word field %0d",
               current_packet.channel,
               beat_index,
               m_axis_tdata[109:100]
               ));
        end
        if (m_axis_tdata[99:96] != 4'h0 || m_axis_tdata[95:48] != '0) begin
          fail($sformatf(
               "channel %0d beat %0d states %b reference 0x%012x",
               current_packet.channel,
               beat_index,
               m_axis_tdata[99:96],
               m_axis_tdata[95:48]
               ));
        end
        for (int lane = 0; lane < 4; lane++) begin
          int bin;
          int want;
          bin  = 4 * beat_index + lane;
          want = current_packet.hist.exists(bin) ? current_packet.hist[bin] : 0;
          if (m_axis_tdata[12*lane+:12] != 12'(want)) begin
            fail($sformatf(
                 "channel %0d slot %0d bin %0d holds %0d, expected %0d",
                 current_packet.channel,
                 current_packet.seq,
                 bin,
                 m_axis_tdata[12*lane+:12],
                 want
                 ));
          end
        end
        if (m_axis_tlast !== last) begin
          fail($sformatf(
               "channel %0d tlast %b at beat %0d of %0d",
               current_packet.channel,
               m_axis_tlast,
               beat_index,
               current_packet.words
               ));
        end
        beat_index++;
        if (last || m_axis_tlast === 1'b1) begin
          packets_seen++;
          current_packet = null;
        end
      end
    end
  end

  // channel model of slots, commit and event judgement, from the specification
  typedef struct {
    longint t;
    logic [31:0] value;
  } shadow_write_t;

  shadow_write_t shadow_log[int unsigned][$];
  bit model_init_done = 1'b0;
  bit m_in_slot[NumChannels];
  bit m_enable[NumChannels];
  int m_length[NumChannels];
  logic [31:0] m_map[NumChannels];
  int m_seq[NumChannels];
  int m_hist[NumChannels][int];
  bit m_pending[NumChannels];
  longint m_pending_t[NumChannels];
  longint m_recommit_t[NumChannels];
  longint m_boundary_t[NumChannels];
  longint m_accepted[NumChannels];
  longint m_noslot[NumChannels];
  longint m_disabled[NumChannels];
  longint m_range[NumChannels];
  bit m_global_pending;
  int m_global_channel;
  longint m_global_t;
  longint m_global_recommit_t;
  logic [31:0] m_active_test;
  logic [31:0] m_active_march;
  logic [31:0] m_active_pwr;

  function automatic logic [31:0] shadow_reset(int unsigned addr);
    if (addr == RegTestCtrl) return 32'h1;
    if (addr == RegMarchCtrl) return 32'h7f07;
    if (addr == RegTteCtrl) return 32'h306;
    if (addr == RegPwrCtrl) return PwrCtrlReset;
    if (addr == RegPwrTimeout) return PwrTimeoutReset;
    if (addr >= RegChCfg && addr < RegChCfg + 4 * NumChannels) return 32'h5;
    return 32'h0;
  endfunction

  // shadow value as seen by a boundary in cycle t: writes that completed before t
  function automatic logic [31:0] shadow_at(int unsigned addr, longint t);
    logic [31:0] value = shadow_reset(addr);
    if (shadow_log.exists(addr)) begin
      for (int i = 0; i < shadow_log[addr].size(); i++) begin
        if (shadow_log[addr][i].t < t) value = shadow_log[addr][i].value;
      end
    end
    return value;
  endfunction

  function automatic int length_bins(int code);
    return (code == 0) ? 1024 : (code == 1) ? 2048 : 4096;
  endfunction

  function automatic void model_reset();
    shadow_log.delete();
    model_init_done = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      m_in_slot[c] = 1'b0;
      m_enable[c] = 1'b1;
      m_length[c] = 2;
      m_map[c] = 32'h0;
      m_seq[c] = 0;
      m_hist[c].delete();
      m_pending[c] = 1'b0;
      m_pending_t[c] = -100;
      m_recommit_t[c] = -100;
      m_boundary_t[c] = -100;
      m_accepted[c] = 0;
      m_noslot[c] = 0;
      m_disabled[c] = 0;
      m_range[c] = 0;
    end
    m_global_pending = 1'b0;
    m_global_channel = 0;
    m_global_t = -100;
    m_global_recommit_t = -100;
    m_active_test = 32'h1;
    m_active_march = 32'h7f07;
    m_active_pwr = PwrCtrlReset;
    expected_packets.delete();
    current_packet = null;
  endfunction

  function automatic void model_apb_write(int unsigned addr, logic [31:0] data, logic [3:0] strobes,
                                          longint t);
    logic [31:0] merged;
    bit is_shadow = (addr == RegTestCtrl || addr == RegMarchCtrl || addr == RegScrubInterval ||
                     addr == RegTteCtrl || addr == RegPwrCtrl || addr == RegPwrPace ||
                     addr == RegPwrTimeout ||
                     (addr >= RegChCfg && addr < RegChCfg + 4 * NumChannels));
    if (is_shadow) begin
      logic [31:0] old = shadow_at(addr, t + 1);
      shadow_write_t entry;
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strobes[b] ? data[8*b+:8] : old[8*b+:8];
      entry.t = t;
      entry.value = merged;
      shadow_log[addr].push_back(entry);
    end
    // a bin map write is in force for the boundaries whose slot start follows its completion
    if (is_bin_map(addr) && addr < RegChBinMap + 4 * NumChannels) begin
      logic [31:0] old = shadow_at(addr, t + 1);
      shadow_write_t entry;
      entry.t = t;
      entry.value = bin_map_stored(merge(old, data, strobes));
      shadow_log[addr].push_back(entry);
    end
    if (addr == RegCommit) begin
      logic [31:0] mask;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = strobes[b] ? data[8*b+:8] : 8'h0;
      for (int c = 0; c < NumChannels; c++) begin
        if (mask[c] && !m_pending[c]) begin
          m_pending[c] = 1'b1;
          m_pending_t[c] = t;
          m_recommit_t[c] = -100;
        end else if (mask[c]) begin
          m_recommit_t[c] = t;
        end
      end
      if ((mask & ((NumChannels >= 32) ? '1 : (32'h1 << NumChannels) - 1)) != 0) begin
        if (!m_global_pending) begin
          for (int c = NumChannels - 1; c >= 0; c--) if (mask[c]) m_global_channel = c;
          m_global_pending = 1'b1;
          m_global_t = t;
          m_global_recommit_t = -100;
        end else begin
          m_global_recommit_t = t;
        end
      end
    end
  endfunction

  function automatic void model_boundary(int c, longint t);
    bit enable = m_enable[c];
    int length = m_length[c];
    if (!model_init_done) return;
    if (m_pending[c] && m_pending_t[c] < t) begin
      logic [31:0] cfg = shadow_at(RegChCfg + 4 * c, t);
      enable = cfg[0];
      length = int'(cfg[2:1]);
      if (m_recommit_t[c] >= t) begin
        m_pending_t[c]  = m_recommit_t[c];
        m_recommit_t[c] = -100;
      end else begin
        m_pending[c] = 1'b0;
      end
    end
    if (m_global_pending && m_global_t < t && m_global_channel == c) begin
      m_active_test  = shadow_at(RegTestCtrl, t);
      m_active_march = shadow_at(RegMarchCtrl, t);
      m_active_pwr   = shadow_at(RegPwrCtrl, t);
      if (m_global_recommit_t >= t) begin
        m_global_t = m_global_recommit_t;
        m_global_recommit_t = -100;
      end else begin
        m_global_pending = 1'b0;
      end
    end
    if (m_in_slot[c] && m_enable[c]) begin
      exp_packet packet = new();
      packet.channel = c;
      packet.seq = m_seq[c];
      packet.words = length_bins(m_length[c]) / 4;
      packet.map = m_map[c];
      packet.hist = m_hist[c];
      expected_packets.push_back(packet);
    end
    m_seq[c] = m_in_slot[c] ? (m_seq[c] + 1) % 65536 : 0;
    m_in_slot[c] = 1'b1;
    m_enable[c] = enable;
    m_length[c] = length;
    m_map[c] = shadow_at(RegChBinMap + 4 * c, t);
    m_hist[c].delete();
    m_boundary_t[c] = t;
  endfunction

  function automatic void model_event(int c, int time_bin, int fine);
    int bin;
    bin = int'(map_bin(time_bin, fine, m_map[c], length_bins(m_length[c])));
    if (!model_init_done || !m_in_slot[c]) m_noslot[c]++;
    else if (!m_enable[c]) m_disabled[c]++;
    else if (bin >= length_bins(m_length[c])) m_range[c]++;
    else begin
      m_accepted[c]++;
      if (!m_hist[c].exists(bin)) m_hist[c][bin] = 0;
      if (m_hist[c][bin] < 4095) m_hist[c][bin]++;
    end
  endfunction

  // apb master: setup at the next falling edge, access from the one after; the bus is left in
  // its completed access phase until the caller's next falling edge
  longint last_done = 0;
  int last_waits = 0;
  int read_waits[int unsigned];
  int write_waits[int unsigned];

  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk_i);
      psel_i = 1'b0;
      penable_i = 1'b0;
    end
  endtask

  task automatic wait_until(longint t);
    if (cycle > t) fail($sformatf("wait_until(%0d) called at cycle %0d", t, cycle));
    while (cycle < t) tick();
  endtask

  // one process runs every access and checks its answer, so the protocol and the checks are
  // compiled once and not at each caller
  localparam int CheckNone = 0;
  localparam int CheckOk = 1;
  localparam int CheckErr = 2;
  localparam int CheckValue = 3;

  bit apb_write;
  int unsigned apb_addr;
  logic [31:0] apb_wdata;
  logic [3:0] apb_strobes;
  int apb_check;
  logic [31:0] apb_expected;
  logic [31:0] apb_mask;
  string apb_what;
  logic [31:0] apb_rdata;
  bit apb_err;
  bit apb_aborted;
  bit apb_ready_in_reset;
  int apb_requests = 0;
  int apb_answers = 0;

  task automatic apb_serve();
    int waits;
    bit aborted;
    waits = 0;
    @(negedge clk_i);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = apb_write;
    paddr_i = 12'(apb_addr);
    pwdata_i = apb_write ? apb_wdata : 32'($urandom());
    pstrb_i = apb_write ? apb_strobes : 4'h0;
    pprot_i = 3'($urandom());
    @(negedge clk_i);
    penable_i = 1'b1;
    aborted   = 1'b0;
    forever begin
      if (in_reset(cycle)) begin
        aborted = 1'b1;
        apb_ready_in_reset = (pready_o === 1'b1);
        break;
      end
      if (pready_o === 1'b1) break;
      waits++;
      if (waits > ApbWaitLimit) begin
        fail($sformatf("APB access to 0x%03x not done after %0d wait states", apb_addr, waits));
        aborted = 1'b1;
        break;
      end
      @(negedge clk_i);
    end
    apb_rdata = prdata_o;
    apb_err = pslverr_o;
    apb_aborted = aborted;
    last_done = cycle;
    last_waits = waits;
    if (aborted) begin
      psel_i = 1'b0;
      penable_i = 1'b0;
      return;
    end
    if (apb_addr != RegRefCmd && waits != expected_waits(apb_write, apb_addr)) begin
      if (apb_write ? !write_waits.exists(apb_addr) : !read_waits.exists(apb_addr)) begin
        fail($sformatf(
             "%s of 0x%03x took %0d wait states, expected %0d",
             apb_write ? "write" : "read",
             apb_addr,
             waits,
             expected_waits(
                 apb_write, apb_addr
             )
             ));
      end
      if (apb_write) write_waits[apb_addr] = waits;
      else read_waits[apb_addr] = waits;
    end
    if ($isunknown(pslverr_o)) fail($sformatf("pslverr_o unknown at 0x%03x", apb_addr));
    if (!apb_write && !apb_err && $isunknown(prdata_o)) begin
      fail($sformatf("prdata_o unknown at 0x%03x", apb_addr));
    end
    if (apb_write && !apb_err) model_apb_write(apb_addr, apb_wdata, apb_strobes, cycle);
    if ((apb_check == CheckOk || apb_check == CheckValue) && apb_err) begin
      if (apb_what == "") begin
        fail($sformatf("%s of 0x%03x answered pslverr", apb_write ? "write" : "read", apb_addr));
      end else begin
        fail($sformatf("%s: access to 0x%03x answered pslverr", apb_what, apb_addr));
      end
    end
    if (apb_check == CheckErr && !apb_err) begin
      fail($sformatf("write of 0x%08x to 0x%03x (%s) gave no pslverr", apb_wdata, apb_addr, apb_what
           ));
    end
    if (apb_check == CheckValue && !apb_err)
      check_value(apb_what, apb_rdata, apb_expected, apb_mask);

  endtask

  // one wait state, five on writes that clear or pop in the error logger
  function automatic int expected_waits(bit write, int unsigned addr);
    int unsigned word = addr & ~32'h3;
    if (write && (word == RegAlarmStatus || word == RegIrqStatus || word == RegFifoPop ||
                  word == RegCountClear)) begin
      return 5;
    end
    return 1;
  endfunction

  initial begin
    forever begin
      wait (apb_requests != apb_answers);
      apb_serve();
      apb_answers++;
    end
  end

  task automatic apb_request(input bit write, input int unsigned addr, input logic [31:0] wdata,
                             input logic [3:0] strobes, input int check,
                             input logic [31:0] expected = 32'h0,
                             input logic [31:0] mask = 32'hffff_ffff, input string what = "");
    apb_write = write;
    apb_addr = addr;
    apb_wdata = wdata;
    apb_strobes = strobes;
    apb_check = check;
    apb_expected = expected;
    apb_mask = mask;
    apb_what = what;
    apb_ready_in_reset = 1'b0;
    apb_requests++;
    wait (apb_answers == apb_requests);
  endtask

  task automatic apb(input bit write, input int unsigned addr, input logic [31:0] wdata,
                     input logic [3:0] strobes, output logic [31:0] rdata, output bit err,
                     output bit aborted);
    apb_request(write, addr, wdata, strobes, CheckNone);
    rdata = apb_rdata;
    err = apb_err;
    aborted = apb_aborted;
  endtask

  task automatic rd(input int unsigned addr, output logic [31:0] data, output bit err);
    apb_request(1'b0, addr, 32'h0, 4'h0, CheckNone);
    data = apb_rdata;
    err  = apb_err;
  endtask

  task automatic wr(input int unsigned addr, input logic [31:0] data, output bit err,
                    input logic [3:0] strobes = 4'hf);
    apb_request(1'b1, addr, data, strobes, CheckNone);
    err = apb_err;
  endtask

  // access expected to complete without pslverr
  task automatic rd_ok(input int unsigned addr, output logic [31:0] data);
    apb_request(1'b0, addr, 32'h0, 4'h0, CheckOk);
    data = apb_rdata;
  endtask

  task automatic wr_ok(input int unsigned addr, input logic [31:0] data,
                       input logic [3:0] strobes = 4'hf);
    apb_request(1'b1, addr, data, strobes, CheckOk);
  endtask

  task automatic wr_err(input int unsigned addr, input logic [31:0] data, input string why,
                        input logic [3:0] strobes = 4'hf);
    apb_request(1'b1, addr, data, strobes, CheckErr, 32'h0, 32'h0, why);
  endtask

  task automatic rd_check(input int unsigned addr, input logic [31:0] expected, input string what,
                          input logic [31:0] mask = 32'hffff_ffff);
    apb_request(1'b0, addr, 32'h0, 4'h0, CheckValue, expected, mask, what);
  endtask

  // reset for the given number of cycles, starting at the next cycle; returns in the last
  // reset cycle, so the caller's next access starts in the first cycle after reset
  longint release_cycle = 0;

  task automatic do_reset(int low_cycles = 4);
    tick();
    if (!in_reset(cycle + 1)) rst_from = cycle + 1;
    rst_until = cycle + 1 + low_cycles;
    release_cycle = rst_until;
    model_reset();
    stim_slot.delete();
    stim_valid.delete();
    stim_bins.delete();
    wait_until(rst_until - 1);
  endtask

  longint init_done_cycle = 0;
  longint init_last_zero = 0;

  task automatic wait_init();
    logic [31:0] status;
    forever begin
      rd_ok(RegStatus, status);
      if (status[0]) break;
      init_last_zero = last_done;
      if (last_done - release_cycle > InitBound + 64) begin
        fail($sformatf("STATUS.init_done still 0 %0d cycles after reset", last_done - release_cycle
             ));
        break;
      end
    end
    init_done_cycle = last_done;
    model_init_done = 1'b1;
    $display("init_done read 1 at %0d cycles after reset release (bound %0d)",
             init_done_cycle - release_cycle, InitBound);
    // the read completes one cycle after the value it returns was registered
    if (init_done_cycle - release_cycle > InitBound + 2) begin
      fail($sformatf(
           "initialization took %0d cycles, bound %0d", init_done_cycle - release_cycle, InitBound
           ));
    end
  endtask

  // wait until every expected packet is out and its bank had time to clear
  task automatic quiet(int clear_cycles = 2000);
    longint start = cycle;
    while (expected_packets.size() != 0 || current_packet != null) begin
      tick();
      if (cycle - start > 40_000) begin
        fail($sformatf("%0d packets still expected after 40000 cycles", expected_packets.size()));
        break;
      end
    end
    tick(clear_cycles);
  endtask

  function automatic string sgn(longint value);
    return $sformatf("%s%0d", value < 0 ? "-" : "+", value < 0 ? -value : value);
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobes);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strobes[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  function automatic logic [31:0] ch_addr(int c, int counter);
    return RegChCounters + ChStride * c + counter;
  endfunction

  // register map, reset values and access types

  function automatic void check_hdr(string name, longint spec_value);
    longint header_value = regs_hdr(name);
    if (header_value < 0) fail($sformatf("register header lacks %s", name));
    else if (header_value != spec_value) begin
      fail($sformatf(
           "register header %s = 0x%0x, specification 0x%0x", name, header_value, spec_value));
    end
  endfunction

  function automatic void check_header();
    string  names [$];
    longint values[$];
    names.push_back("PCS_ID_OFFSET");
    values.push_back(RegId);
    names.push_back("PCS_ID_RESET");
    values.push_back(IdValue);
    names.push_back("PCS_BUILD_OFFSET");
    values.push_back(RegBuild);
    names.push_back("PCS_BUILD_VERSION");
    values.push_back(BuildVersion);
    names.push_back("PCS_STATUS_OFFSET");
    values.push_back(RegStatus);
    names.push_back("PCS_STATUS_TESTING_SHIFT");
    values.push_back(12);
    names.push_back("PCS_STATUS_GLOBAL_PENDING_SHIFT");
    values.push_back(2);
    names.push_back("PCS_TEST_CTRL_OFFSET");
    values.push_back(RegTestCtrl);
    names.push_back("PCS_TEST_CTRL_RESET");
    values.push_back(1);
    names.push_back("PCS_COMMIT_OFFSET");
    values.push_back(RegCommit);
    names.push_back("PCS_COMMIT_RESET");
    values.push_back(0);
    names.push_back("PCS_COMMIT_PENDING_OFFSET");
    values.push_back(RegCommitPending);
    names.push_back("PCS_COMMIT_PENDING_RESET");
    values.push_back(0);
    names.push_back("PCS_SCRUB_INTERVAL_OFFSET");
    values.push_back(RegScrubInterval);
    names.push_back("PCS_SCRUB_INTERVAL_RESET");
    values.push_back(32'h400);
    names.push_back("PCS_MARCH_CTRL_OFFSET");
    values.push_back(RegMarchCtrl);
    names.push_back("PCS_MARCH_CTRL_RESET");
    values.push_back(32'h7f07);
    names.push_back("PCS_TTE_CTRL_OFFSET");
    values.push_back(RegTteCtrl);
    names.push_back("PCS_TTE_CTRL_RESET");
    values.push_back(32'h306);
    names.push_back("PCS_ACTIVE_TEST_CTRL_OFFSET");
    values.push_back(RegActiveTestCtrl);
    names.push_back("PCS_ACTIVE_TEST_CTRL_RESET");
    values.push_back(1);
    names.push_back("PCS_ACTIVE_MARCH_CTRL_OFFSET");
    values.push_back(RegActiveMarchCtrl);
    names.push_back("PCS_ACTIVE_MARCH_CTRL_RESET");
    values.push_back(32'h7f07);
    names.push_back("PCS_TTE_STATUS_OFFSET");
    values.push_back(RegTteStatus);
    names.push_back("PCS_TTE_STATUS_RESET");
    values.push_back(0);
    names.push_back("PCS_SCRUB_STATUS_OFFSET");
    values.push_back(RegScrubStatus);
    names.push_back("PCS_SCRUB_STATUS_RESET");
    values.push_back(0);
    names.push_back("PCS_CH_CFG_BASE");
    values.push_back(RegChCfg);
    names.push_back("PCS_CH_CFG_STRIDE");
    values.push_back(4);
    names.push_back("PCS_CH_CFG_RESET");
    values.push_back(5);
    names.push_back("PCS_MARCH_ELEM_BASE");
    values.push_back(RegMarchElem);
    names.push_back("PCS_TTE_ELEM_BASE");
    values.push_back(RegTteElem);
    names.push_back("PCS_MARCH_ELEM_RESET_UNUSED");
    values.push_back(0);
    names.push_back("PCS_TTE_ELEM_RESET_UNUSED");
    values.push_back(0);
    names.push_back("PCS_REF_ADDR_OFFSET");
    values.push_back(RegRefAddr);
    names.push_back("PCS_REF_ADDR_RESET");
    values.push_back(0);
    names.push_back("PCS_REF_WDATA0_OFFSET");
    values.push_back(RegRefWdata0);
    names.push_back("PCS_REF_WDATA1_OFFSET");
    values.push_back(RegRefWdata1);
    names.push_back("PCS_REF_CMD_OFFSET");
    values.push_back(RegRefCmd);
    names.push_back("PCS_REF_CMD_WRITE_SHIFT");
    values.push_back(0);
    names.push_back("PCS_REF_CMD_READ_SHIFT");
    values.push_back(1);
    names.push_back("PCS_REF_RDATA0_OFFSET");
    values.push_back(RegRefRdata0);
    names.push_back("PCS_REF_RDATA1_OFFSET");
    values.push_back(RegRefRdata1);
    names.push_back("PCS_REF_RDATA1_CHECK_SHIFT");
    values.push_back(16);
    names.push_back("PCS_REF_RSTATUS_OFFSET");
    values.push_back(RegRefRstatus);
    names.push_back("PCS_REF_RSTATUS_SYNDROME_SHIFT");
    values.push_back(8);
    names.push_back("PCS_BANK_STATE_BASE");
    values.push_back(RegBankState);
    names.push_back("PCS_BANK_STATE_STRIDE");
    values.push_back(4);
    names.push_back("PCS_ROT_STATUS_OFFSET");
    values.push_back(RegRotStatus);
    names.push_back("PCS_ROT_STATUS_RESET");
    values.push_back(0);
    names.push_back("PCS_CH_COUNTERS_STRIDE");
    values.push_back(ChStride);
    names.push_back("PCS_CH_ACCEPTED_BASE");
    values.push_back(RegChCounters + ChAccepted);
    names.push_back("PCS_CH_REJ_NOSLOT_BASE");
    values.push_back(RegChCounters + ChRejNoslot);
    names.push_back("PCS_CH_REJ_DISABLED_BASE");
    values.push_back(RegChCounters + ChRejDisabled);
    names.push_back("PCS_CH_REJ_NOBANK_BASE");
    values.push_back(RegChCounters + ChRejNobank);
    names.push_back("PCS_CH_REJ_RANGE_BASE");
    values.push_back(RegChCounters + ChRejRange);
    names.push_back("PCS_CH_POISON_HITS_BASE");
    values.push_back(RegChCounters + ChPoisonHits);
    names.push_back("PCS_CH_OVERRUNS_BASE");
    values.push_back(RegChCounters + ChOverruns);
    names.push_back("PCS_CH_STATE_BASE");
    values.push_back(RegChCounters + ChState);
    names.push_back("PCS_ALARM_STATUS_OFFSET");
    values.push_back(RegAlarmStatus);
    names.push_back("PCS_ALARM_ENABLE_OFFSET");
    values.push_back(RegAlarmEnable);
    names.push_back("PCS_ALARM_ENABLE_RESET");
    values.push_back(AlarmMask);
    names.push_back("PCS_ALARM_FORCED");
    values.push_back(6);
    names.push_back("PCS_ALARM_FUSE");
    values.push_back(7);
    names.push_back("PCS_ALARM_BITS");
    values.push_back(AlarmBits);
    names.push_back("PCS_CLASS_FUSE");
    values.push_back(11);
    names.push_back("PCS_CLASS_POWER");
    values.push_back(ClassPower);
    names.push_back("PCS_ALARM_POWER");
    values.push_back(AlarmPowerBit);
    names.push_back("PCS_BOOT_PHASE_POWER");
    values.push_back(5);
    names.push_back("PCS_PWR_CTRL_OFFSET");
    values.push_back(RegPwrCtrl);
    names.push_back("PCS_PWR_CTRL_RESET");
    values.push_back(PwrCtrlReset);
    names.push_back("PCS_PWR_CTRL_GATE_SPARES_SHIFT");
    values.push_back(0);
    names.push_back("PCS_PWR_CTRL_GATE_RETIRED_SHIFT");
    values.push_back(1);
    names.push_back("PCS_PWR_PACE_OFFSET");
    values.push_back(RegPwrPace);
    names.push_back("PCS_PWR_PACE_RESET");
    values.push_back(0);
    names.push_back("PCS_PWR_PACE_WIDTH");
    values.push_back(16);
    names.push_back("PCS_PWR_PACE_UNIT");
    values.push_back(1024);
    names.push_back("PCS_PWR_TIMEOUT_OFFSET");
    values.push_back(RegPwrTimeout);
    names.push_back("PCS_PWR_TIMEOUT_RESET");
    values.push_back(PwrTimeoutReset);
    names.push_back("PCS_PWR_TIMEOUT_WIDTH");
    values.push_back(16);
    names.push_back("PCS_PWR_TIMEOUT_MIN");
    values.push_back(16);
    names.push_back("PCS_ACTIVE_PWR_CTRL_OFFSET");
    values.push_back(RegActivePwrCtrl);
    names.push_back("PCS_ACTIVE_PWR_CTRL_RESET");
    values.push_back(PwrCtrlReset);
    names.push_back("PCS_ROT_STATUS_CHOSEN_BANK_SHIFT");
    values.push_back(8);
    names.push_back("PCS_ROT_STATUS_CHOSEN_SHIFT");
    values.push_back(14);
    names.push_back("PCS_ROT_STATUS_TESTS_DONE_SHIFT");
    values.push_back(16);
    names.push_back("PCS_PACE_STATUS_OFFSET");
    values.push_back(RegPaceStatus);
    names.push_back("PCS_PACE_STATUS_RESET");
    values.push_back(0);
    names.push_back("PCS_PACE_STATUS_CYCLES_WIDTH");
    values.push_back(26);
    names.push_back("PCS_PACE_SLOT_OFFSET");
    values.push_back(RegPaceSlot);
    names.push_back("PCS_PACE_SLOT_RESET");
    values.push_back(0);
    names.push_back("PCS_PACE_SLOT_CYCLES_WIDTH");
    values.push_back(26);
    names.push_back("PCS_PACE_SLOT_MEASURED_SHIFT");
    values.push_back(31);
    names.push_back("PCS_PWR_GATINGS_OFFSET");
    values.push_back(RegPwrGatings);
    names.push_back("PCS_PWR_WAKES_OFFSET");
    values.push_back(RegPwrWakes);
    names.push_back("PCS_PWR_WAKE_FAILS_OFFSET");
    values.push_back(RegPwrWakeFails);
    names.push_back("PCS_PWR_ERRORS_OFFSET");
    values.push_back(RegPwrErrors);
    names.push_back("PCS_BANK_POWER_BASE");
    values.push_back(RegBankPower);
    names.push_back("PCS_BANK_POWER_STRIDE");
    values.push_back(4);
    names.push_back("PCS_BANK_POWER_RESET");
    values.push_back(0);
    names.push_back("PCS_BANK_POWER_STATE_SHIFT");
    values.push_back(0);
    names.push_back("PCS_BANK_POWER_RET_SHIFT");
    values.push_back(2);
    names.push_back("PCS_BANK_POWER_FAULT_SHIFT");
    values.push_back(3);
    names.push_back("PCS_BANK_POWER_SUSPECT_SHIFT");
    values.push_back(4);
    names.push_back("PCS_BANK_POWER_CHOSEN_SHIFT");
    values.push_back(5);
    names.push_back("PCS_BANK_POWER_WAKING_SHIFT");
    values.push_back(6);
    names.push_back("PCS_BANK_POWER_WANT_SHIFT");
    values.push_back(8);
    names.push_back("PCS_BOOT_STATUS_OFFSET");
    values.push_back(RegBootStatus);
    names.push_back("PCS_BOOT_STATUS_RESET");
    values.push_back(0);
    names.push_back("PCS_BOOT_STATUS_TEST_RUN_SHIFT");
    values.push_back(3);
    names.push_back("PCS_BOOT_STATUS_DONE_SHIFT");
    values.push_back(4);
    names.push_back("PCS_BOOT_PHASE_DONE");
    values.push_back(4);
    names.push_back("PCS_BOOT_FUSE_OFFSET");
    values.push_back(RegBootFuse);
    names.push_back("PCS_BOOT_FUSE_REFUSED_SHIFT");
    values.push_back(8);
    names.push_back("PCS_BOOT_REPAIR_OFFSET");
    values.push_back(RegBootRepair);
    names.push_back("PCS_BOOT_REPAIR_CAM_BANKS_SHIFT");
    values.push_back(8);
    names.push_back("PCS_BOOT_REPAIR_RETIRED_SHIFT");
    values.push_back(16);
    names.push_back("PCS_BOOT_CYCLES_OFFSET");
    values.push_back(RegBootCycles);
    names.push_back("PCS_BOOT_RETIRED0_OFFSET");
    values.push_back(RegBootRetired0);
    names.push_back("PCS_BOOT_RETIRED1_OFFSET");
    values.push_back(RegBootRetired1);
    names.push_back("PCS_ROW_MAP_BASE");
    values.push_back(RegRowMap);
    names.push_back("PCS_ROW_MAP_STRIDE");
    values.push_back(4);
    names.push_back("PCS_ROW_ENTRY_SOURCE_SHIFT");
    values.push_back(5);
    names.push_back("PCS_ROW_ENTRY_VALID_SHIFT");
    values.push_back(6);
    names.push_back("PCS_ROW_ENTRY_BAD_SHIFT");
    values.push_back(7);
    names.push_back("PCS_IRQ_STATUS_OFFSET");
    values.push_back(RegIrqStatus);
    names.push_back("PCS_IRQ_ENABLE_OFFSET");
    values.push_back(RegIrqEnable);
    names.push_back("PCS_IRQ_ENABLE_RESET");
    values.push_back(0);
    names.push_back("PCS_FAULT_FORCE_OFFSET");
    values.push_back(RegFaultForce);
    names.push_back("PCS_FIFO_STATUS_OFFSET");
    values.push_back(RegFifoStatus);
    names.push_back("PCS_FIFO_STATUS_RESET");
    values.push_back(32'h100);
    names.push_back("PCS_FIFO_LOST_OFFSET");
    values.push_back(RegFifoLost);
    names.push_back("PCS_FIFO_HEAD_OFFSET");
    values.push_back(RegFifoHead);
    names.push_back("PCS_FIFO_HEAD_ADDR_SHIFT");
    values.push_back(10);
    names.push_back("PCS_FIFO_HEAD_SYNDROME_SHIFT");
    values.push_back(24);
    names.push_back("PCS_FIFO_POP_OFFSET");
    values.push_back(RegFifoPop);
    names.push_back("PCS_COUNT_CLEAR_OFFSET");
    values.push_back(RegCountClear);
    names.push_back("PCS_ERR_COUNT_BASE");
    values.push_back(RegErrCount);
    names.push_back("PCS_ERR_THRESH_BASE");
    values.push_back(RegErrThresh);
    names.push_back("PCS_FI_BANK_SEL_OFFSET");
    values.push_back(RegFiBankSel);
    names.push_back("PCS_FI_BANK_MASK0_OFFSET");
    values.push_back(RegFiBankMask0);
    names.push_back("PCS_FI_BANK_MASK1_OFFSET");
    values.push_back(RegFiBankMask1);
    names.push_back("PCS_FI_BANK_ARM_OFFSET");
    values.push_back(RegFiBankArm);
    names.push_back("PCS_FI_REF_SEL_OFFSET");
    values.push_back(RegFiRefSel);
    names.push_back("PCS_FI_REF_MASK0_OFFSET");
    values.push_back(RegFiRefMask0);
    names.push_back("PCS_FI_REF_MASK1_OFFSET");
    values.push_back(RegFiRefMask1);
    names.push_back("PCS_FI_REF_ARM_OFFSET");
    values.push_back(RegFiRefArm);
    names.push_back("PCS_CAM_ENTRY_BASE");
    values.push_back(RegCamEntry);
    names.push_back("PCS_CAM_STATUS_OFFSET");
    values.push_back(RegCamStatus);
    names.push_back("PCS_CAM_STATUS_RESET");
    values.push_back(32'h10);
    names.push_back("PCS_MEMORY_REF");
    values.push_back(MemRef);
    names.push_back("PCS_CH_BIN_MAP_BASE");
    values.push_back(RegChBinMap);
    names.push_back("PCS_CH_BIN_MAP_STRIDE");
    values.push_back(4);
    names.push_back("PCS_CH_BIN_MAP_RESET");
    values.push_back(0);
    names.push_back("PCS_CH_ACTIVE_MAP_BASE");
    values.push_back(RegChActiveMap);
    names.push_back("PCS_CH_ACTIVE_MAP_STRIDE");
    values.push_back(4);
    names.push_back("PCS_CH_ACTIVE_MAP_RESET");
    values.push_back(0);
    names.push_back("PCS_BIN_MAP_COARSE_SHIFT");
    values.push_back(0);
    names.push_back("PCS_BIN_MAP_ZOOM_SHIFT");
    values.push_back(4);
    names.push_back("PCS_BIN_MAP_FINE_SHIFT");
    values.push_back(8);
    names.push_back("PCS_BIN_MAP_WINDOW_SHIFT");
    values.push_back(16);
    names.push_back("PCS_BIN_MAP_WINDOW_WIDTH");
    values.push_back(15);
    names.push_back("PCS_BIN_MAP_MASK");
    values.push_back(BinMapMask);
    names.push_back("PCS_TUSER_WIDTH");
    values.push_back(37);
    names.push_back("PCS_TUSER_COARSE_SHIFT");
    values.push_back(17);
    names.push_back("PCS_TUSER_ZOOM_SHIFT");
    values.push_back(19);
    names.push_back("PCS_TUSER_FINE_SHIFT");
    values.push_back(20);
    names.push_back("PCS_TUSER_WINDOW_SHIFT");
    values.push_back(22);
    names.push_back("PCS_ALARM_WRAPPER");
    values.push_back(9);
    names.push_back("PCS_ALARM_OVERDUE");
    values.push_back(10);
    names.push_back("PCS_CLASS_WRAP_READ");
    values.push_back(13);
    names.push_back("PCS_CLASS_WRAP_PROTOCOL");
    values.push_back(14);
    names.push_back("PCS_CLASS_WRAP_OVERDUE");
    values.push_back(15);
    names.push_back("PCS_MEMORY_WRAPPER_BASE");
    values.push_back(48);
    names.push_back("PCS_WRAP_GRANT_TIMEOUT_OFFSET");
    values.push_back(RegWrapGrantTimeout);
    names.push_back("PCS_WRAP_GRANT_TIMEOUT_RESET");
    values.push_back(WrapGrantTimeoutReset);
    names.push_back("PCS_WRAP_INFO_OFFSET");
    values.push_back(RegWrapInfo);
    names.push_back("PCS_WRAP_BASE");
    values.push_back(RegWrap);
    names.push_back("PCS_WRAP_STRIDE");
    values.push_back(WrapStride);
    names.push_back("PCS_WRAPPERS_MAX");
    values.push_back(MaxWrappers);
    names.push_back("PCS_WRAP_MODE_BASE");
    values.push_back(RegWrap);
    names.push_back("PCS_WRAP_DEADLINE_BASE");
    values.push_back(RegWrap + 4);
    names.push_back("PCS_WRAP_STATUS_BASE");
    values.push_back(RegWrap + 8);
    names.push_back("PCS_WRAP_DONE_BASE");
    values.push_back(RegWrap + 12);
    names.push_back("PCS_WRAP_FAILS_BASE");
    values.push_back(RegWrap + 16);
    names.push_back("PCS_WRAP_LAST_FAIL_BASE");
    values.push_back(RegWrap + 20);
    names.push_back("PCS_WRAP_ERRORS_BASE");
    values.push_back(RegWrap + 24);
    names.push_back("PCS_WRAP_ACTIVE_BASE");
    values.push_back(RegWrap + 28);
    names.push_back("PCS_WRAP_ERR_TIMEOUT");
    values.push_back(1);
    names.push_back("PCS_WRAP_ERR_OWNED_ACCESS");
    values.push_back(6);
    names.push_back("PCS_MTB_DRAIN_CYCLES");
    values.push_back(32);
    names.push_back("PCS_MTB_RESPONSE_LIMIT");
    values.push_back(32);
    names.push_back("PCS_MTB_ACK_FALL_LIMIT");
    values.push_back(32);
    for (int e = 0; e < 8; e++) begin
      names.push_back($sformatf("PCS_MARCH_ELEM_RESET_%0d", e));
      values.push_back(default_march(e));
    end
    for (int e = 0; e < 7; e++) begin
      names.push_back($sformatf("PCS_TTE_ELEM_RESET_%0d", e));
      values.push_back(default_tte(e));
    end
    foreach (names[i]) check_hdr(names[i], values[i]);
  endfunction

  function automatic bit is_bank_readout(int unsigned offset);
    return offset >= RegBankState && offset < RegBankState + 4 * 2 * NumChannels &&
        ((offset - RegBankState) / 4) % 2 == 1;
  endfunction

  int ref_cmd_read_notes = 0;

  task automatic check_all_values(ref reg_desc_t regs[$], input bit after_init);
    int checked = 0;
    foreach (regs[i]) begin
      logic [31:0] data;
      bit err;
      string what = $sformatf("%s %s", regs[i].name, after_init ? "after init" : "before init");
      rd(regs[i].offset, data, err);
      checked++;
      if (regs[i].access == AccessWo) begin
        if (regs[i].offset == RegRefCmd && !after_init && err) begin
          if (ref_cmd_read_notes++ == 0)
            note("a read of REF_CMD during initialization answers pslverr");
          continue;
        end
        if (err) fail($sformatf("%s: read answered pslverr", what));
        else check_value(what, data, 32'h0);
        continue;
      end
      if (err) begin
        fail($sformatf("%s: read answered pslverr", what));
        continue;
      end
      if (regs[i].after_boot && !after_init) continue;
      check_value(what, data, regs[i].reset, ~regs[i].volatile_mask);
      if (regs[i].offset == RegStatus)
        check_value({what, " init_done"}, data, 32'(after_init), 32'h1);
      if (after_init && is_bank_readout(regs[i].offset)) begin
        check_value({what, " cleared"}, data, 32'h400, 32'h400);
      end
    end
    $display("%s: %0d registers read and compared with their reset values",
             after_init ? "after initialization" : "before initialization", checked);
  endtask

  function automatic logic [31:0] legal_value(int unsigned offset);
    logic [31:0] value = $urandom();
    if (offset >= RegChCfg && offset < RegChCfg + 4 * NumChannels)
      value[2:1] = 2'($urandom_range(0, 2));
    if (offset >= RegMarchElem && offset < RegTteElem + 64 && !value[2]) begin
      value[6:4] = 3'($urandom_range(1, 6));
    end
    if (offset == RegWrapGrantTimeout) begin
      value[7:0]  = 8'($urandom_range(1, 255));
      value[15:8] = 8'($urandom_range(1, 255));
    end
    return value;
  endfunction

  task automatic rw_checks(ref reg_desc_t regs[$]);
    logic [3:0] strobe_list[10] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h5, 4'ha, 4'h0, 4'hf, 4'h3, 4'hc};
    int writes = 0;
    foreach (regs[i]) begin
      logic [31:0] current;
      logic [31:0] value;
      if (regs[i].access != AccessRw && regs[i].access != AccessSh) continue;
      if (regs[i].side_effect) continue;
      value = legal_value(regs[i].offset);
      wr_ok(regs[i].offset, value);
      current = value & regs[i].mask;
      if (is_bin_map(regs[i].offset)) current = bin_map_stored(current);
      rd_check(regs[i].offset, current, $sformatf(
               "%s after full write of 0x%08x", regs[i].name, value));
      foreach (strobe_list[k]) begin
        value = legal_value(regs[i].offset);
        wr_ok(regs[i].offset, value, strobe_list[k]);
        current = merge(current, value, strobe_list[k]) & regs[i].mask;
        if (is_bin_map(regs[i].offset)) current = bin_map_stored(current);
        rd_check(regs[i].offset, current, $sformatf(
                 "%s after write of 0x%08x with pstrb %b", regs[i].name, value, strobe_list[k]));
        writes++;
      end
      if (!(regs[i].offset >= RegMarchElem && regs[i].offset < RegTteElem + 64 && !element_valid(
              regs[i].reset
          ))) begin
        wr_ok(regs[i].offset, regs[i].reset);
      end
    end
    $display("read-write and shadow registers: %0d strobed writes read back", writes);

    // arm bits, with selections that no engine touches after initialization
    wr_ok(RegFiBankSel, 32'h03e8_0000);
    wr_ok(RegFiRefSel, RefWords - 1);
    foreach (regs[i]) begin
      if (regs[i].offset != RegFiBankArm && regs[i].offset != RegFiRefArm) continue;
      wr_ok(regs[i].offset, 32'hffff_fffd);
      rd_check(regs[i].offset, 32'h1, {regs[i].name, " armed for write"});
      wr_ok(regs[i].offset, 32'h2, 4'h0);
      rd_check(regs[i].offset, 32'h1, {regs[i].name, " after write with pstrb 0"});
      wr_ok(regs[i].offset, 32'h2);
      rd_check(regs[i].offset, 32'h2, {regs[i].name, " armed for read"});
      wr_ok(regs[i].offset, 32'h0);
      rd_check(regs[i].offset, 32'h0, {regs[i].name, " disarmed"});
    end
  endtask

  task automatic ro_write_checks(ref reg_desc_t regs[$]);
    int count = 0;
    int absent = 0;
    foreach (regs[i]) begin
      logic [31:0] previous;
      logic [31:0] after;
      if (regs[i].access == AccessAbsent) begin
        wr_ok(regs[i].offset, 32'hffff_ffff);
        rd_check(regs[i].offset, 32'h0, {regs[i].name, " of an absent wrapper after a write"});
        absent++;
        continue;
      end
      if (regs[i].access != AccessRo) continue;
      rd_ok(regs[i].offset, previous);
      wr_err(regs[i].offset, ~previous, {"write to read-only ", regs[i].name});
      rd_ok(regs[i].offset, after);
      check_value({regs[i].name, " after a refused write"}, after, previous,
                  ~regs[i].volatile_mask);
      count++;
    end
    wr_err(RegId, 32'h0, "write to read-only ID with pstrb 0", 4'h0);
    rd_check(RegId, IdValue, "ID after writes");
    $display("read-only registers: %0d writes refused with pslverr and without effect", count);
    $display("absent wrappers: %0d words took writes without pslverr and read zero", absent);
  endtask

  function automatic logic [54:0] peek_ref(int unsigned addr);
    pcs_sram_fault_pkg::sram_word_t word = pcs_sram_fault_pkg::sram_peek(6'(MemRef), addr);
    return word[54:0];
  endfunction

  task automatic ref_write(int unsigned addr, logic [47:0] data);
    wr_ok(RegRefAddr, addr);
    wr_ok(RegRefWdata0, data[31:0]);
    wr_ok(RegRefWdata1, {16'h0, data[47:32]});
    wr_ok(RegRefCmd, 32'h1);
    // the command ends when the store takes the write, which lands a few cycles later
    tick(8);
  endtask

  task automatic ref_read(input int unsigned addr, output logic [47:0] data,
                          output logic [6:0] check, output logic [1:0] state,
                          output logic [6:0] syndrome);
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] status;
    wr_ok(RegRefAddr, addr);
    wr_ok(RegRefCmd, 32'h2);
    rd_ok(RegRefRdata0, word0);
    rd_ok(RegRefRdata1, word1);
    rd_ok(RegRefRstatus, status);
    if (word1[31:23] != 0) fail($sformatf("REF_RDATA1 reserved bits 0x%08x", word1));
    if ((status & ~32'h7f03) != 0) fail($sformatf("REF_RSTATUS reserved bits 0x%08x", status));
    data = {word1[15:0], word0};
    check = word1[22:16];
    state = status[1:0];
    syndrome = status[14:8];
  endtask

  task automatic ref_expect(int unsigned addr, logic [47:0] data, logic [6:0] check,
                            logic [1:0] state, logic [6:0] syndrome, string what);
    logic [47:0] seen_data;
    logic [ 6:0] seen_check;
    logic [ 1:0] seen_state;
    logic [ 6:0] seen_syndrome;
    ref_read(addr, seen_data, seen_check, seen_state, seen_syndrome);
    $display(
        "%s: REF_CMD read of word %0d gives data 0x%012x check 0x%02x state %0d syndrome 0x%02x",
        what, addr, seen_data, seen_check, seen_state, seen_syndrome);
    if (seen_data !== data || seen_check !== check || seen_state !== state ||
        seen_syndrome !== syndrome) begin
      fail($sformatf(
           "%s: expected data 0x%012x check 0x%02x state %0d syndrome 0x%02x",
           what,
           data,
           check,
           state,
           syndrome
           ));
    end
  endtask

  task automatic wo_checks();
    logic [31:0] data;
    int unsigned word = 77;
    logic [47:0] value = 48'h1234_dead_beef;
    logic [54:0] stored;
    rd_check(RegCommit, 0, "COMMIT read");
    rd_check(RegRefCmd, 0, "REF_CMD read");
    rd_check(RegFifoPop, 0, "FIFO_POP read");
    rd_check(RegCountClear, 0, "COUNT_CLEAR read");
    wr_ok(RegFifoPop, 32'h1);
    rd_check(RegFifoStatus, 32'h100, "FIFO_STATUS after a pop of the empty FIFO");
    rd_check(RegFifoLost, 0, "FIFO_LOST after a pop of the empty FIFO");
    wr_ok(RegCountClear, 32'hffff);
    for (int k = 0; k < 16; k++) rd_check(RegErrCount + 4 * k, 0, $sformatf("ERR_COUNT[%0d]", k));

    // reference window round trip
    wr_ok(RegRefAddr, word);
    wr_ok(RegRefWdata0, value[31:0]);
    wr_ok(RegRefWdata1, {16'hffff, value[47:32]});
    rd_check(RegRefWdata1, {16'h0, value[47:32]}, "REF_WDATA1 reserved bits");
    wr_ok(RegRefCmd, 32'h1);
    $display("REF_CMD write took %0d wait states", last_waits);
    tick(8);
    stored = peek_ref(word);
    if (stored !== encode(value, 14'(word))) begin
      fail($sformatf(
           "reference word %0d stored 0x%014x, expected 0x%014x",
           word,
           stored,
           encode(
               value, 14'(word)
           )
           ));
    end
    wr_ok(RegRefCmd, 32'h2);
    $display("REF_CMD read took %0d wait states", last_waits);
    rd_check(RegRefRdata0, value[31:0], "REF_RDATA0 after read");
    rd_check(RegRefRdata1, {9'h0, check_bits(value, 14'(word)), value[47:32]},
             "REF_RDATA1 after read");
    rd_check(RegRefRstatus, 0, "REF_RSTATUS after read");
    rd_check(RegRefCmd, 0, "REF_CMD read after commands");
  endtask

  task automatic w1c_checks();
    rd_check(RegAlarmStatus, 0, "ALARM_STATUS after init");
    rd_check(RegIrqStatus, 0, "IRQ_STATUS after init");
    wr_ok(RegFaultForce, 32'hffff_ffff);
    rd_check(RegFaultForce, 32'h1, "FAULT_FORCE reserved bits");
    tick(20);
    rd_check(RegAlarmStatus, 32'h40, "ALARM_STATUS with FAULT_FORCE");
    rd_check(RegIrqStatus, 32'h1, "IRQ_STATUS with FAULT_FORCE", 32'h1);
    if (fault_o !== 2'b10) fail($sformatf("fault_o %b with FAULT_FORCE", fault_o));
    wr_ok(RegAlarmStatus, 32'h40);
    rd_check(RegAlarmStatus, 32'h40, "ALARM_STATUS cleared while FAULT_FORCE is 1");
    wr_ok(RegFaultForce, 32'h0);
    wr_ok(RegAlarmStatus, 32'h40, 4'h0);
    rd_check(RegAlarmStatus, 32'h40, "ALARM_STATUS after W1C with pstrb 0");
    wr_ok(RegAlarmStatus, 32'hffff_ffbf);
    rd_check(RegAlarmStatus, 32'h40, "ALARM_STATUS after writing ones to other bits");
    wr_ok(RegAlarmStatus, 32'h40, 4'h1);
    rd_check(RegAlarmStatus, 32'h0, "ALARM_STATUS after W1C");
    tick(16);
    if (fault_o !== 2'b01)
      fail($sformatf("fault_o %b 16 cycles after the alarm was cleared", fault_o));
    wr_ok(RegIrqStatus, 32'h1, 4'h0);
    rd_check(RegIrqStatus, 32'h1, "IRQ_STATUS after W1C with pstrb 0", 32'h1);
    wr_ok(RegIrqStatus, 32'hffff_fffe);
    rd_check(RegIrqStatus, 32'h1, "IRQ_STATUS after writing ones to other bits", 32'h1);
    wr_ok(RegIrqStatus, 32'hffff_ffff);
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS after W1C");
    $display("W1C: ALARM_STATUS and IRQ_STATUS set, held, masked by pstrb and cleared");
  endtask

  task automatic pslverr_checks();
    logic [31:0] data;
    bit err;
    int unsigned word = 300;
    logic [54:0] stored = peek_ref(word);
    logic [47:0] value = 48'hcafe_0123_4567;
    int last_channel = NumChannels - 1;

    // reference commands
    wr_ok(RegRefAddr, word);
    wr_ok(RegRefWdata0, value[31:0]);
    wr_ok(RegRefWdata1, value[47:32]);
    wr_err(RegRefCmd, 32'h3, "REF_CMD with both command bits");
    wr_err(RegRefCmd, 32'h0, "REF_CMD with neither command bit");
    wr_err(RegRefCmd, 32'h1, "REF_CMD write bit without its byte strobe", 4'h0);
    wr_err(RegRefCmd, 32'hffff_fffc, "REF_CMD with only unused bits");
    if (peek_ref(word) !== stored) fail("an erroring REF_CMD changed the reference store");
    rd_check(RegRefRdata0, 32'hbeef, "REF_RDATA0 after erroring commands", 32'h0000_ffff);
    if (RefWords < 16384) begin
      wr_ok(RegRefAddr, RefWords + 7);
      rd_check(RegRefAddr, RefWords + 7, "REF_ADDR beyond the store");
      wr_err(RegRefCmd, 32'h1, "REF_CMD write beyond the reference store");
      wr_err(RegRefCmd, 32'h2, "REF_CMD read beyond the reference store");
      if (peek_ref(7) !== encode(48'h0, 14'd7)) fail("write beyond the store reached word 7");
      rd_check(RegRefRdata0, 32'hbeef, "REF_RDATA0 after an out-of-range read", 32'h0000_ffff);
      $display("REF_ADDR %0d is outside the %0d-word store and refused", RefWords + 7, RefWords);
    end else begin
      wr_ok(RegRefAddr, 32'hffff_ffff);
      rd_check(RegRefAddr, 32'h3fff, "REF_ADDR reserved bits");
      ref_expect(16383, 48'h0, check_bits(48'h0, 14'h3fff), 2'd0, 7'h0, "last reference word");
    end

    // channel configuration with length code 3
    wr_ok(RegChCfg + 4 * last_channel, 32'h3);
    wr_err(RegChCfg + 4 * last_channel, 32'h7, "CH_CFG length code 3");
    wr_err(RegChCfg + 4 * last_channel, 32'h6, "CH_CFG length code 3, disabled");
    rd_check(RegChCfg + 4 * last_channel, 32'h3, "CH_CFG after refused writes");
    wr(RegChCfg + 4 * last_channel, 32'h7, err, 4'h0);
    if (err) note("CH_CFG write of length code 3 with pstrb 0 answered pslverr");
    rd_check(RegChCfg + 4 * last_channel, 32'h3, "CH_CFG after a write with pstrb 0");
    wr_ok(RegChCfg + 4 * last_channel, 32'h5);

    // program elements
    for (int table_index = 0; table_index < 2; table_index++) begin
      int unsigned base = table_index == 0 ? RegMarchElem : RegTteElem;
      string name = table_index == 0 ? "MARCH_ELEM" : "TTE_ELEM";
      int unsigned addr = base + 4 * 3;
      logic [31:0] previous;
      rd_ok(addr, previous);
      wr_err(addr, 32'h0000_0000, {name, " op count 0"});
      wr_err(addr, 32'h0000_0070, {name, " op count 7"});
      wr_err(addr, 32'h0000_1f78, {name, " op count 7 with operations"});
      wr_err(addr, 32'h0000_0080, {name, " op count 0 with an operation"});
      rd_check(addr, previous, {name, "[3] after refused writes"});
      wr_ok(addr, 32'h0000_0004);
      rd_check(addr, 32'h0000_0004, {name, "[3] pause element with op count 0"});
      wr_ok(addr, 32'h0001_0074);
      rd_check(addr, 32'h0001_0074, {name, "[3] pause element with op count 7"});
      wr_ok(addr, 32'h0000_0060);
      rd_check(addr, 32'h0000_0060, {name, "[3] op count 6"});
      wr_ok(addr, previous);
      // byte 0 of pwdata would be refused, the merged element is valid
      wr_ok(base + 4, 32'h0000_0620);
      wr(base + 4, 32'hffff_ff00, err, 4'he);
      if (err)
        note($sformatf(
             "%s write with an invalid pwdata byte 0 that pstrb leaves out answered pslverr", name
             ));
      else rd_check(base + 4, 32'hffff_ff20, {name, "[1] after a write merged by pstrb"});
      wr_ok(base + 4, table_index == 0 ? default_march(1) : default_tte(1));
    end
    $display("pslverr: REF_CMD commands and range, CH_CFG length 3 and element op counts refused");
  endtask

  task automatic scan_checks(ref reg_desc_t regs[$]);
    bit mapped[int unsigned];
    logic [31:0] snapshot[int unsigned];
    int mapped_count = 0;
    int unmapped_count = 0;
    int beyond_build = 0;
    foreach (regs[i]) mapped[regs[i].offset] = 1'b1;

    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      logic [31:0] data;
      bit err;
      rd(addr, data, err);
      if (mapped.exists(addr)) begin
        mapped_count++;
        if (err) fail($sformatf("read of mapped address 0x%03x answered pslverr", addr));
      end else begin
        unmapped_count++;
        if ((addr >= RegChCfg && addr < RegChCfg + 64) || (addr >= RegBankState && addr < RegRotStatus) ||
            (addr >= RegBankPower && addr < RegChCounters) ||
            (addr >= RegChCounters && addr < RegChCounters + 16 * ChStride) ||
            (addr >= RegChBinMap && addr < RegChActiveMap + 64)) begin
          beyond_build++;
        end
        if (!err) fail($sformatf("read of unmapped address 0x%03x gave no pslverr", addr));
      end
    end

    foreach (regs[i]) begin
      if (regs[i].access == AccessWo || regs[i].volatile_mask != 0) continue;
      rd_ok(regs[i].offset, snapshot[regs[i].offset]);
    end
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      bit err;
      if (mapped.exists(addr)) continue;
      wr(addr, 32'h5a5a_5a5a, err);
      if (!err) fail($sformatf("write to unmapped address 0x%03x gave no pslverr", addr));
    end
    foreach (snapshot[addr]) begin
      logic [31:0] data;
      rd_ok(addr, data);
      check_value($sformatf("register 0x%03x after writes to every unmapped address", addr), data,
                  snapshot[addr]);
    end
    $display(
        "address scan: %0d mapped, %0d unmapped (%0d of them per-channel or per-bank beyond the build), all unmapped reads and writes refused",
        mapped_count, unmapped_count, beyond_build);

    // address bits 1:0 are ignored
    for (int low = 1; low < 4; low++)
      rd_check(RegId + low, IdValue, $sformatf("ID at byte offset %0d", low));
    wr_ok(RegAlarmEnable + 3, 32'h0000_0055);
    rd_check(RegAlarmEnable, 32'h55, "ALARM_ENABLE written at byte offset 3");
    wr_ok(RegAlarmEnable, AlarmMask);
  endtask

  task automatic commit_checks();
    logic [31:0] channel_mask = (NumChannels >= 32) ? '1 : (32'h1 << NumChannels) - 1;
    rd_check(RegCommitPending, 0, "COMMIT_PENDING previous commit");
    wr_ok(RegCommit, 32'hffff_ffff, 4'h0);
    rd_check(RegCommitPending, 0, "COMMIT_PENDING after COMMIT with pstrb 0");
    rd_check(RegStatus, 32'h0, "STATUS.global_pending after COMMIT with pstrb 0", 32'h4);
    wr_ok(RegCommit, 32'hffff_ffff);
    rd_check(RegCommitPending, channel_mask, "COMMIT_PENDING after COMMIT of all ones");
    rd_check(RegStatus, 32'h4, "STATUS.global_pending after COMMIT", 32'h4);
    rd_check(RegCommit, 0, "COMMIT read after a commit");
  endtask

  // boot results once STATUS.init_done reads 1; the boot time lies between the reference clear
  // and the read that first showed init_done, less the pipeline from boot_done_o to STATUS
  task automatic boot_checks();
    logic [31:0] cycles;
    logic [31:0] again;
    longint lower = (RefWords > 1088) ? RefWords : 1088;
    longint upper = init_done_cycle - release_cycle;
    rd_check(RegBootStatus, 32'h14, "BOOT_STATUS after boot without the test");
    if (boot_done_o !== 1'b1) fail("boot_done_o low while STATUS.init_done reads 1");
    if (fuse_words_served != 2 * NumBanks) begin
      fail($sformatf("boot read %0d fuse words, expected %0d", fuse_words_served, 2 * NumBanks));
    end
    rd_ok(RegBootCycles, cycles);
    if (cycles < lower || cycles > upper || cycles + 8 < init_last_zero - release_cycle) begin
      fail($sformatf(
           "BOOT_CYCLES %0d outside %0d to %0d (last STATUS.init_done 0 read done at r+%0d)",
           cycles,
           lower,
           upper,
           init_last_zero - release_cycle
           ));
    end
    wr_err(RegBootCycles, ~cycles, "write to read-only BOOT_CYCLES");
    tick(20);
    rd_check(RegBootCycles, cycles, "BOOT_CYCLES holds after boot");
    $display("boot: %0d fuse words read, %0d records loaded, BOOT_CYCLES %0d (from %0d to %0d)",
             fuse_words_served, fuse_loaded(NumChannels, NumSpares), cycles, lower, upper);
  endtask

  task automatic test_reset_values();
    reg_desc_t regs[$];
    logic [31:0] data;
    bit err;
    build_map(NumChannels, NumSpares, regs);
    watchdog_limit = 200_000;
    check_header();

    do_reset(4);
    if (!pcs_sram_fault_pkg::sram_exists(
            6'(MemRef)
        ) || pcs_sram_fault_pkg::sram_words(
            6'(MemRef)
        ) != RefWords) begin
      fail($sformatf("reference store memory %0d missing or not %0d words", MemRef, RefWords));
    end
    check_all_values(regs, 1'b0);

    // reference commands during initialization
    wr_ok(RegRefAddr, 5);
    wr_ok(RegRefWdata0, 32'h1234_5678);
    wr_err(RegRefCmd, 32'h1, "REF_CMD write during initialization");
    wr_err(RegRefCmd, 32'h2, "REF_CMD read during initialization");
    rd_check(RegRefRdata0, 0, "REF_RDATA0 after REF_CMD during initialization");
    rd_check(RegRefRdata1, 0, "REF_RDATA1 after REF_CMD during initialization");
    rd_check(RegRefRstatus, 0, "REF_RSTATUS after REF_CMD during initialization");
    wr_ok(RegAlarmEnable, 32'h2a);
    rd_check(RegAlarmEnable, 32'h2a, "ALARM_ENABLE written during initialization");
    wr_ok(RegAlarmEnable, AlarmMask);
    rd_ok(RegStatus, data);
    if (data[0]) fail("initialization finished previous the checks meant for it were done");
    $display(
        "before initialization: REF_CMD refused, registers accessible, done at cycle %0d after release",
        cycle - release_cycle);

    wait_init();
    boot_checks();
    if (peek_ref(5) !== encode(48'h0, 14'd5))
      fail("reference word 5 not the cleared word after init");
    wr_ok(RegRefAddr, 0);
    wr_ok(RegRefWdata0, 0);
    check_all_values(regs, 1'b1);
    rw_checks(regs);
    ro_write_checks(regs);
    wo_checks();
    w1c_checks();
    pslverr_checks();
    scan_checks(regs);
    commit_checks();
    report_wait_states();
  endtask

  task automatic report_wait_states();
    $display(
        "wait states: %0d read and %0d write addresses differ from one (five on W1C, FIFO_POP and COUNT_CLEAR writes), REF_CMD not counted",
        read_waits.size(), write_waits.size());
  endtask

  // commit against slot boundaries

  function automatic logic [31:0] model_cfg(int c);
    return {29'h0, 2'(m_length[c]), m_enable[c]};
  endfunction

  task automatic check_channel(int c, string what);
    int unsigned counters[7] = '{
        ChState,
        ChAccepted,
        ChRejNoslot,
        ChRejDisabled,
        ChRejRange,
        ChRejNobank,
        ChOverruns
    };
    string names[7] = '{
        "CH_STATE",
        "CH_ACCEPTED",
        "CH_REJ_NOSLOT",
        "CH_REJ_DISABLED",
        "CH_REJ_RANGE",
        "CH_REJ_NOBANK",
        "CH_OVERRUNS"
    };
    logic [31:0] expected[7];
    expected[0] = m_in_slot[c] ?
        {16'(m_seq[c]), 11'h0, 1'b1, 2'(m_length[c]), m_enable[c], m_in_slot[c]} : 32'h10;
    expected[1] = 32'(m_accepted[c]);
    expected[2] = 32'(m_noslot[c]);
    expected[3] = 32'(m_disabled[c]);
    expected[4] = 32'(m_range[c]);
    expected[5] = 32'h0;
    expected[6] = 32'h0;
    for (int k = 0; k < 7; k++) begin
      rd_check(ch_addr(c, counters[k]), expected[k], $sformatf("%s: %s[%0d]", what, names[k], c),
               k == 0 ? 32'hffff_001f : 32'hffff_ffff);
    end
  endtask

  task automatic check_commit_state(string what);
    int unsigned addrs[5] = '{
        RegCommitPending,
        RegStatus,
        RegActiveTestCtrl,
        RegActiveMarchCtrl,
        RegActivePwrCtrl
    };
    string names[5] = '{
        "COMMIT_PENDING",
        "STATUS.global_pending",
        "ACTIVE_TEST_CTRL",
        "ACTIVE_MARCH_CTRL",
        "ACTIVE_PWR_CTRL"
    };
    logic [31:0] expected[5];
    logic [31:0] masks[5] = '{32'hffff_ffff, 32'h4, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff};
    expected[0] = 32'h0;
    for (int c = 0; c < NumChannels; c++) expected[0][c] = m_pending[c];
    expected[1] = {29'h0, m_global_pending, 2'h0};
    expected[2] = m_active_test & 32'h7;
    expected[3] = m_active_march & 32'h7f0f;
    expected[4] = m_active_pwr & 32'h3;
    for (int k = 0; k < 5; k++) rd_check(addrs[k], expected[k], {what, ": ", names[k]}, masks[k]);
  endtask

  function automatic void expect_model(bit condition, string what);
    if (!condition) fail({"testbench model disagrees with the rule: ", what});
  endfunction

  int write_wait_states = 0;

  task automatic boundary(int c, int bin = -1);
    longint b = cycle + 10;
    schedule_slot(b, c);
    if (bin >= 0) schedule_event(b, c, bin);
    wait_until(b + 8);
  endtask

  // a commit that completes in cycle c, with the slot start of the channel in c + offset
  task automatic commit_case(string kind, int offset, logic [31:0] new_cfg, int bin);
    int x = (NumChannels > 5) ? 5 : 1;
    logic [31:0] old_cfg = model_cfg(x);
    longint start;
    longint done;
    longint b;
    longint accepted0 = m_accepted[x];
    longint range0 = m_range[x];
    longint disabled0 = m_disabled[x];
    logic [31:0] seen_accepted;
    logic [31:0] seen_range;
    logic [31:0] seen_disabled;
    bit applied;

    wr_ok(RegChCfg + 4 * x, new_cfg);
    quiet();
    start = cycle + 8;
    done = start + 2 + write_wait_states;
    b = done + offset;
    schedule_event(b - 1, x, bin);
    schedule_slot(b, x);
    schedule_event(b, x, bin);
    schedule_event(b + 1, x, bin);
    schedule_event(b + 2, x, 4);
    wait_until(start);
    wr_ok(RegCommit, 32'h1 << x);
    if (last_done != done)
      fail($sformatf("COMMIT completed in cycle %0d, planned %0d", last_done, done));
    wait_until(b + 8);
    applied = (model_cfg(x) == new_cfg);
    expect_model(applied == (offset >= 1), $sformatf("%s offset %0d", kind, offset));
    check_channel(x, $sformatf("%s commit, slot start at c%s", kind, sgn(offset)));
    check_commit_state($sformatf("%s commit, slot start at c%s", kind, sgn(offset)));
    rd_ok(ch_addr(x, ChAccepted), seen_accepted);
    rd_ok(ch_addr(x, ChRejRange), seen_range);
    rd_ok(ch_addr(x, ChRejDisabled), seen_disabled);
    $display(
        "%s 0x%0x->0x%0x: COMMIT done in cycle %0d, slot start in %0d (c%s): CH_STATE shows 0x%0x, expected %s; events bin %0d at b-1, b, b+1 and bin 4 at b+2: accepted +%0d, range +%0d, disabled +%0d (expected +%0d, +%0d, +%0d)",
        kind, old_cfg, new_cfg, done, b, sgn(offset), model_cfg(x), applied ? "new" : "old", bin,
        seen_accepted - 32'(accepted0), seen_range - 32'(range0), seen_disabled - 32'(disabled0),
        m_accepted[x] - accepted0, m_range[x] - range0, m_disabled[x] - disabled0);
    if (!applied) begin
      quiet();
      boundary(x, bin);
      expect_model(model_cfg(x) == new_cfg, $sformatf("%s offset %0d next boundary", kind, offset));
      check_channel(x, $sformatf("%s commit c%s, next boundary", kind, sgn(offset)));
      check_commit_state($sformatf("%s commit c%s, next boundary", kind, sgn(offset)));
      $display("%s c%s: commit stayed pending and was applied at the next boundary", kind, sgn(
               offset));
    end
  endtask

  // a shadow write that completes in cycle c while a commit is pending
  // a pending channel committed again in cycle b + delta of its slot start b
  task automatic recommit_case(int delta);
    int x = (NumChannels > 5) ? 5 : 1;
    longint start;
    longint done;
    longint b;
    logic [31:0] pending;
    wr_ok(RegChCfg + 4 * x, 32'h1);
    wr_ok(RegCommit, 32'h1 << x);
    quiet();
    start = cycle + 8;
    done = start + 2 + write_wait_states;
    b = done - delta;
    schedule_slot(b, x);
    schedule_event(b, x, 1500);
    wait_until(start);
    wr_ok(RegCommit, 32'h1 << x);
    if (last_done != done)
      fail($sformatf("COMMIT completed in cycle %0d, planned %0d", last_done, done));
    wait_until(b + 8);
    expect_model(m_pending[x] == (delta >= 0) && m_length[x] == 0, $sformatf(
                 "recommit delta %0d", delta));
    rd_ok(RegCommitPending, pending);
    $display(
        "pending channel committed again in cycle %0d, slot start in %0d: 1,024 bins applied, COMMIT_PENDING 0x%04x after the boundary",
        done, b, pending);
    check_channel(x, $sformatf("second commit in cycle b%s", sgn(delta)));
    check_commit_state($sformatf("second commit in cycle b%s", sgn(delta)));
    quiet();
    boundary(x, 1500);
    expect_model(!m_pending[x], $sformatf("recommit delta %0d, next boundary", delta));
    check_commit_state($sformatf("second commit in cycle b%s, next boundary", sgn(delta)));
    wr_ok(RegChCfg + 4 * x, 32'h5);
    wr_ok(RegCommit, 32'h1 << x);
    quiet();
    boundary(x);
    check_channel(x, "restore after second commit");
  endtask

  task automatic shadow_case(int offset);
    int x = (NumChannels > 5) ? 5 : 1;
    longint start;
    longint done;
    longint b;
    wr_ok(RegChCfg + 4 * x, 32'h1);
    wr_ok(RegCommit, 32'h1 << x);
    quiet();
    start = cycle + 8;
    done = start + 2 + write_wait_states;
    b = done + offset;
    schedule_slot(b, x);
    schedule_event(b, x, 1500);
    schedule_event(b + 1, x, 1500);
    wait_until(start);
    wr_ok(RegChCfg + 4 * x, 32'h3);
    if (last_done != done)
      fail($sformatf("CH_CFG write completed in cycle %0d, planned %0d", last_done, done));
    wait_until(b + 8);
    expect_model(m_length[x] == (offset >= 1 ? 1 : 0), $sformatf("shadow offset %0d", offset));
    check_channel(x, $sformatf("CH_CFG write at c with slot start at c%s", sgn(offset)));
    check_commit_state($sformatf("CH_CFG write at c with slot start at c%s", sgn(offset)));
    $display(
        "pending commit, CH_CFG 1,024 -> 2,048 bins written in cycle %0d, slot start in %0d: length %0d bins applied",
        done, b, length_bins(m_length[x]));
    wr_ok(RegChCfg + 4 * x, 32'h5);
    wr_ok(RegCommit, 32'h1 << x);
    quiet();
    boundary(x);
    check_channel(x, "restore after shadow case");
  endtask

  task automatic global_cases();
    int lo = (NumChannels > 5) ? 2 : 0;
    int hi = (NumChannels > 5) ? 9 : 3;
    longint b;
    longint read_done[$];
    logic [31:0] read_value[$];

    // applied at the boundary of the lowest channel of the mask; gating of retired banks off
    // and a pace, with spares never gated, so that rotation carries on
    wr_ok(RegMarchCtrl, 32'h0103);
    wr_ok(RegTestCtrl, 32'h0);
    wr_ok(RegPwrCtrl, 32'h0);
    wr_ok(RegPwrPace, 32'h0040);
    wr_ok(RegPwrTimeout, 32'h0200);
    check_commit_state("global values written, no commit");
    wr_ok(RegCommit, (32'h1 << lo) | (32'h1 << hi));
    check_commit_state("global commit pending");
    quiet();
    b = cycle + 12;
    schedule_slot(b, hi);
    while (cycle < b + 10) begin
      logic [31:0] data;
      rd_ok(RegCommitPending, data);
      read_done.push_back(last_done);
      read_value.push_back(data);
    end
    foreach (read_done[i]) begin
      $display("COMMIT_PENDING read done in cycle b%s: 0x%04x", sgn(read_done[i] - b),
               read_value[i]);
      if (read_done[i] <= b && !read_value[i][hi]) begin
        fail($sformatf(
             "COMMIT_PENDING bit %0d clear in a read done in cycle b%s", hi, sgn(read_done[i] - b)
             ));
      end
      if (read_done[i] >= b + 3 && read_value[i][hi]) begin
        fail($sformatf(
             "COMMIT_PENDING bit %0d still set in a read done in cycle b%s",
             hi,
             sgn(
                 read_done[i] - b
             )
             ));
      end
      if (!read_value[i][lo])
        fail("COMMIT_PENDING bit of the lowest channel cleared by another channel");
    end
    wait_until(b + 20);
    expect_model(m_active_march == 32'h7f07 && m_global_pending, "global after higher channel");
    check_channel(hi, "global commit, higher channel boundary");
    check_commit_state("global commit, higher channel boundary");
    quiet();
    boundary(lo);
    expect_model(
        m_active_march == 32'h0103 && m_active_test == 0 && m_active_pwr == 0 && !m_global_pending,
        "global after lowest channel");
    check_channel(lo, "global commit, lowest channel boundary");
    check_commit_state("global commit, lowest channel boundary");
    pace_check("global commit, lowest channel boundary", 32'h40);
    $display(
        "global commit of channels %0d and %0d: MARCH_CTRL 0x0103 and TEST_CTRL 0 in force after channel %0d's boundary, not after channel %0d's",
        lo, hi, lo, hi);

    // global commit completing in cycle c, boundary in c and c + 1
    for (int offset = 0; offset < 2; offset++) begin
      logic [31:0] value = (offset == 0) ? 32'h7f05 : 32'h0205;
      longint start;
      longint done;
      logic [31:0] active;
      wr_ok(RegMarchCtrl, value);
      wr_ok(RegTestCtrl, 32'h1);
      quiet();
      start = cycle + 8;
      done = start + 2 + write_wait_states;
      b = done + offset;
      schedule_slot(b, lo);
      wait_until(start);
      wr_ok(RegCommit, 32'h1 << lo);
      if (last_done != done)
        fail($sformatf("COMMIT completed in cycle %0d, planned %0d", last_done, done));
      wait_until(b + 8);
      expect_model((m_active_march == value) == (offset == 1), $sformatf("global offset %0d", offset
                   ));
      rd_ok(RegActiveMarchCtrl, active);
      $display(
          "global commit done in cycle %0d, boundary of channel %0d in c%s: ACTIVE_MARCH_CTRL 0x%04x (written 0x%04x)",
          done, lo, sgn(offset), active, value);
      check_commit_state($sformatf("global commit, boundary at c%s", sgn(offset)));
      if (offset == 0) begin
        quiet();
        boundary(lo);
        expect_model(m_active_march == value, "global offset 0 next boundary");
        check_commit_state("global commit at the boundary cycle, next boundary");
      end
    end

    // a second commit while one is pending keeps the first mask's lowest channel
    wr_ok(RegMarchCtrl, 32'h0305);
    wr_ok(RegPwrCtrl, 32'h0);
    wr_ok(RegCommit, 32'h1 << hi);
    wr_ok(RegMarchCtrl, 32'h0405);
    wr_ok(RegPwrCtrl, 32'h2);
    wr_ok(RegCommit, 32'h1 << lo);
    check_commit_state("second commit while pending");
    quiet();
    boundary(lo);
    expect_model(m_active_march == 32'h0205 && m_global_pending, "replace, lower channel");
    check_commit_state("second commit, boundary of the second mask's channel");
    quiet();
    boundary(hi);
    expect_model(m_active_march == 32'h0405 && m_active_pwr == 32'h2 && !m_global_pending,
                 "replace, first channel");
    check_commit_state("second commit, boundary of the first mask's channel");
    $display(
        "second commit while pending: values 0x0405 of the later write put in force at channel %0d's boundary",
        hi);

    // a repeated commit of a pending channel
    wr_ok(RegChCfg + 4 * lo, 32'h3);
    wr_ok(RegCommit, 32'h1 << lo);
    wr_ok(RegChCfg + 4 * lo, 32'h1);
    wr_ok(RegCommit, 32'h1 << lo);
    quiet();
    boundary(lo, 1500);
    expect_model(m_length[lo] == 0 && !m_pending[lo], "repeated commit");
    check_channel(lo, "repeated commit");
    check_commit_state("repeated commit");

    // restore the defaults
    wr_ok(RegMarchCtrl, 32'h7f07);
    wr_ok(RegTestCtrl, 32'h1);
    wr_ok(RegPwrCtrl, PwrCtrlReset);
    wr_ok(RegPwrPace, 32'h0);
    wr_ok(RegPwrTimeout, PwrTimeoutReset);
    wr_ok(RegChCfg + 4 * lo, 32'h5);
    wr_ok(RegCommit, 32'h1 << lo);
    quiet();
    boundary(lo);
    check_commit_state("defaults restored");
    pace_check("defaults restored", 32'h0);
    rd_check(RegPwrGatings, 0, "PWR_GATINGS after the commit cases");
    rd_check(RegPwrWakes, 0, "PWR_WAKES after the commit cases");
    rd_check(RegPwrErrors, 0, "PWR_ERRORS after the commit cases");
    if (pwr_requests != 0) fail($sformatf("%0d power requests with no bank to gate", pwr_requests));
  endtask

  // the pace in force is the smaller of PWR_PACE in cycles and the measured slot length, or
  // PWR_PACE alone while no slot length has been measured, and zero with PWR_PACE zero
  task automatic pace_check(string what, logic [31:0] pace);
    logic [31:0] slot;
    logic [31:0] in_force;
    logic [31:0] expected;
    rd_ok(RegPaceSlot, slot);
    rd_ok(RegPaceStatus, in_force);
    expected = pace << 10;
    if (pace != 0 && slot[31] && slot[25:0] < expected) expected = 32'(slot[25:0]);
    if (slot[30:26] != 0) fail($sformatf("%s: PACE_SLOT reserved bits 0x%08x", what, slot));
    check_value({what, ": PACE_STATUS"}, in_force, expected);
    $display("%s: PWR_PACE 0x%0x, PACE_SLOT 0x%08x, PACE_STATUS %0d cycles", what, pace, slot,
             in_force);
  endtask

  task automatic test_commit();
    int x = (NumChannels > 5) ? 5 : 1;
    int lo = (NumChannels > 5) ? 2 : 0;
    int hi = (NumChannels > 5) ? 9 : 3;
    watchdog_limit = 600_000;
    do_reset(4);
    wait_init();
    wr_ok(RegErrThresh + 4 * 15, 32'h0);
    write_wait_states = last_waits;
    $display("APB writes complete after %0d wait states; commit cycles are planned with that",
             write_wait_states);
    boundary(x);
    boundary(lo);
    boundary(hi);
    check_channel(x, "first boundary");
    check_commit_state("after first boundaries");

    // length 4,096 -> 1,024 -> 4,096 bins at offsets -1 to 2, then disable and enable at 0 and 1
    for (int k = 0; k < 12; k++) begin
      bit is_length = k < 8;
      int offset = is_length ? k / 2 - 1 : (k - 8) / 2;
      logic [31:0] cfg = (k % 2 == 1) ? 32'h5 : (is_length ? 32'h1 : 32'h4);
      commit_case(is_length ? "length" : "enable", offset, cfg, is_length ? 3000 : 100);
    end
    for (int offset = 0; offset <= 1; offset++) shadow_case(offset);
    for (int delta = -1; delta <= 1; delta++) recommit_case(delta);
    global_cases();

    quiet();
    for (int c = 0; c < NumChannels; c++) check_channel(c, "end of test");
    $display("commit test: %0d packets checked", packets_seen);
  endtask

  // bin maps

  // k = 1 with a 2,048-bin window of 62.5 ps from t = 4096, and k = 2 without zoom
  localparam logic [31:0] MapZoom = 32'h1000_0011;
  localparam logic [31:0] MapWide = 32'h0000_0002;

  task automatic map_readback_checks();
    int x = NumChannels - 1;
    logic [31:0] all_ones[4] = '{32'h7fff_0013, 32'h7ffe_0113, 32'h7ffc_0213, 32'h7ff8_0313};
    bit err;

    // unused bits read zero and the low f bits of the window are stored as zero, at every f
    for (int f = 0; f < 4; f++) begin
      wr_ok(RegChBinMap + 4 * x, 32'hffff_fcff | (32'(f) << 8));
      rd_check(RegChBinMap + 4 * x, all_ones[f], $sformatf("CH_BIN_MAP[%0d] all ones, f %0d", x, f
               ));
    end

    // byte strobes: the rule applies to the merged value, with the new f
    wr_ok(RegChBinMap + 4 * x, 32'h1235_0000);
    rd_check(RegChBinMap + 4 * x, 32'h1235_0000, "CH_BIN_MAP window 0x1235, f 0");
    wr_ok(RegChBinMap + 4 * x, 32'hffff_03ff, 4'h2);
    rd_check(RegChBinMap + 4 * x, 32'h1230_0300, "CH_BIN_MAP f 3 written alone");
    wr_ok(RegChBinMap + 4 * x, 32'h0000_0000, 4'h2);
    rd_check(RegChBinMap + 4 * x, 32'h1230_0000, "CH_BIN_MAP f back to 0, cleared bits stay zero");
    wr_ok(RegChBinMap + 4 * x, 32'h0007_0212, 4'hd);
    rd_check(RegChBinMap + 4 * x, 32'h0007_0012, "CH_BIN_MAP window 0x0007 with f 0 kept");
    wr_ok(RegChBinMap + 4 * x, 32'hffff_0200, 4'h2);
    rd_check(RegChBinMap + 4 * x, 32'h0004_0212, "CH_BIN_MAP f 2 on window 0x0007");
    wr_ok(RegChBinMap + 4 * x, 32'hff33_ffff, 4'h4);
    rd_check(RegChBinMap + 4 * x, 32'h0030_0212, "CH_BIN_MAP window byte 2 written with f 2");
    wr_ok(RegChBinMap + 4 * x, 32'hffff_ffff, 4'h0);
    rd_check(RegChBinMap + 4 * x, 32'h0030_0212, "CH_BIN_MAP after a write with pstrb 0");
    if (x != 0) rd_check(RegChBinMap, 32'h0, "CH_BIN_MAP[0] after writes to another channel");
    rd_check(RegChActiveMap + 4 * x, 32'h0, "CH_ACTIVE_MAP before any boundary");
    wr_err(RegChActiveMap + 4 * x, 32'h0000_0001, "write to CH_ACTIVE_MAP");
    rd_check(RegChActiveMap + 4 * x, 32'h0, "CH_ACTIVE_MAP after a refused write");
    wr_ok(RegChBinMap + 4 * x, 32'h0);

    // both registers exist for the channels of the build alone
    for (int c = NumChannels; c < 16; c++) begin
      logic [31:0] data;
      rd(RegChBinMap + 4 * c, data, err);
      if (!err) fail($sformatf("read of CH_BIN_MAP[%0d] beyond the build gave no pslverr", c));
      wr(RegChBinMap + 4 * c, 32'h0000_0011, err);
      if (!err) fail($sformatf("write of CH_BIN_MAP[%0d] beyond the build gave no pslverr", c));
      rd(RegChActiveMap + 4 * c, data, err);
      if (!err) fail($sformatf("read of CH_ACTIVE_MAP[%0d] beyond the build gave no pslverr", c));
    end
    for (int unsigned addr = RegChActiveMap + 64; addr < RegChActiveMap + 128; addr += 4) begin
      logic [31:0] data;
      rd(addr, data, err);
      if (!err) fail($sformatf("read of 0x%03x after the map registers gave no pslverr", addr));
    end
    $display(
        "bin maps: window rule at every f and under byte strobes, %0d channels beyond the build refused",
        16 - NumChannels);
  endtask

  // every shadow register, read back
  task automatic read_shadows(output logic [31:0] values[int unsigned]);
    int unsigned addrs[$] = '{
        RegTestCtrl,
        RegScrubInterval,
        RegMarchCtrl,
        RegTteCtrl,
        RegPwrCtrl,
        RegPwrPace,
        RegPwrTimeout
    };
    values.delete();
    for (int c = 0; c < NumChannels; c++) addrs.push_back(RegChCfg + 4 * c);
    for (int e = 0; e < 16; e++) begin
      addrs.push_back(RegMarchElem + 4 * e);
      addrs.push_back(RegTteElem + 4 * e);
    end
    foreach (addrs[i]) begin
      logic [31:0] data;
      rd_ok(addrs[i], data);
      values[addrs[i]] = data;
    end
  endtask

  // a map write commits nothing: staged shadow values stay staged through the boundary that
  // puts the map in force
  task automatic map_no_commit_case();
    int x = (NumChannels > 5) ? 5 : 1;
    logic [31:0] staged_before[int unsigned];
    logic [31:0] staged_after[int unsigned];
    wr_ok(RegChCfg + 4 * x, 32'h3);
    wr_ok(RegMarchCtrl, 32'h7f03);
    wr_ok(RegTestCtrl, 32'h5);
    read_shadows(staged_before);
    rd_check(RegCommitPending, 32'h0, "COMMIT_PENDING with staged values");
    wr_ok(RegChBinMap + 4 * x, MapZoom);
    rd_check(RegCommitPending, 32'h0, "COMMIT_PENDING after a CH_BIN_MAP write");
    rd_check(RegStatus, 32'h0, "STATUS.global_pending after a CH_BIN_MAP write", 32'h4);
    read_shadows(staged_after);
    foreach (staged_before[addr]) begin
      if (staged_after[addr] !== staged_before[addr]) begin
        fail($sformatf(
             "shadow 0x%03x 0x%08x after a CH_BIN_MAP write, was 0x%08x",
             addr,
             staged_after[addr],
             staged_before[addr]
             ));
      end
    end
    boundary(x, 600);
    expect_model(m_map[x] == MapZoom && m_length[x] == 2, "map in force, staged length not");
    rd_check(RegChActiveMap + 4 * x, MapZoom, "CH_ACTIVE_MAP after the boundary");
    check_channel(x, "boundary after a CH_BIN_MAP write with staged values");
    check_commit_state("boundary after a CH_BIN_MAP write with staged values");
    read_shadows(staged_after);
    foreach (staged_before[addr]) begin
      if (staged_after[addr] !== staged_before[addr]) begin
        fail($sformatf(
             "shadow 0x%03x 0x%08x after the boundary, was 0x%08x",
             addr,
             staged_after[addr],
             staged_before[addr]
             ));
      end
    end

    // with a commit pending the map write leaves it pending, and the boundary applies both
    wr_ok(RegMarchCtrl, 32'h7f07);
    wr_ok(RegTestCtrl, 32'h1);
    wr_ok(RegCommit, 32'h1 << x);
    wr_ok(RegChBinMap + 4 * x, MapWide);
    check_commit_state("CH_BIN_MAP write with a commit pending");
    quiet();
    boundary(x, 600);
    expect_model(m_map[x] == MapWide && m_length[x] == 1 && !m_pending[x],
                 "map and committed length in force");
    rd_check(RegChActiveMap + 4 * x, MapWide, "CH_ACTIVE_MAP after the committed boundary");
    check_channel(x, "committed boundary with a CH_BIN_MAP write");
    check_commit_state("committed boundary with a CH_BIN_MAP write");
    wr_ok(RegChCfg + 4 * x, 32'h5);
    wr_ok(RegCommit, 32'h1 << x);
    wr_ok(RegChBinMap + 4 * x, 32'h0);
    quiet();
    boundary(x);
    check_channel(x, "restore after the map commit cases");
    $display("bin maps: a CH_BIN_MAP write committed nothing and changed no shadow value");
  endtask

  // a map write that completes in cycle c, with the slot start of the channel in c + offset, and
  // events under both maps around the boundary
  task automatic map_boundary_case(int offset, logic [31:0] new_map);
    int x = (NumChannels > 5) ? 5 : 1;
    logic [31:0] old_map = shadow_at(RegChBinMap + 4 * x, cycle + 1);
    longint start;
    longint done;
    longint b;
    bit applied;
    quiet();
    start = cycle + 8;
    done = start + 2 + write_wait_states;
    b = done + offset;
    for (longint t = b - 2; t <= b + 2; t++) schedule_event(t, x, 600, 5);
    schedule_event(b + 3, x, 3000, 1);
    schedule_slot(b, x);
    wait_until(start);
    wr_ok(RegChBinMap + 4 * x, new_map);
    if (last_done != done)
      fail($sformatf("CH_BIN_MAP write completed in cycle %0d, planned %0d", last_done, done));
    wait_until(b + 8);
    applied = (m_map[x] == new_map);
    expect_model(applied == (offset >= 1), $sformatf("map offset %0d", offset));
    rd_check(RegChActiveMap + 4 * x, applied ? new_map : old_map, $sformatf(
             "CH_ACTIVE_MAP, write at c, slot start at c%s", sgn(offset)));
    check_channel(x, $sformatf("map write at c, slot start at c%s", sgn(offset)));
    $display(
        "CH_BIN_MAP 0x%08x -> 0x%08x written in cycle %0d, slot start in %0d (c%s): %s map in force",
        old_map, new_map, done, b, sgn(offset), applied ? "new" : "old");
    if (!applied) begin
      quiet();
      boundary(x, 600);
      expect_model(m_map[x] == new_map, $sformatf("map offset %0d next boundary", offset));
      rd_check(RegChActiveMap + 4 * x, new_map, $sformatf(
               "CH_ACTIVE_MAP, write at c, slot start at c%s, next boundary", sgn(offset)));
      check_channel(x, $sformatf("map write at c%s, next boundary", sgn(offset)));
    end
  endtask

  // CH_ACTIVE_MAP read that completes in cycle r after a slot start in r + offset
  task automatic map_view_case(int offset, logic [31:0] new_map);
    int x = (NumChannels > 5) ? 5 : 1;
    logic [31:0] old_map = m_map[x];
    logic [31:0] seen;
    longint start;
    longint done;
    longint b;
    wr_ok(RegChBinMap + 4 * x, new_map);
    quiet();
    start = cycle + 8;
    done = start + 2 + write_wait_states;
    b = done + offset;
    schedule_slot(b, x);
    wait_until(start);
    rd_ok(RegChActiveMap + 4 * x, seen);
    if (last_done != done)
      fail($sformatf("CH_ACTIVE_MAP read completed in cycle %0d, planned %0d", last_done, done));
    if (offset <= -3 && seen !== new_map) begin
      fail($sformatf(
           "CH_ACTIVE_MAP read in cycle r shows 0x%08x after a slot start in r%s, expected 0x%08x",
           seen,
           sgn(
               offset
           ),
           new_map
           ));
    end else if (offset >= 1 && seen !== old_map) begin
      fail($sformatf(
           "CH_ACTIVE_MAP read in cycle r shows 0x%08x before a slot start in r%s, expected 0x%08x",
           seen,
           sgn(
               offset
           ),
           old_map
           ));
    end else if (seen !== old_map && seen !== new_map) begin
      fail($sformatf(
           "CH_ACTIVE_MAP read in cycle r shows 0x%08x with a slot start in r%s", seen, sgn(offset)
           ));
    end
    $display("CH_ACTIVE_MAP read in cycle r with the slot start in r%s shows the %s map", sgn(
             offset), seen === new_map ? "new" : "old");
    wait_until(b + 8);
  endtask

  task automatic test_bin_map();
    int x = (NumChannels > 5) ? 5 : 1;
    logic [31:0] maps[2] = '{MapZoom, MapWide};
    watchdog_limit = 600_000;
    do_reset(4);
    wait_init();
    wr_ok(RegErrThresh + 4 * 15, 32'h0);
    write_wait_states = last_waits;
    for (int c = 0; c < NumChannels; c++) rd_check(RegChBinMap + 4 * c, 32'h0, "CH_BIN_MAP reset");
    for (int c = 0; c < NumChannels; c++)
      rd_check(RegChActiveMap + 4 * c, 32'h0, "CH_ACTIVE_MAP reset");
    map_readback_checks();
    boundary(x, 600);
    check_channel(x, "first boundary");
    map_no_commit_case();
    for (int offset = -2; offset <= 2; offset++) begin
      map_boundary_case(offset, maps[(offset+2)%2]);
    end
    for (int offset = -4; offset <= 1; offset++) begin
      map_view_case(offset, (m_map[x] == MapZoom) ? MapWide : MapZoom);
    end
    wr_ok(RegChBinMap + 4 * x, 32'h0);
    quiet();
    boundary(x);
    quiet();
    for (int c = 0; c < NumChannels; c++) check_channel(c, "end of test");
    check_commit_state("end of test");
    $display("bin map test: %0d packets checked", packets_seen);
  endtask

  // accesses in the first cycle after reset and reset in the middle of an access

  task automatic first_cycle_case(bit write);
    logic [31:0] data;
    bit err;
    bit aborted;
    logic [31:0] state;
    do_reset(4);
    // slot start and event in the first cycle, while initialization runs
    schedule_event(release_cycle, 0, 5);
    schedule_slot(release_cycle, NumChannels - 1);
    if (write) begin
      apb(1'b1, RegAlarmEnable, 32'h2a, 4'hf, data, err, aborted);
    end else begin
      apb(1'b0, RegId, 32'h0, 4'h0, data, err, aborted);
    end
    $display(
        "first-cycle %s: setup in cycle r%s, done in cycle r%s with %0d wait states, pslverr %0b, prdata 0x%08x",
        write ? "write" : "read", sgn(last_done - last_waits - 1 - release_cycle), sgn(
        last_done - release_cycle), last_waits, err, data);
    if (aborted || err) fail("APB access in the first cycle after reset not completed normally");
    if (last_done - last_waits - 1 != release_cycle)
      fail("first-cycle access did not start in the first cycle");
    if (write) rd_check(RegAlarmEnable, 32'h2a, "ALARM_ENABLE written in the first cycle");
    else check_value("ID read in the first cycle", data, IdValue);
    wait_init();
    rd_check(ch_addr(0, ChRejNoslot), 1, "CH_REJ_NOSLOT[0] for the first-cycle event");
    rd_check(ch_addr(0, ChAccepted), 0, "CH_ACCEPTED[0] for the first-cycle event");
    rd_ok(ch_addr(NumChannels - 1, ChState), state);
    check_value("CH_STATE of the channel with a slot start during initialization", state, {
                18'h0, 6'(2 * (NumChannels - 1)), 8'h10});
    boundary(NumChannels - 1, 7);
    check_channel(NumChannels - 1, "first boundary after a slot start in the first cycle");
    check_channel(0, "event in the first cycle");
    if (write) wr_ok(RegAlarmEnable, AlarmMask);
  endtask

  // reset asserted at the given cycle of an access (1 setup, 2 access); returns after init
  task automatic reset_during_access(string what, bit write, int unsigned addr, logic [31:0] wdata,
                                     int reset_at, int low_cycles);
    logic [31:0] data;
    bit err;
    bit aborted;
    longint setup;
    tick();
    setup = cycle + 1;
    rst_from = setup + reset_at - 1;
    rst_until = rst_from + low_cycles;
    apb(write, addr, wdata, 4'hf, data, err, aborted);
    $display(
        "%s: setup in cycle %0d, reset from %0d for %0d cycles: access %s in cycle %0d", what,
        setup, rst_from, low_cycles,
        !aborted ? "completed" : apb_ready_in_reset ? "completed by pready in the first reset cycle" : "abandoned",
        last_done);
    model_reset();
    release_cycle = rst_until;
    wait_until(rst_until - 1);
    // access in the first cycle after this reset as well
    rd_check(RegId, IdValue, {what, ": ID read in the first cycle after reset"});
    if (last_done - last_waits - 1 != release_cycle) begin
      fail($sformatf(
           "%s: first-cycle read started in cycle %0d, reset released in %0d",
           what,
           last_done - last_waits - 1,
           release_cycle
           ));
    end
  endtask

  task automatic test_first_cycle();
    logic [31:0] data;
    int unsigned word = 100;
    watchdog_limit = 20 * InitBound + 200_000;

    for (int write = 1; write >= 0; write--) first_cycle_case(write[0]);

    // reset in the setup cycle and in the access cycle of a register write
    // reset in the setup cycle, the first access cycle and the completing cycle
    for (int at = 1; at <= 3; at++) begin
      reset_during_access($sformatf("ALARM_ENABLE write, reset in cycle %0d of the access", at),
                          1'b1, RegAlarmEnable, 32'h11, at, 2);
      rd_check(RegAlarmEnable, AlarmMask, "ALARM_ENABLE after a write cut by reset");
      wr_ok(RegFiRefMask0, 32'h1234_5678);
      reset_during_access($sformatf("FI_REF_MASK0 read, reset in cycle %0d of the access", at),
                          1'b0, RegFiRefMask0, 32'h0, at, 3);
      rd_check(RegFiRefMask0, 32'h0, "FI_REF_MASK0 after reset");
      wait_init();
    end

    // reset while a reference write waits
    wr_ok(RegRefAddr, word);
    wr_ok(RegRefWdata0, 32'h89ab_cdef);
    wr_ok(RegRefWdata1, 32'h0000_7654);
    reset_during_access("REF_CMD write, reset in its access cycle", 1'b1, RegRefCmd, 32'h1, 2, 4);
    rd_check(RegRefAddr, 0, "REF_ADDR after reset");
    rd_check(RegRefWdata0, 0, "REF_WDATA0 after reset");
    wait_init();
    if (peek_ref(word) !== encode(48'h0, 14'(word))) begin
      fail($sformatf("reference word %0d holds 0x%014x after reset and init", word, peek_ref(word)
           ));
    end
    ref_expect(word, 48'h0, check_bits(48'h0, 14'(word)), 2'd0, 7'h0, "word after a cut REF_CMD");

    // reset with an alarm, an interrupt and a commit pending, in the middle of a read
    wr_ok(RegIrqEnable, 32'h1);
    wr_ok(RegFaultForce, 32'h1);
    wr_ok(RegChCfg, 32'h1);
    wr_ok(RegPwrCtrl, 32'h0);
    wr_ok(RegPwrPace, 32'h10);
    wr_ok(RegCommit, 32'h1);
    tick(20);
    if (fault_o !== 2'b10 || irq_o !== 1'b1) fail("forced alarm not on fault_o and irq_o");
    reset_during_access("STATUS read with alarm and irq set, reset in its access cycle", 1'b0,
                        RegStatus, 32'h0, 2, 5);
    rd_check(RegFaultForce, 0, "FAULT_FORCE after reset");
    rd_check(RegIrqEnable, 0, "IRQ_ENABLE after reset");
    rd_check(RegCommitPending, 0, "COMMIT_PENDING after reset");
    rd_check(RegChCfg, 32'h5, "CH_CFG[0] after reset");
    rd_check(RegPwrCtrl, PwrCtrlReset, "PWR_CTRL after reset");
    rd_check(RegPwrPace, 32'h0, "PWR_PACE after reset");
    rd_check(RegActivePwrCtrl, PwrCtrlReset, "ACTIVE_PWR_CTRL after reset");
    if (fault_o !== 2'b10) fail("fault_o not fault during initialization after reset");
    wait_init();
    tick(20);
    rd_check(RegAlarmStatus, 0, "ALARM_STATUS after reset");
    rd_check(RegIrqStatus, 0, "IRQ_STATUS after reset");
    if (fault_o !== 2'b01 || irq_o !== 1'b0)
      fail($sformatf("after reset and init fault_o %b irq_o %b", fault_o, irq_o));
    $display("reset with alarm and commit pending: all cleared, fault_o 01 after initialization");
  endtask

  // alarm, interrupt and fault-injection path

  task automatic wait_output(string what, bit is_fault, logic [1:0] value, longint from, int limit,
                             output longint latency);
    while ((is_fault ? fault_o : {1'b0, irq_o}) !== value && cycle - from <= limit + 8) tick();
    latency = cycle - from;
    $display("%s: %s became %b %0d cycles after the access completed (limit %0d)", what,
             is_fault ? "fault_o" : "irq_o", value, latency, limit);
    if (latency > limit) fail($sformatf("%s: took %0d cycles, limit %0d", what, latency, limit));
  endtask

  function automatic logic [31:0] head_value(int error_class, int addr, logic [6:0] syndrome);
    return {1'b1, syndrome, 14'(addr), 6'(MemRef), 4'(error_class)};
  endfunction

  task automatic test_fault_path();
    longint latency;
    int unsigned word = 291;
    int unsigned other = 292;
    logic [47:0] value = 48'h0bad_cafe_f00d;
    logic [54:0] clean;
    logic [54:0] two_bits = (55'h1 << 7) | (55'h1 << 40);
    logic [6:0] syndrome_two = DataColumn[7] ^ DataColumn[40];
    logic [31:0] data;
    bit err;
    watchdog_limit = InitBound + 200_000;
    clean = encode(value, 14'(word));

    do_reset(4);
    wait_init();
    tick(40);
    $display(
        "fault_o first 01 in cycle r+%0d; last STATUS.init_done 0 read done in r+%0d, first 1 in r+%0d",
        fault_ok_first - release_cycle, init_last_zero - release_cycle,
        init_done_cycle - release_cycle);
    if (fault_ok_first < 0) fail("fault_o never showed 01 after initialization");
    else begin
      if (fault_ok_first < release_cycle + RefWords)
        fail("fault_o 01 before the reference store can be cleared");
      if (fault_ok_first < init_last_zero - 1)
        fail("fault_o 01 while STATUS.init_done still read 0");
      if (fault_ok_first > release_cycle + InitBound + 16)
        fail("fault_o not 01 within 16 cycles of init");
    end
    if (fault_after_ok != 0)
      fail("fault_o went back to fault after initialization without a cause");

    // forced alarm
    wr_ok(RegFaultForce, 32'h1);
    wait_output("FAULT_FORCE", 1'b1, 2'b10, last_done, 16, latency);
    rd_check(RegAlarmStatus, 32'h40, "ALARM_STATUS with FAULT_FORCE");
    rd_check(RegIrqStatus, 32'h1, "IRQ_STATUS with an enabled alarm");
    if (irq_o !== 1'b0) fail("irq_o high with IRQ_ENABLE 0");
    wr_ok(RegIrqEnable, 32'h1);
    wait_output("IRQ_ENABLE bit 0", 1'b0, 2'b01, last_done, 16, latency);
    wr_ok(RegFaultForce, 32'h0);
    wr_ok(RegAlarmStatus, 32'h40);
    wait_output("ALARM_STATUS clear", 1'b1, 2'b01, last_done, 16, latency);
    if (irq_o !== 1'b1) fail("irq_o dropped before IRQ_STATUS was cleared");
    wr_ok(RegIrqStatus, 32'h1);
    wait_output("IRQ_STATUS clear", 1'b0, 2'b00, last_done, 16, latency);

    // masked alarm
    wr_ok(RegAlarmEnable, AlarmMask & ~32'h40);
    wr_ok(RegFaultForce, 32'h1);
    begin
      int fault_cycles = 0;
      int irq_cycles = 0;
      repeat (30) begin
        tick();
        if (fault_o !== 2'b01) fault_cycles++;
        if (irq_o !== 1'b0) irq_cycles++;
      end
      $display(
          "FAULT_FORCE with ALARM_ENABLE bit 6 clear: fault_o showed a fault in %0d of 30 cycles, irq_o high in %0d",
          fault_cycles, irq_cycles);
      if (fault_cycles != 0) fail("fault_o shows a fault for a masked alarm bit");
      if (irq_cycles != 0) fail("irq_o high for a masked alarm bit");
    end
    rd_check(RegAlarmStatus, 32'h40, "ALARM_STATUS with a masked forced alarm");
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS with a masked forced alarm");
    wr_ok(RegAlarmEnable, AlarmMask);
    wait_output("ALARM_ENABLE of a set alarm bit", 1'b1, 2'b10, last_done, 16, latency);
    rd_ok(RegIrqStatus, data);
    $display("IRQ_STATUS after enabling an alarm bit that was already set: 0x%0x", data);
    wr_ok(RegFaultForce, 32'h0);
    wr_ok(RegAlarmStatus, AlarmMask);
    wait_output("ALARM_STATUS clear", 1'b1, 2'b01, last_done, 16, latency);
    wr_ok(RegIrqStatus, 32'h1f);
    tick(4);
    if (irq_o !== 1'b0) fail("irq_o high after IRQ_STATUS was cleared");

    // reference store round trip
    wr_ok(RegIrqEnable, 32'h1f);
    ref_write(word, value);
    if (peek_ref(word) !== clean)
      fail($sformatf("word %0d stored 0x%014x, expected 0x%014x", word, peek_ref(word), clean));
    ref_expect(word, value, clean[54:48], 2'd0, 7'h0, "clean word");

    // write injection of one bit, not taken by a write to another word
    wr_ok(RegFiRefSel, word);
    wr_ok(RegFiRefMask0, 32'h1 << 5);
    wr_ok(RegFiRefMask1, 32'h0);
    wr_ok(RegFiRefArm, 32'h1);
    rd_check(RegFiRefArm, 32'h1, "FI_REF_ARM armed");
    ref_write(other, value);
    rd_check(RegFiRefArm, 32'h1, "FI_REF_ARM after a write to another word");
    if (peek_ref(other) !== encode(value, 14'(other))) fail("write to another word was injected");
    ref_write(word, value);
    rd_check(RegFiRefArm, 32'h0, "FI_REF_ARM after the injected write");
    if (peek_ref(word) !== (clean ^ (55'h1 << 5))) begin
      fail($sformatf(
           "injected word stored 0x%014x, expected 0x%014x", peek_ref(word), clean ^ (55'h1 << 5)));
    end
    ref_expect(word, value, clean[54:48], 2'd1, DataColumn[5], "one-bit write injection");
    tick(8);
    rd_check(RegErrCount + 4 * 2, 1, "ERR_COUNT[ref_ce]");
    rd_check(RegErrCount + 4 * 3, 0, "ERR_COUNT[ref_ue]");
    rd_check(RegFifoStatus, 32'h1, "FIFO_STATUS with one report");
    rd_check(RegFifoHead, head_value(2, word, DataColumn[5]), "FIFO_HEAD ref_ce");
    rd_check(RegIrqStatus, 32'h8, "IRQ_STATUS report entered the FIFO", 32'h8);
    rd_check(RegAlarmStatus, 32'h0, "ALARM_STATUS after a corrected error");
    if (irq_o !== 1'b1) fail("irq_o low with IRQ_STATUS bit 3 enabled");
    if (fault_o !== 2'b01) fail("fault_o shows a fault for a corrected error");

    // write injection of two bits, then the uncorrectable read
    wr_ok(RegFiRefMask0, 32'h1 << 7);
    wr_ok(RegFiRefMask1, 32'h1 << 8);
    wr_ok(RegFiRefArm, 32'h1);
    ref_write(word, value);
    rd_check(RegFiRefArm, 32'h0, "FI_REF_ARM after the two-bit injected write");
    if (peek_ref(word) !== (clean ^ two_bits))
      fail("two-bit injected word not stored with both flips");
    wr_ok(RegRefAddr, word);
    wr_ok(RegRefCmd, 32'h2);
    wait_output("uncorrectable REF_CMD read", 1'b1, 2'b10, last_done, 16, latency);
    rd_check(RegRefRdata0, value[31:0] ^ two_bits[31:0], "REF_RDATA0 of the uncorrectable word");
    rd_check(RegRefRdata1, {9'h0, clean[54:48], value[47:32] ^ two_bits[47:32]},
             "REF_RDATA1 of the uncorrectable word");
    rd_check(RegRefRstatus, {17'h0, syndrome_two, 6'h0, 2'd2},
             "REF_RSTATUS of the uncorrectable word");
    rd_check(RegAlarmStatus, 32'h2, "ALARM_STATUS after ref_ue");
    rd_check(RegErrCount + 4 * 3, 1, "ERR_COUNT[ref_ue]");
    rd_check(RegFifoStatus, 32'h2, "FIFO_STATUS with two reports");
    rd_check(RegFifoHead, head_value(2, word, DataColumn[5]), "FIFO_HEAD still the first report");

    // read injections, the second reaching the threshold
    ref_write(word, value);
    if (peek_ref(word) !== clean) fail("rewritten word not clean");
    wr_ok(RegErrThresh + 4 * 2, 3);
    wr_ok(RegFiRefMask0, 32'h1 << 3);
    wr_ok(RegFiRefMask1, 32'h0);
    wr_ok(RegFiRefArm, 32'h2);
    ref_expect(word, value, clean[54:48], 2'd1, DataColumn[3], "read injection");
    rd_check(RegFiRefArm, 32'h0, "FI_REF_ARM after the injected read");
    if (peek_ref(word) !== clean) fail("read injection changed the stored word");
    ref_expect(word, value, clean[54:48], 2'd0, 7'h0, "read after the read injection");
    rd_check(RegErrCount + 4 * 2, 2, "ERR_COUNT[ref_ce] after the read injection");
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS threshold bit below the threshold", 32'h4);
    wr_ok(RegFiRefMask0, 32'h1 << 20);
    wr_ok(RegFiRefArm, 32'h2);
    ref_expect(word, value, clean[54:48], 2'd1, DataColumn[20], "second read injection");
    tick(8);
    rd_check(RegErrCount + 4 * 2, 3, "ERR_COUNT[ref_ce] at the threshold");
    rd_check(RegIrqStatus, 32'h4, "IRQ_STATUS threshold bit", 32'h4);

    // fifo order and pop
    rd_check(RegFifoStatus, 32'h4, "FIFO_STATUS with four reports");
    wr_ok(RegFifoPop, 32'h1, 4'h0);
    rd_check(RegFifoStatus, 32'h4, "FIFO_STATUS after FIFO_POP with pstrb 0");
    rd_check(RegFifoHead, head_value(2, word, DataColumn[5]), "FIFO_HEAD entry 0");
    begin
      logic [31:0] status;
      longint written;
      wr(RegFifoPop, 32'h1, err);
      written = last_done;
      do rd_ok(RegFifoStatus, status); while (status != 32'h3 && last_done - written < 40);
      $display("FIFO_POP done in cycle w: first read showing the pop done in w+%0d",
               last_done - written);
      if (last_done - written > 3) begin
        fail($sformatf(
             "FIFO_POP not in effect when it completed: first seen in a read done %0d cycles later",
             last_done - written
             ));
      end
    end
    rd_check(RegFifoHead, head_value(3, word, syndrome_two), "FIFO_HEAD entry 1");
    wr_ok(RegFifoPop, 32'h1);
    rd_check(RegFifoHead, head_value(2, word, DataColumn[3]), "FIFO_HEAD entry 2");
    wr_ok(RegFifoPop, 32'h1);
    rd_check(RegFifoHead, head_value(2, word, DataColumn[20]), "FIFO_HEAD entry 3");
    rd_check(RegFifoStatus, 32'h1, "FIFO_STATUS with one report left");
    wr_ok(RegFifoPop, 32'h1);
    rd_check(RegFifoStatus, 32'h100, "FIFO_STATUS empty");
    rd_check(RegFifoHead, 32'h0, "FIFO_HEAD valid bit when empty", 32'h8000_0000);
    rd_check(RegFifoLost, 0, "FIFO_LOST");

    // counters
    wr_ok(RegCountClear, 32'h4, 4'h0);
    rd_check(RegErrCount + 4 * 2, 3, "ERR_COUNT[ref_ce] after COUNT_CLEAR with pstrb 0");
    wr_ok(RegCountClear, 32'h4);
    rd_check(RegErrCount + 4 * 2, 0, "ERR_COUNT[ref_ce] after COUNT_CLEAR");
    rd_check(RegErrCount + 4 * 3, 1, "ERR_COUNT[ref_ue] after clearing another class");

    // alarm and interrupt clear
    wr_ok(RegAlarmStatus, 32'h2);
    wait_output("ref_ue alarm clear", 1'b1, 2'b01, last_done, 16, latency);
    rd_check(RegIrqStatus, 32'hd, "IRQ_STATUS before clear");
    wr_ok(RegIrqStatus, 32'h1f);
    wait_output("IRQ_STATUS clear", 1'b0, 2'b00, last_done, 16, latency);
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS after clear");

    // fault code again through reset and initialization
    do_reset(3);
    tick(2);
    if (fault_o !== 2'b10) fail("fault_o not fault right after reset");
    wait_init();
    tick(20);
    if (fault_o !== 2'b01) fail("fault_o not 01 after the second initialization");
  endtask


  initial begin
    int seed;
    string selected;
    seed = 1;
    void'($value$plusargs("test=%s", test_name));
    selected = test_name;
    // a test list row may run one test under another name, such as a second build size
    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("%s: NumChannels %0d, NumSpares %0d, seed %0d", test_name, NumChannels, NumSpares,
             seed);
    model_reset();
    case (selected)
      "regs_reset_values": test_reset_values();
      "regs_commit": test_commit();
      "regs_first_cycle": test_first_cycle();
      "regs_fault_path": test_fault_path();
      "regs_bin_map": test_bin_map();
      default: fail($sformatf("unknown test %s", selected));
    endcase
    tick(4);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1, "test failed");
    end
  end

endmodule
