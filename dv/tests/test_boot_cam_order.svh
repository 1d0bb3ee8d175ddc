// banks competing for the 16 CAM entries at boot: two failing verdicts in one cycle, a retest that
// fails and frees its entries for a later bank, and a later bank that no longer fits

// valid and freed CAM entries, each as bank * 1024 + word
task automatic cam_order_entries(output int valid[$], output int freed[$], output int free);
  int unsigned data;
  valid.delete();
  freed.delete();
  for (int entry = 0; entry < hdr("PCS_CAM_ENTRIES"); entry++) begin
    rd(hdr("PCS_CAM_ENTRY_BASE") + entry * hdr("PCS_CAM_ENTRY_STRIDE"), data);
    if (get_field(data, "PCS_CAM_ENTRY_VALID", 1)) begin
      valid.push_back(get_field(data, "PCS_CAM_ENTRY_BANK") * 1024 + get_field(
                      data, "PCS_CAM_ENTRY_WORD"));
    end else begin
      freed.push_back(get_field(data, "PCS_CAM_ENTRY_BANK") * 1024 + get_field(
                      data, "PCS_CAM_ENTRY_WORD"));
    end
  end
  rd(hdr("PCS_CAM_STATUS_OFFSET"), data);
  free = get_field(data, "PCS_CAM_STATUS_FREE");
  valid.sort();
  freed.sort();
endtask

// the valid entries must be exactly the words given, and every entry that is not valid must read as
// never used or with a released word, one of a bank whose entries were freed; with all_released,
// every released word must show in a freed entry
task automatic cam_order_snapshot(input string when, input int bank, input int words[$],
                                  input int released_bank, input int released[$],
                                  input bit all_released, output bit matched);
  int valid[$];
  int freed[$];
  int expected[$];
  int free;
  bit known;
  foreach (words[index]) begin
    expected.push_back(bank * 1024 + words[index]);
  end
  expected.sort();
  cam_order_entries(valid, freed, free);
  $display("boot_cam_order: %s at %0d: %0d valid CAM entries, CAM_STATUS %0d free", when,
           cycle - release_cycle, valid.size(), free);
  matched = valid.size() == expected.size() && free == hdr("PCS_CAM_ENTRIES") - expected.size();
  foreach (valid[index]) begin
    if (matched) begin
      matched = valid[index] == expected[index];
    end
  end
  if (!matched) begin
    tb_error($sformatf(
             "%s: CAM holds %0d valid entries with %0d free, expected the %0d words of bank %0d",
             when,
             valid.size(),
             free,
             expected.size(),
             bank
             ));
    foreach (valid[index]) begin
      $display("boot_cam_order:   valid entry bank %0d word %0d", valid[index] / 1024,
               valid[index] % 1024);
    end
  end
  foreach (freed[index]) begin
    known = freed[index] == 0;
    foreach (released[word]) begin
      known |= freed[index] == released_bank * 1024 + released[word];
    end
    if (!known) begin
      matched = 1'b0;
      tb_error($sformatf(
               "%s: an entry that is not valid reads bank %0d word %0d",
               when,
               freed[index] / 1024,
               freed[index] % 1024
               ));
    end
  end
  foreach (released[word]) begin
    known = 1'b0;
    foreach (freed[index]) begin
      known |= freed[index] == released_bank * 1024 + released[word];
    end
    if (all_released && !known) begin
      matched = 1'b0;
      tb_error($sformatf(
               "%s: no freed entry shows bank %0d word %0d", when, released_bank, released[word]));
    end
  end
endtask

