module tb_fuse #(
    parameter int ReadWords = 68
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        req,
    input  logic [ 6:0] addr,
    output logic        ack,
    output logic [15:0] data
);
  import tb_pkg::*;

  localparam int FuseWords = 68;
  localparam int Timeout = 256;
  localparam int KindBlank = 0;
  localparam int KindUnused = 1;
  localparam int KindMap = 2;
  localparam int KindBad = 3;

  typedef struct {
    int addr;
    logic [15:0] data;
    longint requested;
    longint answered;
  } fuse_read_t;

  // programmed block and macro behaviour
  logic [15:0] records[FuseWords];
  int latency_min = 1;
  int latency_max = 4;
  bit mute;
  int silent_from = -1;
  bit all_zero;
  int stuck_bit = -1;
  bit stuck_value;
  bit stray_acks;
  longint unsigned random_state;

  // what the block asked for since the last reset
  fuse_read_t reads[$];
  int requests;
  longint first_request = -1;
  int timeouts;
  int timeout_addr = -1;
  longint timeout_cycle = -1;
  longint load_end = -1;
  int expected_addr;
  bit load_over;
  int latency_low = -1;
  int latency_high = -1;
  int strays;

  // request state
  bit pending;
  int left;
  int run;
  longint request_cycle;
  int reset_run;
  int awake;

  // a record as the specification defines it: check {^p, ~^p, p ^ a} over the payload p = {row, kind}
  function automatic logic [15:0] record(int word, int kind, int row);
    logic [6:0] payload;
    payload = {5'(row), 2'(kind)};
    return {^payload, ~(^payload), payload ^ 7'(word), payload};
  endfunction

  function automatic void reset_records();
    for (int word = 0; word < FuseWords; word++) begin
      records[word] = record(word, KindUnused, 0);
    end
  endfunction

  function automatic void set_record(int word, logic [15:0] value);
    if (word < 0 || word >= FuseWords) begin
      tb_error($sformatf("fuse word %0d outside the block of %0d", word, FuseWords));
      return;
    end
    records[word] = value;
  endfunction

  // the word the macro returns for an address, after its own faults
  function automatic logic [15:0] fetch(int word);
    int reached = word;
    if (all_zero) begin
      return '0;
    end
    if (stuck_bit >= 0) begin
      reached[stuck_bit] = stuck_value;
    end
    if (reached >= FuseWords) begin
      return '0;
    end
    return records[reached];
  endfunction

  function automatic int draw_latency();
    longint unsigned value;
    value = random_state;
    value = value ^ (value >> 12);
    value = value ^ (value << 25);
    value = value ^ (value >> 27);
    random_state = value;
    value = value * 64'h2545f4914f6cdd1d;
    if (latency_max <= latency_min) begin
      return latency_min;
    end
    return latency_min + int'(value % longint'(latency_max - latency_min + 1));
  endfunction

  function automatic void clear_log();
    reads.delete();
    requests = 0;
    first_request = -1;
    timeouts = 0;
    timeout_addr = -1;
    timeout_cycle = -1;
    load_end = -1;
    expected_addr = 0;
    load_over = 1'b0;
    latency_low = -1;
    latency_high = -1;
    strays = 0;
  endfunction

  initial begin
    longint unsigned seed;
    ack  = 1'b0;
    data = '0;
    reset_records();
    if ($value$plusargs("fuse_latency_max=%d", latency_max)) begin
      if (latency_max < 1) begin
        tb_error($sformatf("+fuse_latency_max=%0d, at least 1 expected", latency_max));
        latency_max = 1;
      end
    end
    void'($value$plusargs("fuse_latency_min=%d", latency_min));
    if (!$value$plusargs("fuse_seed=%d", seed)) begin
      seed = {$urandom(), $urandom()};
    end
    random_state = seed ^ 64'h9e3779b97f4a7c15;
    if (random_state == 0) begin
      random_state = 1;
    end

    // the encoder of the package agrees with the specification
    for (int word = 0; word < 128; word++) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int row = 0; row < 32; row += 7) begin
          if (pcs_pkg::fuse_record(7'(word), pcs_pkg::fuse_kind_e'(kind), 5'(row)) !==
              record(word, kind, row)) begin
            tb_error($sformatf("pcs_pkg::fuse_record disagrees at word %0d kind %0d row %0d", word,
                               kind, row));
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_run++;
      if (reset_run > 1 && req !== 1'b0) begin
        tb_error("fuse_req_o high in reset");
      end
      pending = 1'b0;
      run = 0;
      awake = 0;
      clear_log();
      ack  <= 1'b0;
      data <= 16'($urandom());
    end else begin
      reset_run = 0;
      awake++;
      if ($isunknown(req) || (req && $isunknown(addr))) begin
        tb_error($sformatf("fuse port unknown: req %b addr %b", req, addr));
      end

      // a request ends with the acknowledge or with the block's timeout
      if (req === 1'b1) begin
        run++;
      end else if (run > 0) begin
        load_end = cycle;
        if (!reads.size() || reads[$].answered != cycle - 1) begin
          timeouts++;
          timeout_addr = int'(addr);
          timeout_cycle = cycle;
          load_over = 1'b1;
          if (run != Timeout) begin
            tb_error($sformatf("fuse_req_o dropped unanswered after %0d cycles, expected %0d", run,
                               Timeout));
          end
        end
        run = 0;
      end

      if (ack === 1'b1 && req === 1'b1) begin
        fuse_read_t entry;
        entry.addr = int'(addr);
        entry.data = data;
        entry.requested = request_cycle;
        entry.answered = cycle;
        reads.push_back(entry);
      end else if (req === 1'b1 && !pending) begin
        // a new word: in order, none after the last word or after a timeout
        requests++;
        request_cycle = cycle;
        if (first_request < 0) begin
          first_request = cycle;
        end
        if (load_over) begin
          tb_error($sformatf("fuse word %0d requested after the load ended", addr));
        end else if (int'(addr) != expected_addr) begin
          tb_error($sformatf("fuse word %0d requested, expected word %0d", addr, expected_addr));
        end
        expected_addr = int'(addr) + 1;
        load_over = expected_addr >= ReadWords;
        pending = 1'b1;
        left = draw_latency();
        if (latency_low < 0 || left < latency_low) begin
          latency_low = left;
        end
        if (left > latency_high) begin
          latency_high = left;
        end
      end
      if (req !== 1'b1) begin
        pending = 1'b0;
      end

      // the macro answers after its latency, never while the request is low
      ack  <= 1'b0;
      data <= 16'($urandom());
      if (pending && !mute && (silent_from < 0 || int'(addr) < silent_from)) begin
        left--;
        if (left == 0) begin
          ack <= 1'b1;
          data <= fetch(int'(addr));
          pending = 1'b0;
        end
      end

      // acknowledges while the request is low, which the block must ignore: in the cycle after
      // every answer, with a good record of the next word, and now and then before and after the
      // load
      if (stray_acks && !pending) begin
        if (ack === 1'b1 && req === 1'b1) begin
          ack <= 1'b1;
          data <= record(int'(addr) + 1, KindMap, 31 - int'(addr) % 32);
          strays++;
        end else if (req !== 1'b1 && ((requests == 0 && awake < 1000) || load_over) &&
                     $urandom_range(7) == 0) begin
          ack <= 1'b1;
          data <= record(expected_addr, KindMap, 1);
          strays++;
        end
      end
    end
  end

  // handshake of the fuse port
  property request_holds;
    @(posedge clk) disable iff (rst_n !== 1'b1) req && !ack && run + 1 < Timeout |=> req;
  endproperty
  property address_stable;
    @(posedge clk) disable iff (rst_n !== 1'b1) req && !ack |=> !req || $stable(addr);
  endproperty
  property request_drops;
    @(posedge clk) disable iff (rst_n !== 1'b1) req && ack |=> !req;
  endproperty

  request_holds_a :
  assert property (request_holds)
  else tb_error($sformatf("fuse_req_o fell before the acknowledge at word %0d", addr));
  address_stable_a :
  assert property (address_stable)
  else tb_error("fuse_addr_o changed while fuse_req_o was high");
  request_drops_a :
  assert property (request_drops)
  else tb_error("fuse_req_o still high in the cycle after the acknowledge");

endmodule
