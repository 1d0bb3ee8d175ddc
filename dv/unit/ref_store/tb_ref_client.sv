module tb_ref_client
  import pcs_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input int unsigned      now_i,
          pcs_ref_if.client port
);

  // a serial client starts a command only when nothing of it is in flight
  bit serial;
  // every read response is written back as a conditional write
  bit write_back;

  // commands in issue order, each presented no earlier than its start cycle
  bit cmd_write[$];
  bit cmd_cond[$];
  ref_addr_t cmd_addr[$];
  word_t cmd_word[$];
  int unsigned cmd_start[$];

  ref_addr_t granted_addr[$];
  int unsigned request_cycle;
  int unsigned longest_wait;
  int unsigned reads_granted;
  int unsigned writes_granted;

  logic rd_req_q;
  ref_addr_t rd_addr_q;
  logic wr_req_q;
  ref_addr_t wr_addr_q;
  word_t wr_word_q;
  logic wr_cond_q;

  assign port.rd_req  = rd_req_q;
  assign port.rd_addr = rd_addr_q;
  assign port.wr_req  = wr_req_q;
  assign port.wr_addr = wr_addr_q;
  assign port.wr_word = wr_word_q;
  assign port.wr_cond = wr_cond_q;

  function automatic void queue(bit write, bit cond, ref_addr_t addr, word_t word,
                                int unsigned start);
    cmd_write.push_back(write);
    cmd_cond.push_back(cond);
    cmd_addr.push_back(addr);
    cmd_word.push_back(word);
    cmd_start.push_back(start);
  endfunction

  function automatic void flush();
    cmd_write.delete();
    cmd_cond.delete();
    cmd_addr.delete();
    cmd_word.delete();
    cmd_start.delete();
  endfunction

  function automatic int unsigned pending();
    return cmd_write.size() + granted_addr.size() + 32'(rd_req_q) + 32'(wr_req_q);
  endfunction

  function automatic word_t encode(data_t data, ref_addr_t addr);
    return {pcs_secded_pkg::data_check(data) ^ pcs_secded_pkg::addr_fold(addr), data};
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_req_q  <= 1'b0;
      wr_req_q  <= 1'b0;
      rd_addr_q <= '0;
      wr_addr_q <= '0;
      wr_word_q <= '0;
      wr_cond_q <= 1'b0;
      granted_addr.delete();
    end else begin
      logic read_free;
      logic write_free;
      logic idle;

      // responses come back in grant order
      if (port.rsp_valid && granted_addr.size() > 0) begin
        ref_addr_t addr;
        addr = granted_addr.pop_front();
        if (write_back) begin
          cmd_write.push_front(1'b1);
          cmd_cond.push_front(1'b1);
          cmd_addr.push_front(addr);
          cmd_word.push_front(encode(port.rsp_data, addr));
          cmd_start.push_front(0);
        end
      end
      if (rd_req_q && port.rd_gnt) begin
        reads_granted++;
        granted_addr.push_back(rd_addr_q);
        if (now_i - request_cycle > longest_wait) begin
          longest_wait = now_i - request_cycle;
        end
      end
      if (wr_req_q && port.wr_gnt) begin
        writes_granted++;
      end

      read_free = !rd_req_q || port.rd_gnt;
      write_free = !wr_req_q || port.wr_gnt;
      idle = read_free && write_free && granted_addr.size() == 0;

      if (read_free) begin
        rd_req_q <= 1'b0;
      end
      if (write_free) begin
        wr_req_q <= 1'b0;
      end
      if (cmd_write.size() > 0 && cmd_start[0] <= now_i + 1 && (!serial || idle)) begin
        if (cmd_write[0] && write_free) begin
          wr_req_q  <= 1'b1;
          wr_addr_q <= cmd_addr[0];
          wr_word_q <= cmd_word[0];
          wr_cond_q <= cmd_cond[0];
          void'(cmd_write.pop_front());
          void'(cmd_cond.pop_front());
          void'(cmd_addr.pop_front());
          void'(cmd_word.pop_front());
          void'(cmd_start.pop_front());
        end else if (!cmd_write[0] && read_free) begin
          rd_req_q  <= 1'b1;
          rd_addr_q <= cmd_addr[0];
          request_cycle = now_i + 1;
          void'(cmd_write.pop_front());
          void'(cmd_cond.pop_front());
          void'(cmd_addr.pop_front());
          void'(cmd_word.pop_front());
          void'(cmd_start.pop_front());
        end
      end
    end
  end

endmodule
