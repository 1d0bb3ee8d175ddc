module pcs_ref_segment
  import pcs_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
          pcs_seg_if.store seg,

    // apb write at its grant
    input  logic      apb_gnt_i,
    input  ref_addr_t apb_addr_i,
    input  word_t     apb_word_i,
    output logic      apb_buffer_only_o,

    // test engine read responses
    input logic        copy_valid_i,
    input ref_addr_t   copy_addr_i,
    input word_t       copy_word_i,
    input data_t       copy_data_i,
    input word_state_e copy_state_i,

    // reads of other clients at the memory access stage
    input  logic      access_valid_i,
    input  logic      access_other_i,
    input  ref_addr_t access_addr_i,
    output logic      from_buffer_o,
    output word_t     buffer_word_o,

    // scrub write-back at its grant
    input  logic [SegmentIdWidth-1:0] scrub_segment_i,
    output logic                      scrub_locked_o,

    // write-back requests on the test engine write slot
    output logic      restore_req_o,
    output ref_addr_t restore_addr_o,
    output word_t     restore_word_o,
    input  logic      restore_gnt_i
);

  typedef logic [SegmentAddrWidth-1:0] offset_t;
  typedef logic [SegmentAddrWidth:0] pointer_t;

  word_t                       buffer_q             [SegmentWords];
  logic     [SegmentWords-1:0] valid_q;
  logic     [SegmentWords-1:0] write_back_q;
  pointer_t                    pointer_q;
  logic                        restoring_q;
  logic                        done_q;

  logic                        apb_hit;
  offset_t                     apb_offset;
  logic                        copy_hit;
  offset_t                     copy_offset;
  word_t                       copy_encoded;
  word_t                       copy_value;
  offset_t                     access_offset;
  offset_t                     restore_offset;
  logic                        copy_correctable;
  logic                        restore_pass;
  logic                        restore_step;
  offset_t                     next_offset;
  logic                        write_back_here;
  logic                        write_back_next;
  logic                        write_back_first;
  logic                        write_back_pointer_q;

  function automatic logic in_segment(logic [SegmentIdWidth-1:0] addr_segment, logic lock,
                                      logic [SegmentIdWidth-1:0] segment);
    return lock && (addr_segment == segment);
  endfunction

  // apb writes: buffer always, memory only once the word was written back
  assign apb_offset = apb_addr_i[SegmentAddrWidth-1:0];
  assign apb_hit = apb_gnt_i && in_segment(
      apb_addr_i[RefAddrWidth-1:SegmentAddrWidth], seg.lock, seg.segment
  );
  assign apb_buffer_only_o = apb_hit && (pointer_t'(apb_offset) >= pointer_q);

  // copy of the corrected word, an uncorrectable word as read
  pcs_secded_enc u_copy_enc (
      .data_i  (copy_data_i),
      .addr_i  (copy_addr_i),
      .poison_i(1'b0),
      .word_o  (copy_encoded)
  );

  assign copy_value = (copy_state_i == WsClean || copy_state_i == WsCorrected) ?
      copy_encoded : copy_word_i;
  assign copy_offset = copy_addr_i[SegmentAddrWidth-1:0];
  assign copy_hit = copy_valid_i && seg.copy && in_segment(
      copy_addr_i[RefAddrWidth-1:SegmentAddrWidth], seg.lock, seg.segment
  ) && !valid_q[copy_offset] && !(apb_hit && apb_offset == copy_offset);

  // clean words are tested and corrected ones repaired, an uncorrectable word stays as it is
  assign copy_correctable = copy_valid_i && seg.copy && in_segment(
      copy_addr_i[RefAddrWidth-1:SegmentAddrWidth], seg.lock, seg.segment
  ) && (copy_state_i == WsClean || copy_state_i == WsCorrected);

  // other readers take a valid buffer word
  assign access_offset = access_addr_i[SegmentAddrWidth-1:0];
  assign from_buffer_o = access_valid_i && access_other_i && in_segment(
      access_addr_i[RefAddrWidth-1:SegmentAddrWidth], seg.lock, seg.segment
  ) && valid_q[access_offset];
  assign buffer_word_o = buffer_q[access_offset];

  assign scrub_locked_o = in_segment(scrub_segment_i, seg.lock, seg.segment);

  // write-back in word order, except of uncorrectable words that apb left alone: through a
  // decoder fault such a word can be the cell of a live word in another segment
  assign restore_offset = pointer_q[SegmentAddrWidth-1:0];
  assign restore_req_o = restoring_q && write_back_pointer_q;
  assign restore_pass = restoring_q && !write_back_pointer_q &&
      !(apb_hit && apb_offset == restore_offset);

  // the write-back flag of the word under the pointer is kept in a register of its own, loaded with
  // the flag of the word the pointer shows next, so the request to the arbiter does not wait on the
  // 64-way lookup
  assign next_offset = restore_offset + 1'b1;
  assign write_back_here = write_back_q[restore_offset] || (apb_hit && apb_offset == restore_offset)
      || (copy_correctable && copy_offset == restore_offset);
  assign write_back_next = write_back_q[next_offset] || (apb_hit && apb_offset == next_offset)
      || (copy_correctable && copy_offset == next_offset);
  assign write_back_first = write_back_q[0] || (apb_hit && apb_offset == '0)
      || (copy_correctable && copy_offset == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !seg.lock) begin
      write_back_pointer_q <= 1'b0;
    end else if (seg.restore && !restoring_q) begin
      write_back_pointer_q <= write_back_first;
    end else if (restore_step) begin
      write_back_pointer_q <= write_back_next;
    end else begin
      write_back_pointer_q <= write_back_here;
    end
  end
  assign restore_step   = restore_gnt_i || restore_pass;
  assign restore_addr_o = {seg.segment, restore_offset};
  assign restore_word_o = buffer_q[restore_offset];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !seg.lock) begin
      valid_q      <= '0;
      write_back_q <= '0;
      pointer_q    <= '0;
      restoring_q  <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (apb_hit) begin
        valid_q[apb_offset] <= 1'b1;
        write_back_q[apb_offset] <= 1'b1;
      end
      if (copy_hit) begin
        valid_q[copy_offset] <= 1'b1;
      end
      if (copy_correctable) begin
        write_back_q[copy_offset] <= 1'b1;
      end
      if (seg.restore && !restoring_q) begin
        restoring_q <= 1'b1;
        pointer_q   <= '0;
      end else if (restore_step) begin
        pointer_q <= pointer_q + 1'b1;
        if (restore_offset == offset_t'(SegmentWords - 1)) begin
          restoring_q <= 1'b0;
          done_q      <= 1'b1;
        end
      end
    end
  end

  // buffer words, no reset: a word is used only while its valid bit is set
  always_ff @(posedge clk_i) begin
    if (apb_hit) begin
      buffer_q[apb_offset] <= apb_word_i;
    end
    if (copy_hit) begin
      buffer_q[copy_offset] <= copy_value;
    end
  end

  assign seg.restore_done = done_q;

endmodule
