module pcs_tte_checker
  import pcs_pkg::*;
#(
    parameter bit          WrapperPort = 1'b0,
    parameter int unsigned AddrWidth   = RefAddrWidth,
    // the engine's parameter name, which hides the package's histogram data width
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned DataWidth   = WordWidth
    /* verilator lint_on VARHIDDEN */
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               lock,
    input logic                               busy,
    input logic        [  SegmentIdWidth-1:0] segment,
    input logic                               copy,
    input logic                               copy_flag,
    input logic                               predict_pass,
    input logic                               test_pass,
    input logic                               restore_pass,
    input logic                               pause_active,
    input logic                               pause_end,
    input logic        [      PauseWidth-1:0] pause_length,
    input logic                               skip_pause,
    input logic                               rd_req,
    input logic        [       AddrWidth-1:0] rd_addr,
    input logic                               rd_gnt,
    input logic                               wr_req,
    input logic        [       AddrWidth-1:0] wr_addr,
    input logic                               wr_gnt,
    input logic        [       DataWidth-1:0] wr_word,
    input logic                               rsp_valid,
    input word_state_e                        rsp_state,
    input logic                               buffer_write,
    input logic        [SegmentAddrWidth-1:0] buffer_offset,
    input logic                               walk_active,
    input element_t                           element,
    input logic        [SegmentAddrWidth-1:0] step,
    input logic        [                 2:0] op_index,
    input logic        [SegmentAddrWidth-1:0] offset,
    input logic        [                 2:0] row_bits,
    input logic                               word_skip,
    input march_op_t                          op,
    input logic        [    SegmentWords-1:0] skip,
    input logic        [       DataWidth-1:0] data_mask,
    input logic                               abort,
    input logic                               err_valid,
    input logic                               done,
    input logic                               pass,
    input logic                               keep
);

  localparam int unsigned QuietWidth = PauseWidth + 1;
  localparam int unsigned SegmentBits = AddrWidth - SegmentAddrWidth;
  localparam int unsigned OutstandingWidth = 8;

  logic [SegmentAddrWidth:0] copied_q;
  logic [  SegmentWords-1:0] bad_q;
  logic [    QuietWidth-1:0] quiet_q;

  // words whose copy read was not correctable, counted from the responses
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !busy) begin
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

  // reads granted and not yet answered; an abort leaves its reads to the controller, which
  // passes none of their responses on
  logic [OutstandingWidth-1:0] outstanding_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(rd_gnt) - OutstandingWidth'(rsp_valid);
    end
  end

  // accesses stay in the segment under test
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_gnt |-> busy && wr_addr[AddrWidth-1:SegmentAddrWidth] == segment[SegmentBits-1:0])
  else $error("test write to %0d outside the segment under test", $sampled(wr_addr));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt |-> busy && rd_addr[AddrWidth-1:SegmentAddrWidth] == segment[SegmentBits-1:0])
  else $error("test read of %0d outside the segment under test", $sampled(rd_addr));

  // a word with a bad copy is neither written nor read by the test
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_gnt && !restore_pass |-> !bad_q[wr_addr[SegmentAddrWidth-1:0]])
  else $error("test write to word %0d whose copy did not read clean", $sampled(wr_addr));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt && !copy |-> !bad_q[rd_addr[SegmentAddrWidth-1:0]])
  else $error("test read of word %0d whose copy did not read clean", $sampled(rd_addr));

  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_flag == copy)
  else $error("copy flag differs from the copy state");

  // copy responses land in the buffer in the order of their reads
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy && rd_gnt |-> rd_addr[SegmentAddrWidth-1:0] == SegmentAddrWidth'(copied_q + outstanding_q))
  else $error("copy read of word %0d out of order", $sampled(rd_addr));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_write |-> copy && buffer_offset == copied_q[SegmentAddrWidth-1:0])
  else $error("copy response written to buffer word %0d out of order", $sampled(buffer_offset));

  // the registered step position matches the element and step it was derived from
  logic [SegmentAddrWidth-1:0] ordered;
  logic [SegmentAddrWidth-1:0] step_offset;

  assign ordered = element[ElemDownBit] ? ~step : step;

  always_comb begin
    step_offset = ordered;
    if (element[ElemFastRowBit]) begin
      for (int unsigned shift = 1; shift < SegmentAddrWidth; shift++) begin
        if (32'(row_bits) == shift) begin
          step_offset = (ordered << shift) | (ordered >> (SegmentAddrWidth - shift));
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) offset == step_offset)
  else $error("registered offset %0d differs from its step", $sampled(offset));

  assert property (@(posedge clk_i) disable iff (!rst_ni) op == element_op(element, 32'(op_index)))
  else $error("registered operation differs from operation %0d of the element", $sampled(op_index));

  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_active |-> word_skip == skip[offset])
  else $error("registered copy flag of word %0d differs from the copy pass", $sampled(offset));

  // writes only in the test pass and the restore, nothing at all in the prediction pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req |-> test_pass || restore_pass)
  else $error("test write outside the test pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni) predict_pass |-> !rd_req && !wr_req)
  else $error("memory request in the prediction pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pause_active |-> test_pass && !skip_pause)
  else $error("pause outside the test pass or with pauses skipped");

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

  if (!WrapperPort) begin : g_store

    // a test state is the content itself or decodes uncorrectable at its own address
    // and through every one-bit address difference
    function automatic logic flagged_state(ref_addr_t addr, word_t word);
      check_t syndrome;
      logic   flagged;
      syndrome = word[WordWidth-1:pcs_pkg::DataWidth] ^ pcs_secded_pkg::data_check(
          word[pcs_pkg::DataWidth-1:0]) ^ pcs_secded_pkg::addr_fold(addr);
      flagged = (syndrome == '0) || !(^syndrome);
      for (int unsigned index = 0; index < RefAddrWidth; index++) begin
        flagged = flagged && (syndrome != pcs_secded_pkg::AddrColumns[index]);
      end
      return flagged;
    endfunction

    assert property (@(posedge clk_i) disable iff (!rst_ni) lock == busy)
    else $error("segment lock differs from the engine's busy state");

    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_gnt |-> flagged_state(
        ref_addr_t'(wr_addr), word_t'(wr_word)
    ))
    else
      $error(
          "test write of %h to %0d decodes clean or corrected", $sampled(wr_word), $sampled(wr_addr)
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni) !restore_pass || !wr_req)
    else $error("store engine writes in the restore");

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wrapper;
    assign unused_wrapper = ^{data_mask, err_valid, done, pass, keep};
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_wrapper

    logic [SegmentWords-1:0] restored_q;

    // words written by the restore of the current segment
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !busy) begin
        restored_q <= '0;
      end else if (restore_pass && wr_gnt) begin
        restored_q[wr_addr[SegmentAddrWidth-1:0]] <= 1'b1;
      end
    end

    // one operation per cycle, each request held with its word until granted or aborted
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_req && wr_req))
    else $error("read and write requested in one cycle");

    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_gnt |-> rd_req)
    else $error("read granted without a request");

    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_gnt |-> wr_req)
    else $error("write granted without a request");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req && !rd_gnt |=> abort || (rd_req && $stable(
        rd_addr
    )))
    else $error("read of %0d withdrawn before its grant", $past(rd_addr));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_req && !wr_gnt |=> abort || (wr_req && $stable(
        wr_addr
    ) && $stable(
        wr_word
    )))
    else $error("write to %0d changed before its grant", $past(wr_addr));

    // responses come only for reads outstanding, and none is left at the end of a segment
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy && rsp_valid |-> outstanding_q != '0)
    else $error("response with no read outstanding");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (test_pass || copy) && rsp_valid |-> busy)
    else $error("response taken outside a segment");

    assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> outstanding_q == '0)
    else $error("segment done with %0d reads outstanding", $sampled(outstanding_q));

    // a test state fails the check bit at its own address
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_gnt && test_pass |-> (^(wr_word & data_mask)) != (^wr_addr))
    else
      $error("test write of %h to %0d passes the check bit", $sampled(wr_word), $sampled(wr_addr));

    // the restore writes every word before the verdict, and keep needs a pass
    assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> &restored_q)
    else $error("segment done with restore words %b", $sampled(restored_q));

    assert property (@(posedge clk_i) disable iff (!rst_ni) keep |-> pass && &restored_q)
    else $error("contents kept without a pass or a complete restore");

    assert property (@(posedge clk_i) disable iff (!rst_ni) (pass || keep) |-> done)
    else $error("verdict outside the done pulse");

    assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !done)
    else $error("done longer than one cycle");

    // an abort ends the segment at once, with nothing issued and nothing reported
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        abort |-> !rd_req && !wr_req && !err_valid && !done)
    else $error("request, report or done in the cycle of an abort");

    assert property (@(posedge clk_i) disable iff (!rst_ni) abort |=> !busy)
    else $error("engine still busy after an abort");

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_store;
    assign unused_store = ^{lock, segment};
    /* verilator lint_on UNUSEDSIGNAL */

  end

