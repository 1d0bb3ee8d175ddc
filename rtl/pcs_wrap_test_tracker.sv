module pcs_wrap_test_tracker
  import pcs_pkg::*;
#(
    parameter int unsigned Depth = 2 * MtbResponseLimit
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            push_i,
    input  logic                            push_descriptor_i,
    input  mtb_addr_t                       push_addr_i,
    input  logic                            pop_i,
    output logic                            empty_o,
    output logic                            full_o,
    output logic                            head_descriptor_o,
    output mtb_addr_t                       head_addr_o,
    output logic                            head_late_o,
    output logic      [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned StampWidth = $clog2(MtbResponseLimit) + 1;

  // the answer of a read on the bus in cycle t is late when it has not arrived by t+32, seen in
  // the input registers one cycle later
  localparam int unsigned LateAge = MtbResponseLimit + 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [StampWidth-1:0] stamp_t;

  typedef struct packed {
    logic      descriptor;
    mtb_addr_t addr;
    stamp_t    stamp;
  } entry_t;

  // free-running cycle count; an entry's age is the count less its stamp
  stamp_t                  now_q;
  entry_t [     Depth-1:0] entry_q;
  index_t                  head_q;
  index_t                  tail_q;
  logic   [CountWidth-1:0] count_q;
  entry_t                  head;
  stamp_t                  age;

  assign head = entry_q[head_q];
  assign age  = now_q - head.stamp;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (flush_i) begin
        head_q  <= '0;
        tail_q  <= '0;
        count_q <= '0;
      end else begin
        if (push_i) begin
          tail_q <= tail_q + 1'b1;
        end
        if (pop_i) begin
          head_q <= head_q + 1'b1;
        end
        count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
      end
    end
  end

  // entries, data only; the stamp is the cycle in which the read is on the bus
  always_ff @(posedge clk_i) begin
    if (push_i && !flush_i) begin
      entry_q[tail_q] <= '{
          descriptor: push_descriptor_i,
          addr: push_addr_i,
          stamp: now_q + 1'b1
      };
    end
  end

  assign empty_o = (count_q == '0);
  assign full_o = (count_q == CountWidth'(Depth));
  assign head_descriptor_o = head.descriptor;
  assign head_addr_o = head.addr;
  assign head_late_o = !empty_o && (age == stamp_t'(LateAge));
  assign count_o = count_q;

endmodule
