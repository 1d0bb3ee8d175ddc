// behavioural wrapper: its user, its array with the check bit and its test port, with knobs for
// the protocol faults of the unit tests; it registers its bus inputs and outputs, and answers a
// read sampled at its inputs in cycle t in cycle t+3
module tb_wrap_model
  import pcs_pkg::*;
#(
    parameter int Number    = 0,
    parameter int WordsLog2 = 6,
    parameter int Width     = 8,
    parameter int RowLog2   = 3
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      valid_i,
    input  mtb_id_t   id_i,
    input  mtb_op_e   op_i,
    input  mtb_addr_t addr_i,
    input  mtb_data_t wdata_i,
    input  logic      keep_i,
    input  logic      own_i,
    output logic      ack_o,
    output logic      rvalid_o,
    output mtb_data_t rdata_o,
    output mtb_err_t  err_o,

    // knobs
    input int       user_delay,        // cycles from the request to the user's acknowledge
    input bit       user_never,        // the user never acknowledges
    input bit       bad_descriptor,    // answer a wrong descriptor
    input bit       drop_reads,        // answer no test read
    input int       descriptor_delay,  // cycles added to the answer of a descriptor read
    input int       ack_early_after,   // drop the acknowledge after this many operations, 0 never
    input int       ack_late_hold,     // hold the acknowledge this many cycles after a release
    input bit       stray,             // one answer with nothing outstanding
    input mtb_err_t err_pulse,         // error report
    input int       stuck_word,        // a word whose stuck bit reads as one, -1 for none
    input int       stuck_bit,
    input int       other_stuck_word,  // a second such word, -1 for none
    input int       other_stuck_bit,

    // what the wrapper saw
    output int grants,
    output int descriptors,
    output int reads,
    output int writes,
    output int releases,
    output int releases_kept
);
  localparam int Words = 1 << WordsLog2;

  mtb_data_t mem [Words];
  mtb_data_t copy[Words];

  function automatic mtb_data_t stored_mask();
    return ~({MtbDataWidth{1'b1}} << (Width + 1));
  endfunction

  function automatic logic check_bit(mtb_data_t data, int addr);
    return (^(data & ~({MtbDataWidth{1'b1}} << Width))) ^ (^addr[MtbAddrWidth-1:0]);
  endfunction

  // user writes: random data with a right check bit, and a copy to compare with
  function automatic void fill_random();
    for (int word = 0; word < Words; word++) begin
      mtb_data_t data;
      data = {$urandom(), $urandom(), $urandom()};
      data = data & ~({MtbDataWidth{1'b1}} << Width);
      data[Width] = check_bit(data, word);
      mem[word] = data;
      copy[word] = data;
    end
  endfunction

  // words that differ from the user's copy
  function automatic int changed_words();
    int count = 0;
    for (int word = 0; word < Words; word++) begin
      if (mem[word] !== copy[word]) count++;
    end
    return count;
  endfunction

  // words that are not cleared: zero data with the check bit of the address
  function automatic int uncleared_words();
    int count = 0;
    for (int word = 0; word < Words; word++) begin
      mtb_data_t cleared;
      cleared = '0;
      cleared[Width] = ^word[MtbAddrWidth-1:0];
      if (mem[word] !== cleared) count++;
    end
    return count;
  endfunction

  // registered bus inputs
  logic      valid_q;
  mtb_id_t   id_q;
  mtb_op_e   op_q;
  mtb_addr_t addr_q;
  mtb_data_t wdata_q;
  logic      keep_q;
  logic      own_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      own_q   <= 1'b0;
    end else begin
      valid_q <= valid_i;
      own_q   <= own_i;
    end
    id_q <= id_i;
    op_q <= op_i;
    addr_q <= addr_i;
    wdata_q <= wdata_i;
    keep_q <= keep_i;
  end

  // handshake: the user acknowledges a request after its delay; owned while both are high
  int   wait_count;
  bit   user_ack;
  bit   released;
  bit   early_dropped;
  int   grant_ops;
  int   hold_count;
  logic owned;
  logic take;

  assign owned = own_q && user_ack && !released && !early_dropped;
  assign take  = owned && valid_q && id_q == mtb_id_t'(Number);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= 0;
      user_ack <= 1'b0;
      released <= 1'b0;
      early_dropped <= 1'b0;
      grant_ops <= 0;
      hold_count <= 0;
      ack_o <= 1'b0;
      grants <= 0;
    end else begin
      if (!own_q) begin
        wait_count <= 0;
        user_ack <= 1'b0;
        released <= 1'b0;
        early_dropped <= 1'b0;
        grant_ops <= 0;
      end else if (!user_ack && !released) begin
        if (!user_never) begin
          if (wait_count >= user_delay) begin
            user_ack <= 1'b1;
            grants   <= grants + 1;
          end
          wait_count <= wait_count + 1;
        end
      end
      if (take) begin
        grant_ops <= grant_ops + 1;
        if (ack_early_after != 0 && grant_ops + 1 >= ack_early_after) begin
          early_dropped <= 1'b1;
        end
        if (op_q == MtbRelease) begin
          released   <= 1'b1;
          hold_count <= ack_late_hold;
        end
      end
      if (hold_count != 0) begin
        hold_count <= hold_count - 1;
      end
      ack_o <= owned || (hold_count != 0 && own_q);
    end
  end

  // test operations, performed only while owned; answers go through one more register; the
  // array is also written by the testbench's fill, so this is no always_ff
  logic      answer_valid;
  mtb_data_t answer_data;
  int        descriptor_wait;
  mtb_data_t descriptor_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
      answer_data <= '0;
      descriptor_wait <= 0;
      descriptor_data <= '0;
      rvalid_o <= 1'b0;
      rdata_o <= '0;
      err_o <= '0;
      descriptors <= 0;
      reads <= 0;
      writes <= 0;
      releases <= 0;
      releases_kept <= 0;
    end else begin
      answer_valid <= 1'b0;
      answer_data  <= '0;
      if (take) begin
        case (op_q)
          MtbDescriptor: begin
            mtb_data_t descriptor;
            descriptor = wrap_descriptor(
              WrapLog2Width'(WordsLog2),
              WrapWidthWidth'(bad_descriptor ? Width + 1 : Width),
              WrapLog2Width'(RowLog2),
              mtb_id_t'(Number)
            );
            descriptors <= descriptors + 1;
            if (descriptor_delay == 0) begin
              answer_valid <= 1'b1;
              answer_data  <= descriptor;
            end else begin
              descriptor_wait <= descriptor_delay;
              descriptor_data <= descriptor;
            end
          end
          MtbRead: begin
            reads <= reads + 1;
            if (!drop_reads) begin
              answer_valid <= 1'b1;
              answer_data  <= mem[addr_q[WordsLog2-1:0]] & stored_mask();
              if (int'(addr_q) == stuck_word) begin
                answer_data[stuck_bit] <= 1'b1;
              end
              if (int'(addr_q) == other_stuck_word) begin
                answer_data[other_stuck_bit] <= 1'b1;
              end
            end
          end
          MtbWrite: begin
            writes <= writes + 1;
            mem[addr_q[WordsLog2-1:0]] <= wdata_q & stored_mask();
          end
          default: begin
            releases <= releases + 1;
            if (keep_q) releases_kept <= releases_kept + 1;
          end
        endcase
      end
      // a delayed descriptor answer; the block issues nothing else while it waits for it
      if (descriptor_wait != 0) begin
        descriptor_wait <= descriptor_wait - 1;
        if (descriptor_wait == 1) begin
          answer_valid <= 1'b1;
          answer_data  <= descriptor_data;
        end
      end
      rvalid_o <= answer_valid || stray;
      rdata_o  <= answer_valid ? answer_data : '0;
      err_o    <= err_pulse;
    end
  end
endmodule
