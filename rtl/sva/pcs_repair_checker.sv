module pcs_repair_checker
  import pcs_pkg::*;
#(
    parameter int unsigned FreeWidth = $clog2(CamEntries + 1)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        take,
    input bank_id_t                    take_bank,
    input logic                        take_retest,
    input logic                        free,
    input bank_id_t                    free_bank,
    input logic       [CamEntries-1:0] valid_q,
    input bank_id_t   [CamEntries-1:0] bank_q,
    input bank_addr_t [CamEntries-1:0] word_q,
    input logic       [CamEntries-1:0] free_pick,
    input logic       [ FreeWidth-1:0] free_count_q,
    input logic                        alloc_q,
    input bank_id_t                    alloc_bank_q,
    input logic                        verdict_q,
    input logic                        retest_q,
    input bank_id_t                    verdict_bank_q,
    input logic                        report_q,
    input bank_id_t                    report_bank_q,
    input bank_addr_t                  report_word_q
);

  int unsigned failures = 0;

  function automatic void flag(string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic logic has_entry(logic [CamEntries-1:0] valid, bank_id_t [CamEntries-1:0] banks,
                                     bank_addr_t [CamEntries-1:0] words, bank_id_t bank,
                                     bank_addr_t word, logic any_word);
    logic value;
    value = 1'b0;
    for (int unsigned entry = 0; entry < CamEntries; entry++) begin
      if (valid[entry] && banks[entry] == bank && (any_word || words[entry] == word)) begin
        value = 1'b1;
      end
    end
    return value;
  endfunction

  // entries repair distinct words
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned first = 0; first < CamEntries; first++) begin
        for (int unsigned second = first + 1; second < CamEntries; second++) begin
          assert (!(valid_q[first] && valid_q[second] && bank_q[first] == bank_q[second]
              && word_q[first] == word_q[second]))
          else
            flag($sformatf(
                 "entries %0d and %0d both repair bank %0d word %0d",
                 first,
                 second,
                 bank_q[first],
                 word_q[first]
                 ));
        end
      end
    end
  end

  // allocation always finds a free entry, and no failed test is taken while one is in hand
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_q |-> $onehot(free_pick))
  else flag("allocation without a free entry");

  logic busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= (take || busy_q) && !verdict_q;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !busy_q)
  else flag($sformatf("failed test of bank %0d taken during an allocation", take_bank));

  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_q |-> busy_q)
  else flag($sformatf("verdict on bank %0d without a failed test", verdict_bank_q));

  // a failed test in hand keeps the entries of a repaired bank
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && take_retest |-> has_entry(
      valid_q, bank_q, word_q, take_bank, '0, 1'b1
  ))
  else flag($sformatf("retest of bank %0d failed without its entries", take_bank));

  // every report names an entry that is in place
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_q |-> has_entry(
      valid_q, bank_q, word_q, report_bank_q, report_word_q, 1'b0
  ))
  else
    flag($sformatf("repair of bank %0d word %0d without an entry", report_bank_q, report_word_q));

  // a retest is ordered only with the entries in place, and a retired bank keeps none
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_q && retest_q |-> has_entry(
      valid_q, bank_q, word_q, verdict_bank_q, '0, 1'b1
  ))
  else flag($sformatf("retest of bank %0d without entries", verdict_bank_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_q && !retest_q |-> !has_entry(
      valid_q, bank_q, word_q, verdict_bank_q, '0, 1'b1
  ))
  else flag($sformatf("retired bank %0d keeps entries", verdict_bank_q));

  // a bank retired outside the allocator loses its entries, and never one in allocation
  assert property (@(posedge clk_i) disable iff (!rst_ni) free |=> !has_entry(
      valid_q, bank_q, word_q, $past(free_bank), '0, 1'b1
  ))
  else flag($sformatf("retired bank %0d keeps entries after its free", $past(free_bank)));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free |-> !(alloc_q && alloc_bank_q == free_bank))
  else flag($sformatf("entries of bank %0d freed during its allocation", free_bank));

  // a repaired bank keeps its entries until it is retired
  logic [2**BankIdWidth-1:0] repaired_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      repaired_q <= '0;
    end else begin
      if (verdict_q && retest_q) begin
        repaired_q[verdict_bank_q] <= 1'b1;
      end
      if (verdict_q && !retest_q) begin
        repaired_q[verdict_bank_q] <= 1'b0;
      end
      if (free) begin
        repaired_q[free_bank] <= 1'b0;
      end
    end
  end

  for (genvar bank = 0; bank < 2 ** BankIdWidth; bank++) begin : g_bank
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        repaired_q[bank] && !(verdict_q && !retest_q && verdict_bank_q == bank_id_t'(bank))
        && !(free && free_bank == bank_id_t'(bank)) |->
        has_entry(
        valid_q, bank_q, word_q, bank_id_t'(bank), '0, 1'b1
    ))
    else flag($sformatf("repaired bank %0d lost its entries", bank));
  end

  // the registered free count follows the entries
  logic [FreeWidth-1:0] free_expected;

  assign free_expected = FreeWidth'(CamEntries - $countones(valid_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q == free_expected)
  else flag($sformatf("free count %0d, expected %0d", free_count_q, free_expected));

  // reset empties the cam
  assert property (@(posedge clk_i) rst_ni && $past(!rst_ni) |-> valid_q == '0)
  else flag("entries valid after reset");

endmodule

bind pcs_repair pcs_repair_checker #(
    .FreeWidth(FreeWidth)
) u_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .take          (map.take),
    .take_bank     (map.take_bank),
    .take_retest   (map.take_retest),
    .free          (map.free),
    .free_bank     (map.free_bank),
    .valid_q       (valid_q),
    .bank_q        (bank_q),
    .word_q        (word_q),
    .free_pick     (free_pick),
    .free_count_q  (free_count_q),
    .alloc_q       (alloc_q),
    .alloc_bank_q  (alloc_bank_q),
    .verdict_q     (verdict_q),
    .retest_q      (retest_q),
    .verdict_bank_q(verdict_bank_q),
    .report_q      (report_q),
    .report_bank_q (report_bank_q),
    .report_word_q (report_word_q)
);