task automatic test_boot_cam_order();
  // bank 0, engine 0: row 13 fused to spare 0, whose stuck cell marks that spare bad, over a stuck
  // physical row 13 that the retest reaches; with three more words, four rows against one spare
  int fused_row = 13;
  int fused_column = 6;
  int extra_words[3] = '{2 * 32 + 17, 20 * 32 + 1, 27 * 32 + 30};
  int extra_bits[3] = '{3, 30, 50};
  int words[4][$];
  int none[$];
  // verdicts in the order soft repair takes them
  int order_bank[5] = '{0, 1, 0, 2, 3};
  int order_engine[5] = '{0, 1, 0, 1, 0};
  int order_stage[5] = '{1, 1, 2, 1, 1};
  int retired_order[3] = '{1, 0, 3};
  int retires_seen;
  int outcomes;
  bit matched;
  int dead = NumChannels - 1;
  int peak[NumChannels];
  int popped;
  int unsigned data;
  int unsigned head;
  longint estimate;
  longint gap;
  logic [7:0] entry[2];

  init_roles();
  @(negedge clk);
  fuse_defaults();
  fuse_map(0, 0, fused_row);
  boot_word_stuck(0, 32 * SpareRowBase + fused_column, 11, 1'b1);
  boot_row_stuck(0, fused_row, 1'b0);
  words[0].push_back(32 * fused_row + fused_column);
  foreach (extra_words[index]) begin
    boot_word_stuck(0, extra_words[index], extra_bits[index], index % 2 == 0);
    words[0].push_back(extra_words[index]);
  end
  // bank 1, engine 1: 14 words, more than the 12 entries bank 0 leaves
  for (int index = 0; index < 14; index++) begin
    words[1].push_back((2 + 2 * index) * 32 + (7 * index) % 32);
    boot_word_stuck(1, words[1][index], (4 * index) % 55, index % 2);
  end
  // bank 2, engine 1 after bank 1: 13 words, which fit only once bank 0 has freed its four
  for (int index = 0; index < 13; index++) begin
    words[2].push_back((1 + 2 * index) * 32 + (5 * index + 3) % 32);
    boot_word_stuck(2, words[2][index], (3 * index + 1) % 55, (index + 1) % 2);
  end
  // bank 3, engine 0 after bank 0: 6 words against the 3 entries bank 2 leaves
  for (int index = 0; index < 6; index++) begin
    words[3].push_back((4 + 5 * index) * 32 + (9 * index + 2) % 32);
    boot_word_stuck(3, words[3][index], (8 * index + 5) % 55, index % 2);
  end

  boot_test = 1'b1;
  apply_reset(4);
  @(negedge clk);
  estimate = pcs_boot_cycles_estimate(RefWords);
  $display("boot_cam_order: boot with the strap high, the model expects about %0d cycles",
           estimate);
  pcs_boot_print();
  pcs_boot_expect_reports();

  // the model's order, worked by hand: both first tests end together, engine 0 first; the retest of
  // bank 0 ends before bank 2's first test on engine 1, and bank 3 starts after that retest
  if (!pcs_boot_predict() || pcs_boot_value(
          BootAmbiguous
      ) != 0 || pcs_boot_verdict(
          5, BootVerdictBank
      ) != -1) begin
    tb_error("model: the order of the failing verdicts is not definite");
  end
  for (int index = 0; index < 5; index++) begin
    $display("boot_cam_order: model verdict %0d: bank %0d on engine %0d, %s test, cycle %0d",
             index, pcs_boot_verdict(index, BootVerdictBank), pcs_boot_verdict(
             index, BootVerdictEngine), pcs_boot_verdict(index, BootVerdictStage
             ) == 1 ? "first" : "re", pcs_boot_verdict(index, BootVerdictCycle));
    if (pcs_boot_verdict(
            index, BootVerdictBank
        ) != order_bank[index] || pcs_boot_verdict(
            index, BootVerdictEngine
        ) != order_engine[index] || pcs_boot_verdict(
            index, BootVerdictStage
        ) != order_stage[index]) begin
      tb_error($sformatf(
               "model: verdict %0d is not bank %0d on engine %0d",
               index,
               order_bank[index],
               order_engine[index]
               ));
    end
  end
  if (pcs_boot_verdict(0, BootVerdictCycle) != pcs_boot_verdict(1, BootVerdictCycle)) begin
    tb_error("model: the first tests of banks 0 and 1 do not end together");
  end
  // every later verdict over a thousand cycles after the one before, well outside the model's
  // window
  for (int index = 2; index < 5; index++) begin
    gap = pcs_boot_verdict(index, BootVerdictCycle) - pcs_boot_verdict(index - 1, BootVerdictCycle);
    $display("boot_cam_order: verdict %0d comes %0d cycles after verdict %0d", index, gap,
             index - 1);
    if (gap < 1000) begin
      tb_error($sformatf("model: verdict %0d only %0d cycles after the one before", index, gap));
    end
  end
  if (!pcs_boot_retired(
          0
      ) || !pcs_boot_retired(
          1
      ) || pcs_boot_retired(
          2
      ) || !pcs_boot_retired(
          3
      ) || pcs_boot_value(
          BootCamUsed
      ) != 13 || pcs_boot_cam(
          0
      ) / 1024 != 2 || pcs_boot_entry(
          0, 0
      ) != 'h80 + fused_row) begin
    tb_error("model: banks 0, 1 and 3 not retired, or bank 2 not holding the CAM");
  end

  // follow the fifo through the boot test: each retirement is a point where the CAM must hold
  // exactly one bank's words
  retires_seen = 0;
  outcomes = 0;
  while (boot_done_cycle < 0) begin
    rd(hdr("PCS_FIFO_HEAD_OFFSET"), head);
    if (!get_field(head, "PCS_FIFO_HEAD_VALID", 1)) begin
      wait_cycles(200);
      continue;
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
               "unexpected fifo report during boot: class %0d memory %0d word %0d",
               get_field(
                   head, "PCS_FIFO_HEAD_CLASS"
               ),
               get_field(
                   head, "PCS_FIFO_HEAD_MEMORY"
               ),
               get_field(
                   head, "PCS_FIFO_HEAD_ADDR"
               )
               ));
    end
    wr(hdr("PCS_FIFO_POP_OFFSET"), 1);
    if (get_field(head, "PCS_FIFO_HEAD_CLASS") != hdr("PCS_CLASS_RETIRE")) begin
      continue;
    end
    $display("boot_cam_order: bank %0d retired, seen at %0d", get_field(
             head, "PCS_FIFO_HEAD_MEMORY"), cycle - release_cycle);
    if (retires_seen >= 3 || get_field(
            head, "PCS_FIFO_HEAD_MEMORY"
        ) != retired_order[retires_seen]) begin
      tb_error($sformatf(
               "retirement %0d of the boot is bank %0d",
               retires_seen,
               get_field(
                   head, "PCS_FIFO_HEAD_MEMORY"
               )
               ));
      retires_seen++;
      continue;
    end
    wait_cycles(32);
    case (retires_seen)
      // the tie: bank 0 took four entries first, so bank 1 did not fit
      0: cam_order_snapshot("bank 1 retired", 0, words[0], 0, none, 1'b0, matched);
      // the failed retest of bank 0 freed all four
      1: cam_order_snapshot("bank 0 retired", 0, none, 0, words[0], 1'b1, matched);
      // bank 2 took 13 entries, more than bank 0 had left, and bank 3 no longer fits
      default: cam_order_snapshot("bank 3 retired", 2, words[2], 0, words[0], 1'b0, matched);
    endcase
    outcomes += matched;
    retires_seen++;
  end
  if (retires_seen != 3) begin
    tb_error($sformatf("%0d retirements seen during boot, expected 3", retires_seen));
  end
  wait_init(estimate + pcs_boot_cycles_tolerance());
  $display("boot_cam_order: %0d outcomes of the CAM order seen", outcomes);

  wait_cycles(300);
  check_boot_outcome("boot_cam_order");
  cam_order_snapshot("after boot", 2, words[2], 0, words[0], 1'b0, matched);
  rd(BootRetired0Offset, data);
  if (data != 32'h0000_000b) begin
    tb_error($sformatf("BOOT_RETIRED0 0x%08x, expected banks 0, 1 and 3", data));
  end
  read_row_map(0, entry);
  if (entry[0] !== 8'h80 + 8'(fused_row) || entry[1] !== 8'h00) begin
    tb_error($sformatf(
             "bank 0 ROW_MAP entries 0x%02x 0x%02x, expected spare 0 bad with row %0d",
             entry[0],
             entry[1],
             fused_row
             ));
  end

  // channels 0 to 2 histogram, channel 3 has no bank
  for (int channel = 0; channel < NumChannels; channel++) begin
    peak[channel] = -1;
  end
  boot_traffic(40_000, peak);
  rd(ch_reg("REJ_NOBANK", dead), data);
  if (data == 0 || pcs_model_stat(dead, StatPackets) != 0) begin
    tb_error($sformatf(
             "channel %0d: %0d no-bank rejects, %0d packets",
             dead,
             data,
             pcs_model_stat(
                 dead, StatPackets
             )
             ));
  end
  check_class_counts(32'h0fff);
  drain_fifo(popped);
  $display("boot_cam_order: %0d fifo reports matched the model after boot", popped);
endtask
