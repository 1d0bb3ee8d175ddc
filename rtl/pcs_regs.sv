module pcs_regs
  import pcs_pkg::*;
  import pcs_regs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter int unsigned NumBanks = 2 * NumChannels + NumSpares,
    parameter int unsigned NumWrappers = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic ref_init_done_i,

    // boot results
    input logic boot_done_i,
    input boot_status_t boot_status_i,
    input logic [NumBanks-1:0] boot_retired_i,

    // apb4 slave
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    // word addresses only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // transparent test and scrubber status, formatted as their registers
    input logic [31:0] tte_status_i,
    input logic [31:0] scrub_status_i,

    // repair cam view
    input logic [CamEntries-1:0] cam_valid_i,
    input bank_id_t [CamEntries-1:0] cam_bank_i,
    input bank_addr_t [CamEntries-1:0] cam_word_i,

    pcs_cfg_if.regs cfg,
    pcs_inject_if.regs inject,
    pcs_log_if.regs log,
    pcs_role_if.view role,
    pcs_power_if.view power,
    pcs_rowmap_if.view rowmap,
    pcs_stat_if.view stat[NumChannels],
    pcs_wrap_if.regs wrap,
    pcs_ref_if.client ref_port
);

  localparam logic [1:0] SettleCycles = 2'd3;
  localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned RefWords = RefWordsPerChannel * NumChannels;

  // every access takes one wait state to decode the registered address
  typedef enum logic [2:0] {
    ApbIdle,
    ApbDecode,
    ApbSettle,
    ApbRespond,
    ApbRefWrite,
    ApbRefReadRequest,
    ApbRefReadWait
  } apb_state_e;

  // apb phase
  logic access_done;
  logic index_capture;
  logic [WordIndexWidth-1:0] word_index;
  logic [31:0] byte_mask;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;

  // shadow and control registers
  logic [NumChannels-1:0] ch_enable_q;
  hist_len_e [NumChannels-1:0] ch_length_q;
  global_cfg_t shadow_q;
  global_cfg_t active_global;
  logic [NumChannels-1:0] pending;
  logic global_pending;

  // bin maps, in force from each channel's next boundary without a commit
  bin_map_t [NumChannels-1:0] bin_map_q;

  ref_addr_t ref_addr_q;
  data_t ref_wdata_q;
  data_t ref_rdata_q;
  check_t ref_rcheck_q;
  word_state_e ref_rstate_q;
  check_t ref_rsyndrome_q;

  // the store's own copy of the address, so that the arbiter's compares do not share the net
  // with the register view and the encoder; kept, so that synthesis never merges the two
  (* keep *) ref_addr_t ref_port_addr_q;

  apb_state_e apb_state_q;
  logic [1:0] settle_q;
  logic log_command;
  logic [1:0] fi_bank_rearm_q;
  logic [1:0] fi_ref_rearm_q;
  logic [1:0] fi_bank_fired;
  logic [1:0] fi_ref_fired;
  logic [WordIndexWidth-1:0] word_index_q;
  logic [31:0] merged_q;
  // command registers use their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] command_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_q;

  logic [NumAlarms-1:0] alarm_enable_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic fault_force_q;
  logic [NumErrClasses-1:0][ThresholdWidth-1:0] threshold_q;
  logic [NumAlarms-1:0] alarm_clear_q;
  logic [NumIrqs-1:0] irq_clear_q;
  logic fifo_pop_q;
  logic [NumErrClasses-1:0] count_clear_q;

  bank_id_t fi_bank_q;
  bank_addr_t fi_bank_word_q;
  word_t fi_bank_mask_q;
  logic [1:0] fi_bank_arm_q;
  ref_addr_t fi_ref_addr_q;
  word_t fi_ref_mask_q;
  logic [1:0] fi_ref_arm_q;

  // decode results
  logic mapped;
  logic read_only;
  logic write_invalid;
  logic [31:0] read_value;
  logic [31:0] old_value;
  logic [31:0] merged_value;
  logic [31:0] command_value;
  logic ref_command_error;
  logic ref_command;
  logic ref_command_valid;
  logic commit_write;
  logic [31:0] check_old;
  logic [31:0] check_merged;

  logic [ChannelIndexWidth-1:0] channel_index;
  logic [ElementIndexWidth-1:0] element_index;
  logic [ErrClassWidth-1:0] class_index;
  mtb_id_t wrap_index;
  logic [2:0] wrap_register;
  logic wrap_write;

  if (NumWrappers > MaxWrappers) begin : g_wrappers_check
    $error("NumWrappers exceeds MaxWrappers");
  end

  assign access_done = psel_i && penable_i && pready_q;
  assign index_capture = apb_state_q == ApbIdle && psel_i;
  assign word_index = word_index_q;
  assign channel_index = ChannelIndexWidth'(word_index[3:0]);
  assign element_index = word_index[ElementIndexWidth-1:0];
  assign class_index = word_index[ErrClassWidth-1:0];

  // a wrapper block write reaches only wrappers of the build
  assign wrap_index = word_index[5:3];
  assign wrap_register = word_index[2:0];
  assign wrap_write = word_index[9:6] == 4'(AddrWrap >> 6) && 32'(wrap_index) < NumWrappers;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  // write-only and command registers read as zero but merge against zero
  assign old_value = read_value;

  // logger commands act from the decode cycle so that the access can wait for their effect; their
  // words are mapped, writable and never invalid
  assign log_command = apb_state_q == ApbDecode && pwrite_i
      && (word_index == WordIndexWidth'(AddrAlarmStatus)
      || word_index == WordIndexWidth'(AddrIrqStatus) || word_index == WordIndexWidth'(AddrFifoPop)
      || word_index == WordIndexWidth'(AddrCountClear));

  assign merged_value = (old_value & ~byte_mask) | (pwdata_i & byte_mask);
  assign command_value = pwdata_i & byte_mask;
  assign ref_command = word_index == WordIndexWidth'(AddrRefCmd);
  assign ref_command_valid = pwrite_i && ref_command && !ref_command_error;
  assign fi_bank_fired = {inject.bank_rd_fired, inject.bank_wr_fired};
  assign fi_ref_fired = {inject.ref_rd_fired, inject.ref_wr_fired};

  assign commit_write = access_done && write_q && word_index == WordIndexWidth'(AddrCommit);

  // the checked fields merge with their own registers rather than with the read view, which
  // keeps the wide read mux off the response; the index bits part the three checked ranges
  always_comb begin
    check_old = '0;
    if (!word_index[6]) begin
      check_old[2:1] = ch_length_q[channel_index];
    end else if (!word_index[4]) begin
      check_old[ElemPauseBit] = shadow_q.march_program[element_index][ElemPauseBit];
      check_old[ElemOpCountLsb+:3] = shadow_q.march_program[element_index][ElemOpCountLsb+:3];
    end else begin
      check_old[ElemPauseBit] = shadow_q.tte_program[element_index][ElemPauseBit];
      check_old[ElemOpCountLsb+:3] = shadow_q.tte_program[element_index][ElemOpCountLsb+:3];
    end
  end

  assign check_merged = (check_old & ~byte_mask) | (pwdata_i & byte_mask);

  always_comb begin
    ref_command_error = !ref_init_done_i || (command_value[1:0] == 2'b00)
        || (command_value[1:0] == 2'b11) || (32'(ref_addr_q) >= RefWords);

    write_invalid = 1'b0;
    if (word_index >= WordIndexWidth'(AddrChCfg)
        && word_index < WordIndexWidth'(AddrChCfg + NumChannels)) begin
      write_invalid = check_merged[2:1] == 2'd3;
    end else if (word_index >= WordIndexWidth'(AddrMarchElem)
                 && word_index < WordIndexWidth'(AddrTteElem + MaxElements)) begin
      write_invalid = !check_merged[ElemPauseBit]
          && (check_merged[ElemOpCountLsb+:3] == 3'd0 || check_merged[ElemOpCountLsb+:3] == 3'd7);
    end else if (ref_command) begin
      write_invalid = ref_command_error;
    end
  end

  // read view
  pcs_regs_view #(
      .NumChannels(NumChannels),
      .NumBanks(NumBanks),
      .NumWrappers(NumWrappers)
  ) u_view (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .boot_done_i     (boot_done_i),
      .boot_status_i   (boot_status_i),
      .boot_retired_i  (boot_retired_i),
      .capture_i       (index_capture),
      .capture_index_i (paddr_i[11:2]),
      .mapped_o        (mapped),
      .read_only_o     (read_only),
      .read_value_o    (read_value),
      .ch_enable_i     (ch_enable_q),
      .ch_length_i     (ch_length_q),
      .bin_map_i       (bin_map_q),
      .shadow_i        (shadow_q),
      .active_global_i (active_global),
      .pending_i       (pending),
      .global_pending_i(global_pending),
      .ref_addr_i      (ref_addr_q),
      .ref_wdata_i     (ref_wdata_q),
      .ref_rdata_i     (ref_rdata_q),
      .ref_rcheck_i    (ref_rcheck_q),
      .ref_rstate_i    (ref_rstate_q),
      .ref_rsyndrome_i (ref_rsyndrome_q),
      .alarm_enable_i  (alarm_enable_q),
      .irq_enable_i    (irq_enable_q),
      .fault_force_i   (fault_force_q),
      .threshold_i     (threshold_q),
      .alarm_status_i  (log.alarm_status),
      .irq_status_i    (log.irq_status),
      .fifo_count_i    (log.fifo_count),
      .fifo_empty_i    (log.fifo_empty),
      .fifo_full_i     (log.fifo_full),
      .fifo_lost_i     (log.fifo_lost),
      .head_class_i    (log.head_class),
      .head_mem_i      (log.head_mem),
      .head_addr_i     (log.head_addr),
      .head_syndrome_i (log.head_syndrome),
      .count_i         (log.count),
      .fi_bank_i       (fi_bank_q),
      .fi_bank_word_i  (fi_bank_word_q),
      .fi_bank_mask_i  (fi_bank_mask_q),
      .fi_bank_arm_i   (fi_bank_arm_q),
      .fi_ref_addr_i   (fi_ref_addr_q),
      .fi_ref_mask_i   (fi_ref_mask_q),
      .fi_ref_arm_i    (fi_ref_arm_q),
      .tte_status_i    (tte_status_i),
      .scrub_status_i  (scrub_status_i),
      .cam_valid_i     (cam_valid_i),
      .cam_bank_i      (cam_bank_i),
      .cam_word_i      (cam_word_i),
      .role            (role),
      .power           (power),
      .rowmap          (rowmap),
      .stat            (stat),
      .wrap            (wrap)
  );

  // apb response
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      apb_state_q <= ApbIdle;
      settle_q <= '0;
      word_index_q <= '0;
      merged_q <= '0;
      command_q <= '0;
      write_q <= 1'b0;
    end else begin
      case (apb_state_q)
        // an access phase without its setup, as when a transfer straddles reset release,
        // is decoded like a setup
        ApbIdle: begin
          if (psel_i) begin
            word_index_q <= paddr_i[11:2];
            apb_state_q  <= ApbDecode;
          end
        end
        // read data is taken in every decode, as writes respond with zero; the reference
        // command word is mapped and writable
        ApbDecode: begin
          merged_q  <= merged_value;
          command_q <= command_value;
          prdata_q  <= pwrite_i ? '0 : read_value;
          if (ref_command_valid) begin
            apb_state_q <= command_value[0] ? ApbRefWrite : ApbRefReadRequest;
          end else if (log_command) begin
            apb_state_q <= ApbSettle;
            settle_q <= '0;
          end else begin
            apb_state_q <= ApbRespond;
            pready_q <= 1'b1;
            pslverr_q <= !mapped || (pwrite_i && (read_only || write_invalid));
            write_q <= pwrite_i && mapped && !read_only && !write_invalid;
          end
        end
        // logger commands complete only once their effect shows in every status register
        ApbSettle: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == SettleCycles) begin
            apb_state_q <= ApbRespond;
            pready_q <= 1'b1;
          end
        end
        ApbRefWrite: begin
          if (ref_port.wr_gnt) begin
            apb_state_q <= ApbRespond;
            pready_q <= 1'b1;
          end
        end
        ApbRefReadRequest: begin
          if (ref_port.rd_gnt) begin
            apb_state_q <= ApbRefReadWait;
          end
        end
        ApbRefReadWait: begin
          if (ref_port.rsp_valid) begin
            apb_state_q <= ApbRespond;
            pready_q <= 1'b1;
          end
        end
        default: begin
          if (access_done) begin
            apb_state_q <= ApbIdle;
            pready_q <= 1'b0;
            pslverr_q <= 1'b0;
            prdata_q <= '0;
            write_q <= 1'b0;
          end
        end
      endcase
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  // reference store client
  logic [WordWidth-1:0] ref_write_word;

  pcs_secded_enc u_ref_encoder (
      .data_i  (ref_wdata_q),
      .addr_i  (ref_addr_q),
      .poison_i(1'b0),
      .word_o  (ref_write_word)
  );

  assign ref_port.rd_req  = apb_state_q == ApbRefReadRequest;
  assign ref_port.rd_addr = ref_port_addr_q;
  assign ref_port.wr_req  = apb_state_q == ApbRefWrite;
  assign ref_port.wr_addr = ref_port_addr_q;
  assign ref_port.wr_word = ref_write_word;
  assign ref_port.wr_cond = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_rdata_q <= '0;
      ref_rcheck_q <= '0;
      ref_rstate_q <= WsClean;
      ref_rsyndrome_q <= '0;
    end else if (apb_state_q == ApbRefReadWait && ref_port.rsp_valid) begin
      ref_rdata_q <= ref_port.rsp_data;
      ref_rcheck_q <= ref_port.rsp_word[WordWidth-1:DataWidth];
      ref_rstate_q <= ref_port.rsp_state;
      ref_rsyndrome_q <= ref_port.rsp_syndrome;
    end
  end

  // register writes in the completion cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ch_enable_q <= '1;
      ch_length_q <= {NumChannels{Len4096}};
      bin_map_q <= {NumChannels{BinMapReset}};
      shadow_q <= reset_global();
      ref_addr_q <= '0;
      ref_port_addr_q <= '0;
      ref_wdata_q <= '0;
      alarm_enable_q <= '1;
      irq_enable_q <= '0;
      fault_force_q <= 1'b0;
      threshold_q <= '0;
      alarm_clear_q <= '0;
      irq_clear_q <= '0;
      fifo_pop_q <= 1'b0;
      count_clear_q <= '0;
      fi_bank_q <= '0;
      fi_bank_word_q <= '0;
      fi_bank_mask_q <= '0;
      fi_bank_arm_q <= '0;
      fi_ref_addr_q <= '0;
      fi_ref_mask_q <= '0;
      fi_ref_arm_q <= '0;
      fi_bank_rearm_q <= '0;
      fi_ref_rearm_q <= '0;
    end else begin
      alarm_clear_q <= '0;
      irq_clear_q <= '0;
      fifo_pop_q <= 1'b0;
      count_clear_q <= '0;
      fi_bank_arm_q <= (fi_bank_arm_q & ~fi_bank_fired) | fi_bank_rearm_q;
      fi_ref_arm_q <= (fi_ref_arm_q & ~fi_ref_fired) | fi_ref_rearm_q;
      fi_bank_rearm_q <= '0;
      fi_ref_rearm_q <= '0;

      if (log_command && word_index == WordIndexWidth'(AddrAlarmStatus)) begin
        alarm_clear_q <= command_value[NumAlarms-1:0];
      end
      if (log_command && word_index == WordIndexWidth'(AddrIrqStatus)) begin
        irq_clear_q <= command_value[NumIrqs-1:0];
      end
      if (log_command && word_index == WordIndexWidth'(AddrFifoPop)) begin
        fifo_pop_q <= command_value[0];
      end
      if (log_command && word_index == WordIndexWidth'(AddrCountClear)) begin
        count_clear_q <= command_value[NumErrClasses-1:0];
      end

      if (access_done && write_q) begin
        if (word_index == WordIndexWidth'(AddrTestCtrl)) begin
          shadow_q.rotation_enable <= merged_q[0];
          shadow_q.tte_enable <= merged_q[1];
          shadow_q.scrub_enable <= merged_q[2];
        end
        if (word_index == WordIndexWidth'(AddrScrubInterval)) begin
          shadow_q.scrub_interval <= merged_q[ScrubIntervalWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrMarchCtrl)) begin
          shadow_q.march_last <= merged_q[ElementIndexWidth-1:0];
          shadow_q.march_backgrounds <= merged_q[8+:NumBackgrounds];
        end
        if (word_index == WordIndexWidth'(AddrTteCtrl)) begin
          shadow_q.tte_last <= merged_q[ElementIndexWidth-1:0];
          shadow_q.tte_backgrounds <= merged_q[8+:NumBackgrounds];
        end
        if (word_index == WordIndexWidth'(AddrPwrCtrl)) begin
          shadow_q.gate_spares  <= merged_q[0];
          shadow_q.gate_retired <= merged_q[1];
        end
        if (word_index == WordIndexWidth'(AddrPwrPace)) begin
          shadow_q.pace <= merged_q[PaceWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrPwrTimeout)) begin
          shadow_q.power_timeout <= merged_q[PowerTimeoutWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrWrapGrantTimeout)) begin
          shadow_q.wrap_grant_timeout <= grant_timeout(merged_q[WrapGrantTimeoutWidth-1:0]);
        end
        if (wrap_write && wrap_register == 3'(WrapRegMode)) begin
          shadow_q.wrap[wrap_index].mode <= wrap_mode_e'(merged_q[1:0]);
          shadow_q.wrap[wrap_index].skip_pause <= merged_q[2];
        end
        if (wrap_write && wrap_register == 3'(WrapRegDeadline)) begin
          shadow_q.wrap[wrap_index].deadline <= merged_q[WrapDeadlineWidth-1:0];
        end
        if (word_index >= WordIndexWidth'(AddrChCfg)
            && word_index < WordIndexWidth'(AddrChCfg + NumChannels)) begin
          ch_enable_q[channel_index] <= merged_q[0];
          ch_length_q[channel_index] <= hist_len_e'(merged_q[2:1]);
        end
        if (word_index >= WordIndexWidth'(AddrChBinMap)
            && word_index < WordIndexWidth'(AddrChBinMap + NumChannels)) begin
          bin_map_q[channel_index] <= word_map(merged_q);
        end
        if (word_index >= WordIndexWidth'(AddrMarchElem)
            && word_index < WordIndexWidth'(AddrMarchElem + MaxElements)) begin
          shadow_q.march_program[element_index] <= merged_q;
        end
        if (word_index >= WordIndexWidth'(AddrTteElem)
            && word_index < WordIndexWidth'(AddrTteElem + MaxElements)) begin
          shadow_q.tte_program[element_index] <= merged_q;
        end
        if (word_index == WordIndexWidth'(AddrRefAddr)) begin
          ref_addr_q <= merged_q[RefAddrWidth-1:0];
          ref_port_addr_q <= merged_q[RefAddrWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrRefWdata0)) begin
          ref_wdata_q[31:0] <= merged_q;
        end
        if (word_index == WordIndexWidth'(AddrRefWdata1)) begin
          ref_wdata_q[DataWidth-1:32] <= merged_q[DataWidth-33:0];
        end
        if (word_index == WordIndexWidth'(AddrAlarmEnable)) begin
          alarm_enable_q <= merged_q[NumAlarms-1:0];
        end
        if (word_index == WordIndexWidth'(AddrIrqEnable)) begin
          irq_enable_q <= merged_q[NumIrqs-1:0];
        end
        if (word_index == WordIndexWidth'(AddrFaultForce)) begin
          fault_force_q <= merged_q[0];
        end
        if (word_index >= WordIndexWidth'(AddrErrThresh)
            && word_index < WordIndexWidth'(AddrErrThresh + NumErrClasses)) begin
          threshold_q[class_index] <= merged_q[ThresholdWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrFiBankSel)) begin
          fi_bank_q <= merged_q[BankIdWidth-1:0];
          fi_bank_word_q <= merged_q[16+:BankAddrWidth];
        end
        if (word_index == WordIndexWidth'(AddrFiBankMask0)) begin
          fi_bank_mask_q[31:0] <= merged_q;
        end
        if (word_index == WordIndexWidth'(AddrFiBankMask1)) begin
          fi_bank_mask_q[WordWidth-1:32] <= merged_q[WordWidth-33:0];
        end
        if (word_index == WordIndexWidth'(AddrFiBankArm)) begin
          // an arm bit that fires in this cycle drops for one cycle and rises again,
          // so the injection point sees a fresh arm
          fi_bank_arm_q   <= merged_q[1:0] & ~fi_bank_fired;
          fi_bank_rearm_q <= merged_q[1:0] & fi_bank_fired;
        end
        if (word_index == WordIndexWidth'(AddrFiRefSel)) begin
          fi_ref_addr_q <= merged_q[RefAddrWidth-1:0];
        end
        if (word_index == WordIndexWidth'(AddrFiRefMask0)) begin
          fi_ref_mask_q[31:0] <= merged_q;
        end
        if (word_index == WordIndexWidth'(AddrFiRefMask1)) begin
          fi_ref_mask_q[WordWidth-1:32] <= merged_q[WordWidth-33:0];
        end
        if (word_index == WordIndexWidth'(AddrFiRefArm)) begin
          fi_ref_arm_q   <= merged_q[1:0] & ~fi_ref_fired;
          fi_ref_rearm_q <= merged_q[1:0] & fi_ref_fired;
        end
      end
    end
  end

  // commit and pending copies
  pcs_regs_commit #(
      .NumChannels(NumChannels)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .shadow_enable_i (ch_enable_q),
      .shadow_length_i (ch_length_q),
      .shadow_global_i (shadow_q),
      .bin_map_i       (bin_map_q),
      .commit_i        (commit_write),
      .commit_mask_i   (command_q[NumChannels-1:0]),
      .pending_o       (pending),
      .global_pending_o(global_pending),
      .active_global_o (active_global),
      .cfg             (cfg)
  );

  // interface outputs
  assign log.alarm_enable = alarm_enable_q;
  assign log.alarm_clear = alarm_clear_q;
  assign log.force_fault = fault_force_q;
  assign log.irq_enable = irq_enable_q;
  assign log.irq_clear = irq_clear_q;
  assign log.fifo_pop = fifo_pop_q;
  assign log.count_clear = count_clear_q;
  assign log.threshold = threshold_q;

  assign inject.bank_wr_arm = fi_bank_arm_q[0];
  assign inject.bank_rd_arm = fi_bank_arm_q[1];
  assign inject.bank_sel = fi_bank_q;
  assign inject.bank_addr = fi_bank_word_q;
  assign inject.bank_mask = fi_bank_mask_q;
  assign inject.ref_wr_arm = fi_ref_arm_q[0];
  assign inject.ref_rd_arm = fi_ref_arm_q[1];
  assign inject.ref_addr = fi_ref_addr_q;
  assign inject.ref_mask = fi_ref_mask_q;

  logic unused_ok;
  assign unused_ok = ^{pprot_i, ref_port.rsp_valid, ref_port.wr_drop};

endmodule
