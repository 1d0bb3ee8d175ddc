module tb_secded;
  import pcs_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function longint unsigned ref_random();
  import "DPI-C" function longint unsigned ref_encode(
    longint unsigned data,
    int unsigned addr,
    int poison
  );
  import "DPI-C" function int ref_syndrome(
    longint unsigned word,
    int unsigned addr
  );
  import "DPI-C" function int ref_decode(
    longint unsigned word,
    int unsigned addr,
    output longint unsigned data
  );
  import "DPI-C" function int ref_fold_check();
  import "DPI-C" function int ref_fold_alias();

  localparam int unsigned CycleLimit = 100_000;
  localparam longint unsigned Seed = 64'h5eed_0001;

  logic clk;
  int unsigned cycles;
  int unsigned checks;
  int unsigned errors;

  data_t enc_data;
  ref_addr_t enc_addr;
  logic enc_poison;
  word_t enc_word;
  word_t dec_word;
  ref_addr_t dec_addr;
  check_t syndrome;
  data_t dec_data;
  word_state_e dec_state;

  pcs_secded_enc u_enc (
      .data_i  (enc_data),
      .addr_i  (enc_addr),
      .poison_i(enc_poison),
      .word_o  (enc_word)
  );

  pcs_secded_syndrome u_syndrome (
      .word_i    (dec_word),
      .addr_i    (dec_addr),
      .syndrome_o(syndrome)
  );

  pcs_secded_correct u_correct (
      .word_i    (dec_word),
      .syndrome_i(syndrome),
      .data_o    (dec_data),
      .state_o   (dec_state)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("FAIL secded: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("error: %s", message);
    end
  endfunction

  function automatic data_t random_data();
    return data_t'(ref_random());
  endfunction

  function automatic ref_addr_t random_addr();
    // every fourth address is zero, as in a bank
    longint unsigned value = ref_random();
    return (value[1:0] == 2'b00) ? '0 : ref_addr_t'(value >> 2);
  endfunction

  task automatic encode(input data_t data, input ref_addr_t addr, input logic poison,
                        output word_t word);
    longint unsigned expected;
    @(negedge clk);
    enc_data   = data;
    enc_addr   = addr;
    enc_poison = poison;
    @(posedge clk);
    expected = ref_encode(64'(data), 32'(addr), int'(poison));
    checks++;
    if (enc_word !== word_t'(expected)) begin
      fail($sformatf(
           "encode %h addr %h poison %0d: %h, expected %h",
           data,
           addr,
           poison,
           enc_word,
           word_t'(expected)
           ));
    end
    word = word_t'(expected);
  endtask

  // decodes with the design and the reference; the intended state and data are
  // checked too when given
  task automatic decode(input word_t word, input ref_addr_t addr, input bit check_intent,
                        input word_state_e intended_state, input data_t intended_data,
                        input string label);
    longint unsigned ref_data;
    int ref_state;
    check_t ref_check;
    @(negedge clk);
    dec_word = word;
    dec_addr = addr;
    @(posedge clk);
    ref_check = check_t'(ref_syndrome(64'(word), 32'(addr)));
    ref_state = ref_decode(64'(word), 32'(addr), ref_data);
    checks++;
    if (syndrome !== ref_check || dec_state !== word_state_e'(ref_state) ||
        dec_data !== data_t'(ref_data)) begin
      fail($sformatf(
           "%s: word %h addr %h gives syndrome %h state %s data %h, reference %h %0d %h",
           label,
           word,
           addr,
           syndrome,
           dec_state.name(),
           dec_data,
           ref_check,
           ref_state,
           data_t'(ref_data)
           ));
    end
    if (check_intent && (dec_state !== intended_state || dec_data !== intended_data)) begin
      fail($sformatf(
           "%s: word %h addr %h gives state %s data %h, intended %s %h",
           label,
           word,
           addr,
           dec_state.name(),
           dec_data,
           intended_state.name(),
           intended_data
           ));
    end
  endtask

  task automatic run_encode(int unsigned count);
    word_t word;
    for (int unsigned index = 0; index < count; index++) begin
      encode(random_data(), random_addr(), (ref_random() % 8) == 0, word);
    end
  endtask

  task automatic run_random_words(int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      decode(word_t'(ref_random()), random_addr(), 1'b0, WsClean, '0, "random word");
    end
  endtask

  task automatic run_single(int unsigned words);
    word_t word;
    data_t data;
    ref_addr_t addr;
    for (int unsigned index = 0; index < words; index++) begin
      data = random_data();
      addr = random_addr();
      encode(data, addr, 1'b0, word);
      decode(word, addr, 1'b1, WsClean, data, "clean");
      for (int unsigned position = 0; position < WordWidth; position++) begin
        decode(word ^ (word_t'(1) << position), addr, 1'b1, WsCorrected, data, $sformatf(
               "single error at %0d", position));
      end
    end
  endtask

  task automatic run_double(int unsigned words);
    word_t word;
    word_t corrupt;
    data_t data;
    ref_addr_t addr;
    for (int unsigned index = 0; index < words; index++) begin
      data = random_data();
      addr = random_addr();
      encode(data, addr, 1'b0, word);
      for (int unsigned first = 0; first < WordWidth; first++) begin
        for (int unsigned second = first + 1; second < WordWidth; second++) begin
          corrupt = word ^ (word_t'(1) << first) ^ (word_t'(1) << second);
          decode(corrupt, addr, 1'b1, WsUncorrectable, corrupt[DataWidth-1:0], $sformatf(
                 "double error at %0d and %0d", first, second));
        end
      end
    end
  endtask

  task automatic run_poison(int unsigned words, int unsigned flipped_words);
    word_t word;
    word_t clean_word;
    data_t data;
    ref_addr_t addr;
    for (int unsigned index = 0; index < words; index++) begin
      data = random_data();
      addr = random_addr();
      encode(data, addr, 1'b1, word);
      encode(data, addr, 1'b0, clean_word);
      if ((word ^ clean_word) !== {PoisonSyndrome, data_t'(0)}) begin
        fail($sformatf("poison of %h does not invert exactly the check bits", data));
      end
      decode(word, addr, 1'b1, WsPoisoned, data, "poisoned");
      if (index < flipped_words) begin
        for (int unsigned position = 0; position < WordWidth; position++) begin
          decode(word ^ (word_t'(1) << position), addr, 1'b1, WsUncorrectable,
                 word[DataWidth-1:0] ^ (data_t'(1) << position), $sformatf(
                 "poisoned with error at %0d", position));
        end
      end
    end
  endtask

  task automatic run_fold(int unsigned words);
    word_t word;
    data_t data;
    ref_addr_t addr;
    ref_addr_t other;
    int unsigned tried;
    for (int unsigned index = 0; index < words; index++) begin
      data = random_data();
      addr = ref_addr_t'(ref_random());
      encode(data, addr, 1'b0, word);
      tried = 0;
      for (int unsigned first = 0; first < RefAddrWidth; first++) begin
        for (int unsigned second = first; second < RefAddrWidth; second++) begin
          for (int unsigned third = second; third < RefAddrWidth; third++) begin
            // repeated indices stand for fewer flipped bits
            if (first == second && second != third) begin
              continue;
            end
            other = addr ^ (ref_addr_t'(1) << first);
            if (second != first) begin
              other = other ^ (ref_addr_t'(1) << second);
            end
            if (third != second) begin
              other = other ^ (ref_addr_t'(1) << third);
            end
            tried++;
            decode(word, other, 1'b1, WsUncorrectable, data, $sformatf(
                   "word of address %h read at %h", addr, other));
          end
        end
      end
      if (tried != 14 + 91 + 364) begin
        fail($sformatf("fold loop tried %0d addresses", tried));
      end
    end
  endtask

  // transparent test patterns as the interface specification lists them
  localparam word_t SpecBackground[NumBackgrounds] = '{
      55'h00000000000000,
      55'h6AAAAAAAAAAAAA,
      55'h0CCCCCCCCCCCCC,
      55'h30F0F0F0F0F0F0,
      55'h00FF00FF00FF00,
      55'h3F0000FFFF0000,
      55'h3FFFFF00000000
  };
  localparam word_t SpecInverse[NumBackgrounds] = '{
      55'h7DFFFFFFFFFFFF,
      55'h11555555555555,
      55'h7B333333333333,
      55'h5F0F0F0F0F0F0F,
      55'h5F00FF00FF00FF,
      55'h00FFFF0000FFFF,
      55'h410000FFFFFFFF
  };

  // the specification's rule: march background k, bit 54 inverted if its weight is odd,
  // inverse with every bit inverted but check bit (k + 1) mod 7
  function automatic void rule_patterns(int unsigned index, output word_t pattern,
                                        output word_t inverse);
    pattern = '0;
    for (int unsigned position = 0; position < WordWidth; position++) begin
      if (index > 0 && ((position >> (index - 1)) & 1) == 1) begin
        pattern[position] = 1'b1;
      end
    end
    if ($countones(pattern) % 2 == 1) begin
      pattern[WordWidth-1] = !pattern[WordWidth-1];
    end
    inverse = ~pattern;
    inverse[DataWidth+(index+1)%CheckWidth] = pattern[DataWidth+(index+1)%CheckWidth];
  endfunction

  task automatic check_tte_tables();
    word_t pattern;
    word_t inverse;
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      rule_patterns(index, pattern, inverse);
      checks++;
      if (pattern !== SpecBackground[index] || inverse !== SpecInverse[index]) begin
        fail($sformatf(
             "background %0d: rule gives %h and %h, table %h and %h",
             index,
             pattern,
             inverse,
             SpecBackground[index],
             SpecInverse[index]
             ));
      end
      checks++;
      if (TteBgTable[index] !== SpecBackground[index] ||
          TteInverseTable[index] !== SpecInverse[index]) begin
        fail($sformatf(
             "background %0d: package has %h and %h, specification %h and %h",
             index,
             TteBgTable[index],
             TteInverseTable[index],
             SpecBackground[index],
             SpecInverse[index]
             ));
      end
    end
  endtask

  // every test state of a clean word reads uncorrectable at its own address and
  // through each one-bit address difference
  task automatic run_tte_states(int unsigned words);
    word_t word;
    word_t state;
    data_t data;
    ref_addr_t addr;
    word_t pattern;
    for (int unsigned index = 0; index < words; index++) begin
      data = random_data();
      addr = ref_addr_t'(ref_random());
      encode(data, addr, 1'b0, word);
      for (int unsigned bg = 0; bg < NumBackgrounds; bg++) begin
        for (int unsigned inverse = 0; inverse < 2; inverse++) begin
          pattern = (inverse != 0) ? SpecInverse[bg] : SpecBackground[bg];
          // background 0 is the content itself
          if (pattern == '0) begin
            continue;
          end
          state = word ^ pattern;
          decode(state, addr, 1'b1, WsUncorrectable, state[DataWidth-1:0], $sformatf(
                 "background %0d%s of %h at its address %h",
                 bg,
                 (inverse != 0) ? " inverse" : "",
                 data,
                 addr
                 ));
          for (int unsigned position = 0; position < RefAddrWidth; position++) begin
            decode(state, addr ^ (ref_addr_t'(1) << position), 1'b1, WsUncorrectable,
                   state[DataWidth-1:0], $sformatf(
                   "background %0d%s of %h at %h read at %h",
                   bg,
                   (inverse != 0) ? " inverse" : "",
                   data,
                   addr,
                   addr ^ (ref_addr_t'(1) << position)
                   ));
          end
        end
      end
    end
  endtask

  initial begin
    int unsigned first_check;
    int fold_failures;
    cycles = 0;
    checks = 0;
    errors = 0;
    enc_data = '0;
    enc_addr = '0;
    enc_poison = 1'b0;
    dec_word = '0;
    dec_addr = '0;
    ref_seed(Seed);

    fold_failures = ref_fold_check();
    if (fold_failures != 0) begin
      fail($sformatf("fold columns: %0d zero sums of at most three columns", fold_failures));
    end
    fold_failures = ref_fold_alias();
    if (fold_failures != 0) begin
      fail($sformatf("fold values: %0d odd or unequal", fold_failures));
    end

    first_check = checks;
    run_encode(2000);
    $display("encode against reference: %0d words", checks - first_check);
    first_check = checks;
    run_random_words(4000);
    $display("random words decoded against reference: %0d", checks - first_check);
    first_check = checks;
    run_single(64);
    $display("single errors, all 55 positions on 64 words: %0d checks", checks - first_check);
    first_check = checks;
    run_double(4);
    $display("double errors, all 1485 pairs on 4 words: %0d checks", checks - first_check);
    first_check = checks;
    run_poison(64, 4);
    $display("poisoned words, with single errors on 4: %0d checks", checks - first_check);
    first_check = checks;
    run_fold(8);
    $display("wrong addresses at distance 1 to 3, 8 words: %0d checks", checks - first_check);
    first_check = checks;
    check_tte_tables();
    run_tte_states(32);
    $display("transparent test states, 13 patterns on 32 words at 15 addresses: %0d checks",
             checks - first_check);

    $display("checks %0d, errors %0d, cycles %0d", checks, errors, cycles);
    if (errors == 0) begin
      $display("PASS secded");
    end else begin
      $display("FAIL secded: %0d of %0d checks failed", errors, checks);
      $fatal(1, "secded failed");
    end
    $finish;
  end

endmodule
