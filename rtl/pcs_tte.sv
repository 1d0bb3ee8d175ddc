module pcs_tte
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    init_done_i,
           pcs_cfg_if.engine        cfg,
           pcs_ref_if.client        ref_port,
           pcs_seg_if.engine        seg,
           pcs_err_if.source        err,
    output logic             [31:0] status_o
);

  localparam int unsigned Segments = RefWordsPerChannel * NumChannels / SegmentWords;
  localparam int unsigned SweepWidth = 16;
  localparam int unsigned OpIndexWidth = 3;
  localparam int unsigned ReadCountWidth = 12;
  localparam int unsigned OpCountWidth = 3;

  // misr polynomial x^55 + x^24 + 1, primitive, in galois form
  localparam word_t MisrTaps = word_t'((1 << 24) | 1);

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

  // word of a step: fast row visits 0, 32, 1, 33 and so on in the segment
  function automatic offset_t word_offset(element_t element, offset_t step);
    offset_t ordered;
    ordered = element[ElemDownBit] ? ~step : step;
    return element[ElemFastRowBit] ? {ordered[0], ordered[SegmentAddrWidth-1:1]} : ordered;
  endfunction

  // the first step of an element is the first or the last word in either addressing
  function automatic offset_t first_offset(element_t element);
    return element[ElemDownBit] ? offset_t'(SegmentWords - 1) : '0;
  endfunction

  function automatic word_t misr_step(word_t signature, word_t data);
    return ({signature[WordWidth-2:0], 1'b0} ^ (signature[WordWidth-1] ? MisrTaps : '0)) ^ data;
  endfunction

  state_e                             state_q;
  segment_t                           segment_q;
  logic       [       SweepWidth-1:0] sweeps_q;
  element_t   [      MaxElements-1:0] program_q;
  logic       [ElementIndexWidth-1:0] last_q;
  logic       [   NumBackgrounds-1:0] bg_mask_q;

  // copy pass, with its own flag beside the state for the read address select
  logic                               copy_q;
  count_t                             issued_q;
  count_t                             copied_q;
  offset_t                            copy_offset;
  word_t                              copy_encoded;
  logic                               copy_bad;
  logic                               copy_unclean;
  word_t                              original_q      [SegmentWords];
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
  logic                               word_skip_q;
  march_op_t                          op_q;
  offset_t                            step_offset;
  element_t                           next_element;

  // current operation
  logic                               element_runs;
  logic                               element_pause;
  logic                               element_skip;
  logic       [     OpCountWidth-1:0] op_count;
  word_t                              pattern;
  word_t                              expected;
  logic                               walk_active;
  logic                               pause_active;
  logic                               access;
  logic                               op_fire;
  logic                               op_last;
  logic                               element_last;
  logic       [   NumBackgrounds-1:0] bg_above;
  bg_index_t                          next_bg;

  // signatures
  word_t                              predicted_q;
  word_t                              misr_q;
  logic       [   ReadCountWidth-1:0] reads_issued_q;
  logic       [   ReadCountWidth-1:0] reads_back_q;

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
  // the pattern is looked up from the background index beside the word select rather than
  // kept in its own registers, whose load enable would hang on the store's grant
  assign pattern = op_q.invert ? TteInverseTable[bg_q] : TteBgTable[bg_q];
  assign expected = original_q[offset_q] ^ pattern;

  // pauses take time in the test pass alone, a word with a bad copy is passed over
  assign walk_active = (state_q == StPredict || state_q == StTest) && !walk_done_q;
  assign pause_active = state_q == StTest && walk_active && element_runs && element_pause;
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

  // reference requests
  assign ref_port.rd_req = (copy_q && !issued_q[SegmentAddrWidth]) || (access && !op_q.write);
  assign ref_port.rd_addr = {segment_q, copy_q ? issued_q[SegmentAddrWidth-1:0] : offset_q};
  assign ref_port.wr_req = access && op_q.write;
  assign ref_port.wr_addr = {segment_q, offset_q};
  assign ref_port.wr_word = expected;
  assign ref_port.wr_cond = 1'b0;

  assign seg.lock = (state_q != StIdle);
  assign seg.segment = segment_q;
  assign seg.copy = (state_q == StCopy);
  assign seg.restore = (state_q == StCompare);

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
    end else begin
      case (state_q)
        StIdle: begin
          issued_q <= '0;
          copied_q <= '0;
          if (cfg.tte_enable && init_done_i) begin
            last_q    <= cfg.tte_last;
            bg_mask_q <= cfg.tte_backgrounds;
            state_q   <= StCopy;
            copy_q    <= 1'b1;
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
          if (seg.restore_done) begin
            state_q <= StUnlock;
          end
        end
        StUnlock: begin
          state_q <= StIdle;
          if (segment_q == segment_t'(Segments - 1)) begin
            segment_q <= '0;
            sweeps_q  <= sweeps_q + 1'b1;
          end else begin
            segment_q <= segment_q + 1'b1;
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

  // copy pass: corrected word re-encoded, an uncorrectable word kept as read; every word
  // that did not read clean is passed over, because through a decoder fault its test
  // writes could land in a word of an unlocked segment
  assign copy_offset = copied_q[SegmentAddrWidth-1:0];
  assign copy_bad = !(ref_port.rsp_state == WsClean || ref_port.rsp_state == WsCorrected);
  assign copy_unclean = ref_port.rsp_state != WsClean;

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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (state_q == StCopy && ref_port.rsp_valid) begin
      skip_q[copy_offset] <= copy_unclean;
    end
  end

  // program walk, run once per pass over every enabled background
  assign walk_start   = state_q == StCopy || (state_q == StPredict && walk_done_q);
  assign step_offset  = word_offset(element_q, step_q + 1'b1);
  assign next_element = program_q[element_index_q+1'b1];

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
      offset_q <= '0;
      word_skip_q <= 1'b0;
      op_q <= '0;
    end else if (walk_start) begin
      element_q <= program_q[0];
      offset_q <= first_offset(program_q[0]);
      word_skip_q <= skip_q[first_offset(program_q[0])];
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
            offset_q <= step_offset;
            word_skip_q <= skip_q[step_offset];
            op_q <= element_op(element_q, 0);
          end else begin
            step_q <= '0;
            if (element_index_q != last_q) begin
              element_index_q <= element_index_q + 1'b1;
              element_q <= next_element;
              offset_q <= first_offset(next_element);
              word_skip_q <= skip_q[first_offset(next_element)];
              op_q <= element_op(next_element, 0);
            end else if (bg_above == '0) begin
              walk_done_q <= 1'b1;
              offset_q <= first_offset(element_q);
              word_skip_q <= skip_q[first_offset(element_q)];
              op_q <= element_op(element_q, 0);
            end else begin
              element_index_q <= '0;
              element_q <= program_q[0];
              offset_q <= first_offset(program_q[0]);
              word_skip_q <= skip_q[first_offset(program_q[0])];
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
        misr_q <= misr_step(misr_q, ref_port.rsp_word);
        reads_back_q <= reads_back_q + 1'b1;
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
      if (state_q == StCopy && ref_port.rsp_valid && ref_port.rsp_state != WsClean) begin
        err_valid_q <= 1'b1;
        err_class_q <= (ref_port.rsp_state == WsCorrected) ? ErrRefCe : ErrRefUe;
        err_addr_q <= {segment_q, copy_offset};
        err_syndrome_q <= ref_port.rsp_syndrome;
      end else if (state_q == StCompare && misr_q != predicted_q) begin
        err_valid_q <= 1'b1;
        err_class_q <= ErrSignature;
        err_addr_q <= {segment_q, offset_t'(0)};
        err_syndrome_q <= '0;
      end
    end
  end

  assign err.valid = err_valid_q;
  assign err.err_class = err_class_q;
  assign err.mem = MemIdRef;
  assign err.addr = err_addr_q;
  assign err.syndrome = err_syndrome_q;

  assign status_o = {sweeps_q, 7'd0, seg.lock, 8'(segment_q)};

endmodule
