module pcs_tte
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16,
    parameter bit          WrapperPort = 1'b0,
    parameter int unsigned AddrWidth   = RefAddrWidth,
    // the port list fixes the name, which hides the package's histogram data width
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned DataWidth   = WordWidth
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  init_done_i,
           pcs_cfg_if.engine                      cfg,
           pcs_ref_if.client                      ref_port,
           pcs_seg_if.engine                      seg,
           pcs_err_if.source                      err,
    output logic             [              31:0] status_o,
    input  logic                                  start_i,
    input  logic             [SegmentIdWidth-1:0] segment_i,
    input  mtb_geometry_t                         geometry_i,
    input  logic                                  skip_pause_i,
    input  mem_id_t                               mem_i,
    input  logic                                  abort_i,
    output logic                                  done_o,
    output logic                                  pass_o,
    output logic                                  keep_o
);

  localparam int unsigned Segments = RefWordsPerChannel * NumChannels / SegmentWords;
  localparam int unsigned SweepWidth = 16;
  localparam int unsigned OpIndexWidth = 3;
  localparam int unsigned ReadCountWidth = 12;
  localparam int unsigned OpCountWidth = 3;
  localparam int unsigned RotationWidth = $clog2(SegmentAddrWidth + 1);

  // rows of the reference store hold 32 words, so fast row alternates the two halves
  localparam int unsigned StoreRowBits = 5;

  // misr polynomials x^55 + x^24 + 1 and, on the wrapper width, x^65 + x^18 + 1, both
  // irreducible, in galois form
  localparam int unsigned MisrTap = (DataWidth == MtbDataWidth) ? 18 : 24;

  typedef logic [DataWidth-1:0] test_word_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef test_word_t [2**BgIndexWidth-1:0] wide_table_t;

  localparam test_word_t MisrTaps = test_word_t'((1 << MisrTap) | 1);

  typedef enum logic [2:0] {
    StIdle,
    StCopy,
    StPredict,
    StTest,
    StCompare,
    StRestore,
    StUnlock
  } state_e;

  typedef logic [SegmentAddrWidth-1:0] offset_t;
  typedef logic [SegmentAddrWidth:0] count_t;
  typedef logic [SegmentIdWidth-1:0] segment_t;
  typedef logic [BgIndexWidth-1:0] bg_index_t;
  typedef logic [RotationWidth-1:0] rotation_t;

  function automatic bg_index_t lowest_bg(logic [NumBackgrounds-1:0] mask);
    bg_index_t index;
    index = '0;
    for (int unsigned bit_index = NumBackgrounds; bit_index > 0; bit_index--) begin
      if (mask[bit_index-1]) begin
        index = bg_index_t'(bit_index - 1);
      end
    end
    return index;
  endfunction

  function automatic offset_t rotate_left(offset_t value, rotation_t amount);
    offset_t rotated;
    rotated = value;
    for (int unsigned shift = 1; shift < SegmentAddrWidth; shift++) begin
      if (32'(amount) == shift) begin
        rotated = (value << shift) | (value >> (SegmentAddrWidth - shift));
      end
    end
    return rotated;
  endfunction

  // word of a step: fast row takes the row from the low step bits, so rows of 32 words
  // visit 0, 32, 1, 33 and so on in the segment
  function automatic offset_t word_offset(element_t element, offset_t step, rotation_t row_bits);
    offset_t ordered;
    ordered = element[ElemDownBit] ? ~step : step;
    return element[ElemFastRowBit] ? rotate_left(ordered, row_bits) : ordered;
  endfunction

  // the first step of an element is the first or the last word in either addressing
  function automatic offset_t first_offset(element_t element);
    return element[ElemDownBit] ? offset_t'(SegmentWords - 1) : '0;
  endfunction

  function automatic test_word_t misr_step(test_word_t signature, test_word_t data);
    return ({signature[DataWidth-2:0], 1'b0} ^ (signature[DataWidth-1] ? MisrTaps : '0)) ^ data;
  endfunction

  // background k over the whole test word, groups of 2**(k-1) ones and zeros
  function automatic test_word_t wide_background(int unsigned index);
    test_word_t value;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      value[bit_index] = (index == 0) ? 1'b0 : 1'((bit_index >> (index - 1)) & 1);
    end
    return value;
  endfunction

  function automatic wide_table_t wide_table_init();
    wide_table_t table_value;
    table_value = '0;
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      table_value[index] = wide_background(index);
    end
    return table_value;
  endfunction

  function automatic addr_t word_addr(segment_t segment, offset_t offset);
    return addr_t'({segment, offset});
  endfunction

  state_e                             state_q;
  segment_t                           segment_q;
  logic       [       SweepWidth-1:0] sweeps_q;
  element_t   [      MaxElements-1:0] program_q;
  logic       [ElementIndexWidth-1:0] last_q;
  logic       [   NumBackgrounds-1:0] bg_mask_q;

  // segment settings of the wrapper instance, constant in the store's
  rotation_t                          row_bits;
  logic                               skip_pause;
  test_word_t                         data_mask;
  mem_id_t                            report_mem;

  // copy pass, with its own flag beside the state for the read address select
  logic                               copy_q;
  count_t                             issued_q;
  count_t                             copied_q;
  offset_t                            copy_offset;
  logic                               copy_bad;
  logic                               copy_unclean;
  logic       [     SegmentWords-1:0] skip_q;

  // walk pointer
  logic                               walk_start;
  element_t                           element_q;
  logic       [ElementIndexWidth-1:0] element_index_q;
  bg_index_t                          bg_q;
  logic                               first_bg_q;
  offset_t                            step_q;
  logic       [     OpIndexWidth-1:0] op_index_q;
  logic       [       PauseWidth-1:0] pause_q;
  logic                               walk_done_q;

  // word, copy flag and operation of the current step, registered with the walk
  // pointer so that the store requests and their grants start from registers
  offset_t                            offset_q;
  offset_t                            offset_next;
  logic                               offset_load;
  logic                               word_skip_q;
  march_op_t                          op_q;
  offset_t                            step_offset;
  element_t                           next_element;

  // current operation
  logic                               element_runs;
  logic                               element_pause;
  logic                               element_skip;
  logic       [     OpCountWidth-1:0] op_count;
  test_word_t                         original;
  test_word_t                         pattern;
  test_word_t                         expected;
  logic                               walk_active;
  logic                               pause_active;
  logic                               access;
  logic                               op_fire;
  logic                               op_last;
  logic                               element_last;
  logic       [   NumBackgrounds-1:0] bg_above;
  bg_index_t                          next_bg;

  // restore through the port, wrapper instance only
  logic                               restore_req;
  offset_t                            restore_offset;
  offset_t                            restore_next;
  count_t                             restored_q;

  // signatures
  test_word_t                         predicted_q;
  test_word_t                         misr_q;
  logic       [   ReadCountWidth-1:0] reads_issued_q;
  logic       [   ReadCountWidth-1:0] reads_back_q;

  // segment verdict
  logic                               copy_failed_q;
  logic                               pass_q;

  // error report
  logic                               err_valid_q;
  err_class_e                         err_class_q;
  ref_addr_t                          err_addr_q;
  check_t                             err_syndrome_q;

  // element decode
  assign element_runs  = !element_q[ElemFirstBgBit] || first_bg_q;
  assign element_pause = element_q[ElemPauseBit];
  assign element_skip  = !element_runs || element_pause;

  always_comb begin
    op_count = element_q[ElemOpCountLsb+:OpCountWidth];
    if (op_count == '0) begin
      op_count = OpCountWidth'(1);
    end else if (op_count > OpCountWidth'(MaxOps)) begin
      op_count = OpCountWidth'(MaxOps);
    end
  end
  assign expected = original ^ pattern;

  // pauses take time in the test pass alone, a word with a bad copy is passed over
  assign walk_active = (state_q == StPredict || state_q == StTest) && !walk_done_q;
  assign pause_active = state_q == StTest && walk_active && element_runs && element_pause &&
      !skip_pause;
  assign access = state_q == StTest && walk_active && !element_skip && !word_skip_q;

  always_comb begin
    op_fire = 1'b0;
    if (walk_active) begin
      if (pause_active) begin
        op_fire = (pause_q == element_q[ElemPauseLsb+:PauseWidth]);
      end else if (access) begin
        op_fire = op_q.write ? ref_port.wr_gnt : ref_port.rd_gnt;
      end else begin
        op_fire = 1'b1;
      end
    end
  end

  assign op_last = element_skip || word_skip_q || (op_index_q == op_count - 1'b1);
  assign element_last = element_skip || (step_q == offset_t'(SegmentWords - 1));

  always_comb begin
    for (int unsigned index = 0; index < NumBackgrounds; index++) begin
      bg_above[index] = bg_mask_q[index] && (bg_index_t'(index) > bg_q);
    end
  end
  assign next_bg = lowest_bg(bg_above);

  // reference requests, none in the cycle of an abort
  assign ref_port.rd_req = ((copy_q && !issued_q[SegmentAddrWidth]) || (access && !op_q.write)) &&
      !(WrapperPort && abort_i);
  assign ref_port.rd_addr = word_addr(
      segment_q, copy_q ? issued_q[SegmentAddrWidth-1:0] : offset_q
  );
  assign ref_port.wr_req = ((access && op_q.write) || restore_req) && !(WrapperPort && abort_i);
  assign ref_port.wr_addr = word_addr(segment_q, restore_req ? restore_offset : offset_q);
  assign ref_port.wr_word = restore_req ? original : expected;
  assign ref_port.wr_cond = 1'b0;

  // segment sequence
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      copy_q    <= 1'b0;
      segment_q <= '0;
      sweeps_q  <= '0;
      last_q    <= '0;
      bg_mask_q <= '0;
      issued_q  <= '0;
      copied_q  <= '0;
    end else if (WrapperPort && abort_i) begin
      state_q <= StIdle;
      copy_q  <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          issued_q <= '0;
          copied_q <= '0;
          if (WrapperPort ? start_i : (cfg.tte_enable && init_done_i)) begin
            last_q    <= cfg.tte_last;
            bg_mask_q <= cfg.tte_backgrounds;
            state_q   <= StCopy;
            copy_q    <= 1'b1;
            if (WrapperPort) begin
              segment_q <= segment_i;
            end
          end
        end
        StCopy: begin
          if (ref_port.rd_gnt) begin
            issued_q <= issued_q + 1'b1;
          end
          if (ref_port.rsp_valid) begin
            copied_q <= copied_q + 1'b1;
          end
          if (copied_q == count_t'(SegmentWords)) begin
            state_q <= StPredict;
            copy_q  <= 1'b0;
          end
        end
        StPredict: begin
          if (walk_done_q) begin
            state_q <= StTest;
          end
        end
        StTest: begin
          if (walk_done_q && reads_back_q == reads_issued_q) begin
            state_q <= StCompare;
          end
        end
        StCompare: state_q <= StRestore;
        StRestore: begin
          if (WrapperPort ? restored_q[SegmentAddrWidth] : seg.restore_done) begin
            state_q <= StUnlock;
          end
        end
        StUnlock: begin
          state_q <= StIdle;
          if (!WrapperPort) begin
            if (segment_q == segment_t'(Segments - 1)) begin
              segment_q <= '0;
              sweeps_q  <= sweeps_q + 1'b1;
            end else begin
              segment_q <= segment_q + 1'b1;
            end
          end
        end
        default:   state_q <= StIdle;
      endcase
    end
  end

  // program latched between segments
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      program_q <= '0;
    end else if (state_q == StIdle) begin
      program_q <= cfg.tte_program;
    end
  end

  // copy pass: every word that did not read clean is passed over, because through a decoder
  // fault its test writes could land in a word of another segment
  assign copy_offset  = copied_q[SegmentAddrWidth-1:0];
  assign copy_bad     = !(ref_port.rsp_state == WsClean || ref_port.rsp_state == WsCorrected);
  assign copy_unclean = ref_port.rsp_state != WsClean;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (state_q == StCopy && ref_port.rsp_valid) begin
      skip_q[copy_offset] <= copy_unclean;
    end
  end

  if (!WrapperPort) begin : g_store

    word_t original_q[SegmentWords];
    word_t copy_encoded;

    // corrected word re-encoded, an uncorrectable word kept as read
    pcs_secded_enc u_copy_enc (
        .data_i  (ref_port.rsp_data),
        .addr_i  ({segment_q, copy_offset}),
        .poison_i(1'b0),
        .word_o  (copy_encoded)
    );

    always_ff @(posedge clk_i) begin
      if (state_q == StCopy && ref_port.rsp_valid) begin
        original_q[copy_offset] <= copy_bad ? ref_port.rsp_word : copy_encoded;
      end
    end

    // the pattern is looked up from the background index beside the word select rather than
    // kept in its own registers, whose load enable would hang on the store's grant
    assign original       = original_q[offset_q];
    assign pattern        = op_q.invert ? TteInverseTable[bg_q] : TteBgTable[bg_q];

    // the store writes the segment back itself
    assign restore_req    = 1'b0;
    assign restore_offset = '0;
    assign restore_next   = '0;
    assign restored_q     = '0;

    assign row_bits       = rotation_t'(StoreRowBits);
    assign skip_pause     = 1'b0;
    assign data_mask      = '1;
    assign report_mem     = MemIdRef;

    assign seg.lock       = (state_q != StIdle);
    assign seg.segment    = segment_q;
    assign seg.copy       = (state_q == StCopy);
    assign seg.restore    = (state_q == StCompare);

    assign done_o         = 1'b0;
    assign pass_o         = 1'b0;
    assign keep_o         = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wrapper;
    assign unused_wrapper = ^{
      start_i, segment_i, geometry_i, skip_pause_i, mem_i, abort_i, pass_q, restore_next
    };
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_wrapper

    localparam int unsigned BufferWords = SegmentWords;
    localparam int unsigned BgTableSize = 2 ** BgIndexWidth;

    // the buffer is the only memory of this id in the block
    localparam mem_id_t BufferMemId = MemIdRef - 1'b1;

    localparam wide_table_t WideBgTable = wide_table_init();

    test_word_t                   mask_q;
    test_word_t                   check_bit_q;
    logic                         keep_one_q;
    logic       [BgTableSize-1:0] fix_q;
    rotation_t                    row_bits_q;
    logic                         skip_pause_q;
    mem_id_t                      mem_q;
    test_word_t                   kept_bit;
    test_word_t                   inverse_mask;
    logic                         buffer_write;
    test_word_t                   buffer_word;
    logic                         restoring;

    // segment settings, latched with the start
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        mask_q       <= '0;
        check_bit_q  <= '0;
        keep_one_q   <= 1'b0;
        row_bits_q   <= '0;
        skip_pause_q <= 1'b0;
        mem_q        <= '0;
      end else if (state_q == StIdle && start_i) begin
        for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
          mask_q[bit_index] <= bit_index <= 32'(geometry_i.width);
          check_bit_q[bit_index] <= bit_index == 32'(geometry_i.width);
        end
        keep_one_q <= !geometry_i.width[0];
        row_bits_q <= (32'(geometry_i.row_log2) >= SegmentAddrWidth) ? rotation_t'(SegmentAddrWidth) :
            rotation_t'(geometry_i.row_log2);
        skip_pause_q <= skip_pause_i;
        mem_q <= mem_i;
      end
    end

    // a background of even weight over the stored bits gets its check bit inverted; the
    // mask follows the latched width, which is stable long before the first pattern
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fix_q <= '0;
      end else begin
        for (int unsigned index = 0; index < BgTableSize; index++) begin
          fix_q[index] <= !(^(WideBgTable[index] & mask_q));
        end
      end
    end

    // every test state has odd weight against the stored word, so that it fails the check
    // bit at its own address and through every decoder fault an odd distance away; an odd
    // count of stored bits leaves bit width - k uninverted in the inverse of background k,
    // the check bit under background 0, so that the pause holds every bit inverted
    assign kept_bit = keep_one_q ? (check_bit_q >> bg_q) : '0;
    assign inverse_mask = mask_q ^ kept_bit;
    assign pattern = (WideBgTable[bg_q] & mask_q) ^ (fix_q[bg_q] ? check_bit_q : '0) ^
        (op_q.invert ? inverse_mask : '0);

    // copy reads land raw in the buffer, read one cycle ahead of their use: the walk reads at
    // its next word, the restore at its next write
    assign buffer_write = state_q == StCopy && ref_port.rsp_valid;
    assign restoring = state_q == StCompare || state_q == StRestore;

    pcs_ram_1r1w #(
        .Words(BufferWords),
        .Width(DataWidth),
        .MemId(BufferMemId)
    ) u_buffer (
        .clk_i    (clk_i),
        .rd_en_i  (state_q != StIdle && !buffer_write),
        .rd_addr_i(restoring ? restore_next : offset_next),
        .rd_data_o(buffer_word),
        .wr_en_i  (buffer_write),
        .wr_addr_i(copy_offset),
        .wr_data_i(ref_port.rsp_word & mask_q)
    );

    assign original = buffer_word;

    // restore of every word in order, each write held until granted
    assign restore_req = state_q == StRestore && !restored_q[SegmentAddrWidth];
    assign restore_offset = restored_q[SegmentAddrWidth-1:0];
    assign restore_next = restore_offset + offset_t'(restore_req && ref_port.wr_gnt);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        restored_q <= '0;
      end else if (state_q == StIdle) begin
        restored_q <= '0;
      end else if (restore_req && ref_port.wr_gnt) begin
        restored_q <= restored_q + 1'b1;
      end
    end

    assign row_bits = row_bits_q;
    assign skip_pause = skip_pause_q;
    assign data_mask = mask_q;
    assign report_mem = mem_q;

    assign seg.lock = 1'b0;
    assign seg.segment = '0;
    assign seg.copy = 1'b0;
    assign seg.restore = 1'b0;

    assign done_o = state_q == StUnlock && !abort_i;
    assign pass_o = done_o && pass_q;
    assign keep_o = done_o && pass_q && restored_q == count_t'(SegmentWords);

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_store;
    assign unused_store = ^{
      init_done_i,
      cfg.tte_enable,
      seg.restore_done,
      geometry_i.words_log2,
      ref_port.rsp_data,
      ref_port.rsp_syndrome,
      ref_port.wr_drop,
      copy_bad,
      sweeps_q
    };
    /* verilator lint_on UNUSEDSIGNAL */

  end

  // program walk, run once per pass over every enabled background
  assign walk_start   = state_q == StCopy || (state_q == StPredict && walk_done_q);
  assign step_offset  = word_offset(element_q, step_q + 1'b1, row_bits);
  assign next_element = program_q[element_index_q+1'b1];

  // next word of the walk, which the wrapper buffer reads a cycle ahead
  assign offset_load  = walk_start || (walk_active && op_fire && op_last);

  always_comb begin
    offset_next = offset_q;
    if (walk_start) begin
      offset_next = first_offset(program_q[0]);
    end else if (walk_active && op_fire && op_last) begin
      if (!element_last) begin
        offset_next = step_offset;
      end else if (element_index_q != last_q) begin
        offset_next = first_offset(next_element);
      end else if (bg_above == '0) begin
        offset_next = first_offset(element_q);
      end else begin
        offset_next = first_offset(program_q[0]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offset_q    <= '0;
      word_skip_q <= 1'b0;
    end else if (offset_load) begin
      offset_q    <= offset_next;
      word_skip_q <= skip_q[offset_next];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      element_q <= '0;
      element_index_q <= '0;
      bg_q <= '0;
      first_bg_q <= 1'b0;
      step_q <= '0;
      op_index_q <= '0;
      pause_q <= '0;
      walk_done_q <= 1'b0;
      op_q <= '0;
    end else if (walk_start) begin
      element_q <= program_q[0];
      op_q <= element_op(program_q[0], 0);
      element_index_q <= '0;
      bg_q <= lowest_bg(bg_mask_q);
      first_bg_q <= 1'b1;
      step_q <= '0;
      op_index_q <= '0;
      pause_q <= '0;
      walk_done_q <= (bg_mask_q == '0);
    end else if (walk_active) begin
      if (pause_active && !op_fire) begin
        pause_q <= pause_q + 1'b1;
      end
      if (op_fire) begin
        pause_q <= '0;
        if (!op_last) begin
          op_index_q <= op_index_q + 1'b1;
          op_q <= element_op(element_q, 32'(op_index_q) + 1);
        end else begin
          op_index_q <= '0;
          if (!element_last) begin
            step_q <= step_q + 1'b1;
            op_q   <= element_op(element_q, 0);
          end else begin
            step_q <= '0;
            if (element_index_q != last_q) begin
              element_index_q <= element_index_q + 1'b1;
              element_q <= next_element;
              op_q <= element_op(next_element, 0);
            end else if (bg_above == '0) begin
              walk_done_q <= 1'b1;
              op_q <= element_op(element_q, 0);
            end else begin
              element_index_q <= '0;
              element_q <= program_q[0];
              op_q <= element_op(program_q[0], 0);
              bg_q <= next_bg;
              first_bg_q <= 1'b0;
            end
          end
        end
      end
    end
  end

  // predicted signature and misr
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      predicted_q <= '0;
      misr_q <= '0;
      reads_issued_q <= '0;
      reads_back_q <= '0;
    end else if (state_q == StCopy) begin
      predicted_q <= '0;
      misr_q <= '0;
      reads_issued_q <= '0;
      reads_back_q <= '0;
    end else begin
      if (state_q == StPredict && walk_active && !element_skip && !word_skip_q && !op_q.write) begin
        predicted_q <= misr_step(predicted_q, expected);
      end
      if (state_q == StTest && ref_port.rd_gnt) begin
        reads_issued_q <= reads_issued_q + 1'b1;
      end
      if (state_q == StTest && ref_port.rsp_valid) begin
        misr_q <= misr_step(misr_q, ref_port.rsp_word & data_mask);
        reads_back_q <= reads_back_q + 1'b1;
      end
    end
  end

  // verdict: every copy read clean and the signatures equal
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      copy_failed_q <= 1'b0;
      pass_q <= 1'b0;
    end else if (state_q == StIdle) begin
      copy_failed_q <= 1'b0;
      pass_q <= 1'b0;
    end else begin
      if (state_q == StCopy && ref_port.rsp_valid && copy_unclean) begin
        copy_failed_q <= 1'b1;
      end
      if (state_q == StCompare) begin
        pass_q <= !copy_failed_q && misr_q == predicted_q;
      end
    end
  end

  // error reports: the copy pass decodes, the compare checks the signature
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_class_q <= ErrSignature;
      err_addr_q <= '0;
      err_syndrome_q <= '0;
    end else begin
      err_valid_q <= 1'b0;
      if (WrapperPort && abort_i) begin
        err_valid_q <= 1'b0;
      end else if (state_q == StCopy && ref_port.rsp_valid && ref_port.rsp_state != WsClean) begin
        err_valid_q <= 1'b1;
        err_class_q <= (!WrapperPort && ref_port.rsp_state == WsCorrected) ? ErrRefCe : ErrRefUe;
        err_addr_q <= ref_addr_t'(word_addr(segment_q, copy_offset));
        err_syndrome_q <= WrapperPort ? '0 : ref_port.rsp_syndrome;
      end else if (state_q == StCompare && misr_q != predicted_q) begin
        err_valid_q <= 1'b1;
        err_class_q <= ErrSignature;
        err_addr_q <= ref_addr_t'(word_addr(segment_q, offset_t'(0)));
        err_syndrome_q <= '0;
      end
    end
  end

  assign err.valid = err_valid_q && !(WrapperPort && abort_i);
  assign err.err_class = err_class_q;
  assign err.mem = report_mem;
  assign err.addr = err_addr_q;
  assign err.syndrome = err_syndrome_q;

  assign status_o = {sweeps_q, 7'd0, state_q != StIdle, 8'(segment_q)};

endmodule
