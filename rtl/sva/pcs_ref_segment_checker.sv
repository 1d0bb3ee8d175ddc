module pcs_ref_segment_checker
  import pcs_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         lock,
    input logic  [  SegmentIdWidth-1:0] segment,
    input logic                         copy,
    input logic                         restore,
    input logic                         restore_done,
    input logic  [    SegmentWords-1:0] valid,
    input logic                         restoring,
    input logic  [  SegmentAddrWidth:0] pointer,
    input logic                         restore_gnt,
    input logic                         apb_hit,
    input logic  [SegmentAddrWidth-1:0] apb_offset,
    input word_t                        apb_word,
    input logic                         copy_hit,
    input logic  [SegmentAddrWidth-1:0] copy_offset,
    input word_t                        copy_value,
    input word_t                        restore_word
);

  word_t shadow[SegmentWords];

  // handshakes with the test engine
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock && $past(lock) |-> $stable(segment))
  else $error("segment changed while locked");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (copy || restore) |-> lock)
  else $error("copy or restore without the lock");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore |-> !restoring && pointer == '0 && valid == '1)
  else $error("restore started twice or with buffer words missing: %h", valid);

  assert property (@(posedge clk_i) disable iff (!rst_ni) restoring |-> lock)
  else $error("lock dropped during the write-back");

  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_done |-> $past(
      restore_gnt
  ) && $past(
      pointer
  ) == (SegmentAddrWidth + 1)'(SegmentWords - 1))
  else $error("write-back done before the last word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_gnt |=> pointer == $past(
      pointer
  ) + 1'b1)
  else $error("write-back out of order");

  // the write-back carries the last copy or apb value of each word
  always @(posedge clk_i) begin
    if (apb_hit) begin
      shadow[apb_offset] <= apb_word;
    end
    if (copy_hit) begin
      shadow[copy_offset] <= copy_value;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_gnt |-> restore_word == shadow[pointer[SegmentAddrWidth-1:0]])
  else $error("write-back of word %0d differs from its buffered value", pointer);

endmodule

bind pcs_ref_segment pcs_ref_segment_checker u_pcs_ref_segment_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lock        (seg.lock),
    .segment     (seg.segment),
    .copy        (seg.copy),
    .restore     (seg.restore),
    .restore_done(seg.restore_done),
    .valid       (valid_q),
    .restoring   (restoring_q),
    .pointer     (pointer_q),
    .restore_gnt (restore_gnt_i),
    .apb_hit     (apb_hit),
    .apb_offset  (apb_offset),
    .apb_word    (apb_word_i),
    .copy_hit    (copy_hit),
    .copy_offset (copy_offset),
    .copy_value  (copy_value),
    .restore_word(restore_word_o)
);
