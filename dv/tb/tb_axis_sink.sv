module tb_axis_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         tvalid,
    output logic         tready,
    input  logic [127:0] tdata,
    input  logic         tlast,
    input  logic [  3:0] tid,
    input  logic [ 16:0] tuser
);
  import tb_pkg::*;

  // ready pattern: percent of random cycles high, plus forced windows and long random stalls
  int ready_percent = 100;
  longint low_until;
  longint high_until;
  int stall_per_mille;
  int stall_max = 2000;
  longint stall_until;

  longint beats;
  longint packets;
  longint last_beat_cycle;
  longint last_packet_cycle;
  longint stall_cycles;
  longint gap;
  longint max_gap;
  // cycles in a row inside a packet with tready high and no beat
  longint ready_run;
  longint max_ready_run;
  longint beat_errors;
  longint packet_start_cycle;
  int packet_start_tid;
  longint packet_starts;
  bit in_packet;
  bit hold;
  logic [127:0] held_data;
  logic held_last;
  logic [3:0] held_id;
  logic [16:0] held_user;
  int reset_run;

  initial begin
    tready = 1'b0;
  end

  always @(negedge clk) begin
    if (cycle < low_until) begin
      tready = 1'b0;
    end else if (cycle < high_until) begin
      tready = 1'b1;
    end else if (cycle < stall_until) begin
      tready = 1'b0;
    end else if (stall_per_mille > 0 && $urandom_range(999) < stall_per_mille) begin
      stall_until = cycle + $urandom_range(stall_max, 1);
      tready = 1'b0;
    end else begin
      tready = $urandom_range(99) < ready_percent;
    end
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_run++;
      if (reset_run > 1 && tvalid !== 1'b0) begin
        tb_error("m_axis_tvalid high in reset");
      end
      hold = 1'b0;
      in_packet = 1'b0;
      gap = 0;
      ready_run = 0;
    end else begin
      reset_run = 0;
      if ($isunknown(tvalid)) begin
        tb_error("m_axis_tvalid unknown");
      end
      if (hold) begin
        if (tvalid !== 1'b1) begin
          tb_error("m_axis_tvalid dropped before the handshake");
        end else if (tdata !== held_data || tlast !== held_last || tid !== held_id ||
                     tuser !== held_user) begin
          tb_error("AXI4-Stream payload changed while tvalid waited for tready");
        end
      end
      if (tvalid === 1'b1 && $isunknown({tdata, tlast, tid, tuser})) begin
        tb_error("AXI4-Stream payload has unknown bits while tvalid is high");
      end
      if (tvalid === 1'b1 && tready) begin
        beats++;
        if (pcs_model_beat(
                int'(tid),
                int'(tuser),
                int'(tlast),
                int'(tdata[31:0]),
                int'(tdata[63:32]),
                int'(tdata[95:64]),
                int'(tdata[127:96]),
                cycle
            ) != 0) begin
          beat_errors++;
        end
        last_beat_cycle = cycle;
        if (!in_packet) begin
          packet_start_cycle = cycle;
          packet_start_tid   = int'(tid);
          packet_starts++;
        end
        if (in_packet && gap > max_gap) begin
          max_gap = gap;
        end
        gap = 0;
        in_packet = !tlast;
        if (tlast) begin
          packets++;
          last_packet_cycle = cycle;
        end
      end else if (in_packet && tready && tvalid !== 1'b1) begin
        gap++;
      end
      if (tvalid === 1'b1 && !tready) begin
        stall_cycles++;
      end
      if (in_packet && tready && tvalid !== 1'b1) begin
        ready_run++;
        if (ready_run > max_ready_run) begin
          max_ready_run = ready_run;
        end
      end else begin
        ready_run = 0;
      end
      hold = tvalid === 1'b1 && !tready;
      held_data = tdata;
      held_last = tlast;
      held_id = tid;
      held_user = tuser;
    end
  end

  function automatic void always_ready();
    ready_percent = 100;
    stall_per_mille = 0;
    low_until = 0;
    high_until = 0;
    stall_until = 0;
  endfunction

  function automatic void hold_low(longint cycles);
    low_until = cycle + cycles;
  endfunction

endmodule
