// a stuck fuse address bit: every record read from another word is refused, and no repair lands
// in a wrong bank or spare
task automatic test_fuse_stuck_addr();
  int stuck_bits[3] = '{1, 4, 0};
  bit stuck_values[3] = '{1'b1, 1'b0, 1'b1};

  init_roles();
  for (int round = 0; round < 3; round++) begin
    fuse_outcome_t outcome;
    logic [7:0] expected[NumBanks][2];
    int loaded = 0;
    int refused = 0;
    int popped;
    int unsigned data;

    @(negedge clk);
    fuse_defaults();
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int spare = 0; spare < 2; spare++) begin
        int word = fuse_word(bank, spare);
        int reached = word;
        logic [7:0] entry;
        if (word % 7 == 5) begin
          fuse_mark_bad(bank, spare);
          entry = row_entry(1'b0, 1'b1, 1'b0, 0);
        end else begin
          fuse_map(bank, spare, (3 * bank + 16 * spare + round) % 32);
          entry = row_entry(1'b1, 1'b0, 1'b0, (3 * bank + 16 * spare + round) % 32);
        end
        reached[stuck_bits[round]] = stuck_values[round];
        expected[bank][spare] = reached == word ? entry : 8'h00;
        if (reached == word) begin
          loaded++;
        end else begin
          refused++;
        end
      end
    end
    fuse.stuck_bit = stuck_bits[round];
    fuse.stuck_value = stuck_values[round];
    $display("fuse_stuck_addr round %0d: address bit %0d stuck at %0d, %0d records at their own word",
             round, stuck_bits[round], stuck_values[round], loaded);

    boot_with_fuses(outcome);
    if (outcome.loaded != loaded || outcome.refused != refused) begin
      tb_error($sformatf("fuse prediction: %0d loaded, %0d refused, worked out %0d and %0d",
                         outcome.loaded, outcome.refused, loaded, refused));
    end
    check_row_map(expected, $sformatf("fuse_stuck_addr round %0d", round));
    check_boot_registers(loaded, refused, 1'b0, $sformatf("fuse_stuck_addr round %0d", round));
    rd(err_count_reg(ClassFuse), data);
    if (data != refused) begin
      tb_error($sformatf("ERR_COUNT[%0d] is %0d, expected %0d", ClassFuse, data, refused));
    end
    check_class_counts(1 << ClassFuse);
    check_zero_counts(32'h07ff);
    rd(hdr("PCS_ALARM_STATUS_OFFSET"), data);
    if (data != (1 << AlarmFuseBit)) begin
      tb_error($sformatf("ALARM_STATUS 0x%08x, only the fuse alarm expected", data));
    end
    if (!safety.shows_fault()) begin
      tb_error("fault_o shows no fault with the fuse alarm set");
    end
    drain_fifo(popped, 1'b1);
    if (popped != refused) begin
      tb_error($sformatf("%0d fifo entries, expected %0d fuse reports", popped, refused));
    end
  end
endtask
