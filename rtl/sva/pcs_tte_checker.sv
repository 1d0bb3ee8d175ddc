module pcs_tte_checker
  import pcs_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               lock,
    input logic        [  SegmentIdWidth-1:0] segment,
    input logic                               copy,
    input logic                               copy_flag,
    input logic                               predict_pass,
    input logic                               test_pass,
    input logic                               pause_active,
    input logic                               pause_end,
    input logic        [      PauseWidth-1:0] pause_length,
    input logic                               rd_req,
    input ref_addr_t                          rd_addr,
    input logic                               rd_gnt,
    input logic                               wr_req,
    input ref_addr_t                          wr_addr,
    input logic                               wr_gnt,
    input word_t                              wr_word,
    input logic                               rsp_valid,
    input word_state_e                        rsp_state,
    input logic                               walk_active,
    input element_t                           element,
    input logic        [SegmentAddrWidth-1:0] step,
    input logic        [                 2:0] op_index,
    input logic        [SegmentAddrWidth-1:0] offset,
    input logic                               word_skip,
    input march_op_t                          op,
    input logic        [    SegmentWords-1:0] skip
);

  localparam int unsigned QuietWidth = PauseWidth + 1;

  logic [SegmentAddrWidth:0] copied_q;
  logic [  SegmentWords-1:0] bad_q;
  logic [    QuietWidth-1:0] quiet_q;

  // words whose copy read was not correctable, counted from the responses
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !lock) begin
      copied_q <= '0;
      bad_q    <= '0;
    end else if (copy && rsp_valid) begin
      copied_q <= copied_q + 1'b1;
      bad_q[copied_q[SegmentAddrWidth-1:0]] <= rsp_state != WsClean;
    end
  end

  // cycles since the last access of the engine
  always_ff @(posedge clk_i) begin
    if (!rst_ni || rd_gnt || wr_gnt) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // accesses stay in the locked segment
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_gnt |-> lock && wr_addr[RefAddrWidth-1:SegmentAddrWidth] == segment)
  else $error("test write to %0d outside the locked segment", $sampled(wr_addr));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt |-> lock && rd_addr[RefAddrWidth-1:SegmentAddrWidth] == segment)
  else $error("test read of %0d outside the locked segment", $sampled(rd_addr));

  // a word with a bad copy is neither written nor read by the test
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_gnt |-> !bad_q[wr_addr[SegmentAddrWidth-1:0]])
  else $error("test write to word %0d whose copy did not read clean", $sampled(wr_addr));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt && !copy |-> !bad_q[rd_addr[SegmentAddrWidth-1:0]])
  else $error("test read of word %0d whose copy did not read clean", $sampled(rd_addr));

  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_flag == copy)
  else $error("copy flag differs from the copy state");

  // the registered step position matches the element and step it was derived from
  logic [SegmentAddrWidth-1:0] ordered;
  logic [SegmentAddrWidth-1:0] step_offset;

  assign ordered = element[ElemDownBit] ? ~step : step;
  assign step_offset = element[ElemFastRowBit] ? {ordered[0], ordered[SegmentAddrWidth-1:1]} :
      ordered;

  assert property (@(posedge clk_i) disable iff (!rst_ni) offset == step_offset)
  else $error("registered offset %0d differs from its step", $sampled(offset));

  assert property (@(posedge clk_i) disable iff (!rst_ni) op == element_op(element, 32'(op_index)))
  else $error("registered operation differs from operation %0d of the element", $sampled(op_index));

  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_active |-> word_skip == skip[offset])
  else $error("registered copy flag of word %0d differs from the copy pass", $sampled(offset));

  // a test state is the content itself or decodes uncorrectable at its own address
  // and through every one-bit address difference
  function automatic logic flagged_state(ref_addr_t addr, word_t word);
    check_t syndrome;
    logic   flagged;
    syndrome = word[WordWidth-1:DataWidth] ^ pcs_secded_pkg::data_check(word[DataWidth-1:0]) ^
        pcs_secded_pkg::addr_fold(addr);
    flagged = (syndrome == '0) || !(^syndrome);
    for (int unsigned index = 0; index < RefAddrWidth; index++) begin
      flagged = flagged && (syndrome != pcs_secded_pkg::AddrColumns[index]);
    end
    return flagged;
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_gnt |-> flagged_state(
      wr_addr, wr_word
  ))
  else
    $error(
        "test write of %h to %0d decodes clean or corrected", $sampled(wr_word), $sampled(wr_addr)
    );

  // writes only in the test pass, nothing at all in the prediction pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req |-> test_pass)
  else $error("test write outside the test pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni) predict_pass |-> !rd_req && !wr_req)
  else $error("memory request in the prediction pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pause_active |-> test_pass)
  else $error("pause outside the test pass");

  // a pause issues nothing and lasts its length
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pause_active |-> !rd_req && !wr_req && !rd_gnt && !wr_gnt)
  else $error("memory access during a pause");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pause_end |-> quiet_q >= QuietWidth'(pause_length))
  else
    $error(
        "pause of %0d cycles ended after %0d quiet cycles",
        $sampled(
            pause_length
        ),
        $sampled(
            quiet_q
        )
    );

endmodule

bind pcs_tte pcs_tte_checker u_pcs_tte_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lock        (seg.lock),
    .segment     (seg.segment),
    .copy        (seg.copy),
    .copy_flag   (copy_q),
    .predict_pass(state_q == StPredict),
    .test_pass   (state_q == StTest),
    .pause_active(pause_active),
    .pause_end   (pause_active && op_fire),
    .pause_length(element_q[ElemPauseLsb+:PauseWidth]),
    .rd_req      (ref_port.rd_req),
    .rd_addr     (ref_port.rd_addr),
    .rd_gnt      (ref_port.rd_gnt),
    .wr_req      (ref_port.wr_req),
    .wr_addr     (ref_port.wr_addr),
    .wr_gnt      (ref_port.wr_gnt),
    .wr_word     (ref_port.wr_word),
    .rsp_valid   (ref_port.rsp_valid),
    .rsp_state   (ref_port.rsp_state),
    .walk_active (walk_active),
    .element     (element_q),
    .step        (step_q),
    .op_index    (op_index_q),
    .offset      (offset_q),
    .word_skip   (word_skip_q),
    .op          (op_q),
    .skip        (skip_q)
);
