// one buffer of the peak detector behind a memory wrapper: random reads and writes every cycle, a
// copy of every word written, and a check of every functional read against the copy unless the
// contents-lost status or the read error flag says otherwise
module tb_wrap_user #(
    parameter  int Words     = 1024,
    parameter  int Width     = 64,
    parameter  int Number    = 0,
    localparam int AddrWidth = $clog2(Words)
) (
    input  logic                 clk,
    input  logic                 power_on_rst_n,
    output logic                 rst_n,
    output logic                 rd_en,
    output logic [AddrWidth-1:0] rd_addr,
    input  logic [    Width-1:0] rd_data,
    input  logic                 rd_error,
    output logic                 wr_en,
    output logic [AddrWidth-1:0] wr_addr,
    output logic [    Width-1:0] wr_data,
    input  logic                 test_req,
    output logic                 test_ack,
    input  logic                 owned,
    input  logic                 lost,
    output logic                 lost_clear
);
  import tb_pkg::*;

  // traffic, in percent of cycles; the wrapper tests raise it
  int read_percent = 4;
  int write_percent = 4;
  bit traffic_on = 1'b1;
  // grant behaviour
  int ack_delay_min = 2;
  int ack_delay_max = 20;
  int refuse_percent = 0;
  bit never_ack = 1'b0;
  int drop_after = 0;
  int drop_percent = 0;
  int owned_access_after = 0;
  int release_delay_max = 3;

  // directed accesses of the tests, one per cycle ahead of the random traffic
  typedef struct {
    bit write;
    int addr;
    logic [63:0] data;
  } access_t;
  access_t directed[$];
  longint directed_reads_checked;
  logic [Width-1:0] last_directed_data;
  bit last_directed_error;
  longint last_directed_cycle;
  longint last_directed_issue;
  logic [64:0] directed_results[$];

  // state of the user side
  logic [Width-1:0] copy[Words];
  bit copy_valid[Words];
  bit reset_alone;
  int reset_cycles_left;
  // reads issued at the last edge and at the one before, whose data is at the wrapper's output now
  bit read_issued;
  int read_issued_addr;
  bit read_issued_owned;
  bit read_pending;
  int read_pending_addr;
  bit read_pending_owned;
  bit read_issued_directed;
  bit read_pending_directed;
  // the copy at the time of the read, since a later write may change it before the data returns
  logic [Width-1:0] read_issued_expect;
  bit read_issued_valid;
  logic [Width-1:0] read_pending_expect;
  bit read_pending_valid;
  bit request_seen;
  bit request_refused;
  int ack_countdown;
  int release_countdown;
  int owned_cycles;
  bit access_owned_pending;
  bit drop_done;
  bit owned_access_done;

  // counts for the tests
  longint reads_checked;
  longint reads_unchecked;
  longint read_errors;
  longint writes_done;
  longint writes_early;
  longint lost_seen;
  longint grants;
  longint refusals;
  longint drops;
  longint owned_accesses;
  longint mismatches;
  longint resets;
  longint first_read_after_reset;
  longint last_reset_end;
  longint last_release;
  longint last_owned_rise;

  function automatic logic [Width-1:0] random_data();
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    return value[Width-1:0];
  endfunction

  function automatic void invalidate();
    for (int addr = 0; addr < Words; addr++) begin
      copy_valid[addr] = 1'b0;
    end
  endfunction

  // the wrapper's own reset, alone, from the next edge
  function automatic void reset_now(int cycles);
    reset_cycles_left = cycles;
    reset_alone = 1'b1;
    resets++;
  endfunction

  function automatic void write_word(int addr, logic [63:0] data);
    access_t access;
    access.write = 1'b1;
    access.addr  = addr;
    access.data  = data;
    directed.push_back(access);
  endfunction

  function automatic void read_word(int addr);
    access_t access;
    access.write = 1'b0;
    access.addr  = addr;
    access.data  = '0;
    directed.push_back(access);
  endfunction

  function automatic void fill(longint unsigned seed);
    for (int addr = 0; addr < Words; addr++) begin
      write_word(addr, {$urandom(), $urandom()});
    end
  endfunction

  // a write goes out now and is judged at the next edge, by whether the wrapper was owned in its
  // cycle
  bit write_issued;
  int write_issued_addr;
  logic [Width-1:0] write_issued_data;
  longint owned_writes;

  function automatic void issue_write(int addr, logic [Width-1:0] data);
    wr_en   <= 1'b1;
    wr_addr <= AddrWidth'(addr);
    wr_data <= data;
    write_issued = 1'b1;
    write_issued_addr = addr;
    write_issued_data = data;
  endfunction

  function automatic int valid_words();
    int count = 0;
    for (int addr = 0; addr < Words; addr++) begin
      count += copy_valid[addr];
    end
    return count;
  endfunction

  assign rst_n = power_on_rst_n && !reset_alone;

  initial begin
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    test_ack = 1'b0;
    lost_clear = 1'b0;
    last_reset_end = -1;
    first_read_after_reset = -1;
    invalidate();
  end

  always @(posedge clk) begin
    bit access_now;
    bit owned_access_now;
    bit ack_rising;
    int read_addr;

    // read data of the read issued two edges ago
    if (read_pending && read_pending_directed) begin
      last_directed_data  = rd_data;
      last_directed_error = rd_error === 1'b1;
      last_directed_cycle = cycle;
      directed_results.push_back({rd_error === 1'b1, 64'(rd_data)});
      directed_reads_checked++;
    end
    if (read_pending) begin
      if (read_pending_owned) begin
        if (rd_data !== '0 || rd_error !== 1'b0) begin
          tb_error($sformatf(
                   "wrapper %0d: read of word %0d while owned returned 0x%0x error %0b, zero expected",
                   Number,
                   read_pending_addr,
                   rd_data,
                   rd_error
                   ));
        end
      end else if ($isunknown(rd_error) || rd_error) begin
        read_errors++;
        copy_valid[read_pending_addr] = 1'b0;
      end else if (lost !== 1'b0 || !read_pending_valid || !copy_valid[read_pending_addr]) begin
        reads_unchecked++;
      end else if (rd_data !== read_pending_expect) begin
        mismatches++;
        tb_error($sformatf(
                 "wrapper %0d: word %0d reads 0x%0x, written 0x%0x, with contents-lost clear and no read error",
                 Number,
                 read_pending_addr,
                 rd_data,
                 read_pending_expect
                 ));
        copy_valid[read_pending_addr] = 1'b0;
      end else begin
        reads_checked++;
      end
    end
    // the write of the last edge took place unless the wrapper was owned or in reset in its cycle
    if (write_issued) begin
      if (owned === 1'b1 || rst_n !== 1'b1) begin
        owned_writes++;
      end else begin
        copy[write_issued_addr] = write_issued_data;
        copy_valid[write_issued_addr] = 1'b1;
        writes_done++;
        if (test_req === 1'b1) begin
          writes_early++;
        end
        pcs_wrap_user_write(Number, write_issued_addr, longint'(write_issued_data), cycle);
      end
      write_issued = 1'b0;
    end

    read_pending = read_issued;
    read_pending_addr = read_issued_addr;
    read_pending_owned = read_issued && (owned === 1'b1 || rst_n !== 1'b1);
    read_pending_directed = read_issued_directed;
    read_pending_expect = read_issued_expect;
    read_pending_valid = read_issued_valid;
    read_issued = 1'b0;
    read_issued_owned = 1'b0;
    read_issued_directed = 1'b0;
    rd_en <= 1'b0;
    wr_en <= 1'b0;
    lost_clear <= 1'b0;

    // own reset alone
    if (reset_alone) begin
      if (reset_cycles_left > 0) begin
        reset_cycles_left--;
      end
      test_ack <= 1'b0;
      request_seen  = 1'b0;
      ack_countdown = -1;
      // the reset ends at this edge: a directed access goes out in the first cycle after it
      if (reset_cycles_left == 0) begin
        reset_alone <= 1'b0;
        last_reset_end = cycle + 1;
        if (directed.size() > 0) begin
          access_t access;
          access = directed.pop_front();
          if (access.write) begin
            issue_write(access.addr, access.data[Width-1:0]);
          end else begin
            rd_en   <= 1'b1;
            rd_addr <= AddrWidth'(access.addr);
            read_issued = 1'b1;
            read_issued_addr = access.addr;
            read_issued_expect = copy[access.addr];
            read_issued_valid = copy_valid[access.addr];
            read_issued_directed = 1'b1;
          end
          first_read_after_reset = cycle + 1;
        end
      end
    end else if (power_on_rst_n) begin

      // contents lost: forget the copy and clear the status
      if (lost === 1'b1) begin
        if (!lost_clear) begin
          lost_seen++;
          invalidate();
        end
        lost_clear <= 1'b1;
      end

      // test request and acknowledge
      if (test_req === 1'b1 && !request_seen) begin
        request_seen = 1'b1;
        request_refused = never_ack || $urandom_range(99) < refuse_percent;
        drop_done = 1'b0;
        owned_access_done = 1'b0;
        owned_cycles = 0;
        if (request_refused) begin
          refusals++;
          ack_countdown = -1;
        end else begin
          ack_countdown = $urandom_range(ack_delay_max, ack_delay_min);
        end
      end
      ack_rising = 1'b0;
      if (ack_countdown == 0 && test_req === 1'b1) begin
        test_ack <= 1'b1;
        ack_rising = 1'b1;
        grants++;
        ack_countdown = -1;
      end else if (ack_countdown > 0) begin
        ack_countdown--;
      end
      if (owned === 1'b1) begin
        if (owned_cycles == 0) begin
          last_owned_rise = cycle;
        end
        owned_cycles++;
        if (drop_after > 0 && !drop_done && owned_cycles == drop_after && $urandom_range(
                99
            ) < drop_percent) begin
          test_ack <= 1'b0;
          drop_done = 1'b1;
          drops++;
        end
      end
      if (test_req !== 1'b1 && request_seen) begin
        if (release_countdown < 0) begin
          release_countdown = $urandom_range(release_delay_max);
        end
        if (release_countdown == 0) begin
          test_ack <= 1'b0;
          request_seen = 1'b0;
          release_countdown = -1;
          last_release = cycle;
        end else begin
          release_countdown--;
        end
      end

      // traffic: the buffer is used while the acknowledge is low, and once while owned if asked
      // no access in the cycle in which the acknowledge rises, which the wrapper owns
      access_now = traffic_on && !test_ack && !ack_rising;
      owned_access_now = 1'b0;
      if (owned === 1'b1 && owned_access_after > 0 && !owned_access_done &&
          owned_cycles == owned_access_after) begin
        owned_access_now  = 1'b1;
        owned_access_done = 1'b1;
        owned_accesses++;
      end
      read_addr = -1;
      if (directed.size() > 0 && !test_ack && !ack_rising) begin
        access_t access;
        access = directed.pop_front();
        if (access.write) begin
          issue_write(access.addr, access.data[Width-1:0]);
        end else begin
          rd_en   <= 1'b1;
          rd_addr <= AddrWidth'(access.addr);
          read_issued = 1'b1;
          read_issued_addr = access.addr;
          read_issued_expect = copy[access.addr];
          read_issued_valid = copy_valid[access.addr];
          read_issued_owned = owned === 1'b1;
          read_issued_directed = 1'b1;
          last_directed_issue = cycle + 1;
          if (last_reset_end >= 0 && first_read_after_reset < last_reset_end) begin
            first_read_after_reset = cycle + 1;
          end
        end
        access_now = 1'b0;
      end
      // random reads only of words written since the contents were last lost, since others may
      // hold anything and raise read errors
      if (owned_access_now) begin
        read_addr = $urandom_range(Words - 1);
      end else if (access_now && $urandom_range(99) < read_percent) begin
        read_addr = $urandom_range(Words - 1);
        if (!copy_valid[read_addr]) begin
          read_addr = -1;
        end
      end
      if (read_addr >= 0) begin
        rd_en   <= 1'b1;
        rd_addr <= AddrWidth'(read_addr);
        read_issued = 1'b1;
        read_issued_addr = read_addr;
        read_issued_expect = copy[read_addr];
        read_issued_valid = copy_valid[read_addr];
        read_issued_owned = owned === 1'b1;
        if (last_reset_end >= 0 && first_read_after_reset < last_reset_end) begin
          first_read_after_reset = cycle + 1;
        end
      end
      if (access_now && $urandom_range(99) < write_percent) begin
        int write_addr;
        logic [Width-1:0] data;
        write_addr = $urandom_range(Words - 1);
        // a read and a write of one word in one cycle return undefined data
        if (write_addr != read_addr) begin
          data = random_data();
          issue_write(write_addr, data);
        end
      end
    end
  end

  initial begin
    release_countdown = -1;
    ack_countdown = -1;
  end

endmodule