endmodule

bind pcs_tte pcs_tte_checker #(
    .WrapperPort(WrapperPort),
    .AddrWidth  (AddrWidth),
    .DataWidth  (DataWidth)
) u_pcs_tte_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lock         (seg.lock),
    .busy         (state_q != StIdle),
    .segment      (segment_q),
    .copy         (state_q == StCopy),
    .copy_flag    (copy_q),
    .predict_pass (state_q == StPredict),
    .test_pass    (state_q == StTest),
    .restore_pass (state_q == StRestore),
    .pause_active (pause_active),
    .pause_end    (pause_active && op_fire),
    .pause_length (element_q[ElemPauseLsb+:PauseWidth]),
    .skip_pause   (skip_pause),
    .rd_req       (ref_port.rd_req),
    .rd_addr      (ref_port.rd_addr),
    .rd_gnt       (ref_port.rd_gnt),
    .wr_req       (ref_port.wr_req),
    .wr_addr      (ref_port.wr_addr),
    .wr_gnt       (ref_port.wr_gnt),
    .wr_word      (ref_port.wr_word),
    .rsp_valid    (ref_port.rsp_valid),
    .rsp_state    (ref_port.rsp_state),
    .buffer_write (state_q == StCopy && ref_port.rsp_valid),
    .buffer_offset(copy_offset),
    .walk_active  (walk_active),
    .element      (element_q),
    .step         (step_q),
    .op_index     (op_index_q),
    .offset       (offset_q),
    .row_bits     (3'(row_bits)),
    .word_skip    (word_skip_q),
    .op           (op_q),
    .skip         (skip_q),
    .data_mask    (data_mask),
    .abort        (WrapperPort && abort_i),
    .err_valid    (err.valid),
    .done         (done_o),
    .pass         (pass_o),
    .keep         (keep_o)
);
