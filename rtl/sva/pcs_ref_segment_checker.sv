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
    input logic  [    SegmentWords-1:0] write_back,
    input logic                         restoring,
    input logic  [  SegmentAddrWidth:0] pointer,
    input logic                         restore_req,
    input logic                         restore_gnt,
    input logic                         restore_step,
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

  // the registered write-back flag equals the lookup under the pointer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_req == (restoring && write_back[pointer[SegmentAddrWidth-1:0]]))
  else $error("write-back request %b against the flag under pointer %0d", restore_req, pointer);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore |-> !restoring && pointer == '0 && valid == '1)
  else $error("restore started twice or with buffer words missing: %h", valid);

  assert property (@(posedge clk_i) disable iff (!rst_ni) restoring |-> lock)
  else $error("lock dropped during the write-back");

  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_done |-> $past(
      restore_step
  ) && $past(
      pointer
  ) == (SegmentAddrWidth + 1)'(SegmentWords - 1))
  else $error("write-back done before the last word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_gnt |=> pointer == $past(
      pointer
  ) + 1'b1)
  else $error("write-back out of order");

  // only marked words are written back, and none is passed without its write
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_req |-> restoring && write_back[pointer[SegmentAddrWidth-1:0]])
  else $error("write-back of word %0d that needs none", pointer);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restoring && write_back[pointer[SegmentAddrWidth-1:0]] && !restore_gnt |=> $stable(
      pointer
  ))
  else $error("write-back passed over word %0d", $past(pointer));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_hit && !restoring |=> !lock || write_back[$past(
      apb_offset
  )])
  else $error("apb write to word %0d not marked for the write-back", $past(apb_offset));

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
    .write_back  (write_back_q),
    .restoring   (restoring_q),
    .pointer     (pointer_q),
    .restore_req (restore_req_o),
    .restore_gnt (restore_gnt_i),
    .restore_step(restore_step),
    .apb_hit     (apb_hit),
    .apb_offset  (apb_offset),
    .apb_word    (apb_word_i),
    .copy_hit    (copy_hit),
    .copy_offset (copy_offset),
    .copy_value  (copy_value),
    .restore_word(restore_word_o)
);
