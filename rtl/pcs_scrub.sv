module pcs_scrub
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    init_done_i,
           pcs_cfg_if.engine        cfg,
           pcs_ref_if.client        ref_port,
           pcs_err_if.source        err,
    output logic             [31:0] status_o
);

  localparam int unsigned Words = RefWordsPerChannel * NumChannels;
  localparam int unsigned FixCountWidth = 16;
  localparam logic [ScrubIntervalWidth-1:0] IntervalMin = ScrubIntervalWidth'(16);

  typedef enum logic [1:0] {
    StWait,
    StRead,
    StResponse,
    StWriteBack
  } state_e;

  state_e                             state_q;
  logic      [ScrubIntervalWidth-1:0] timer_q;
  logic      [ScrubIntervalWidth-1:0] interval;
  ref_addr_t                          next_addr_q;
  ref_addr_t                          addr_q;
  word_t                              fix_word_q;
  check_t                             syndrome_q;
  logic      [     FixCountWidth-1:0] fixes_q;
  word_t                              encoded;
  logic                               timer_done;

  logic                               err_valid_q;
  ref_addr_t                          err_addr_q;
  check_t                             err_syndrome_q;

  assign interval   = (cfg.scrub_interval < IntervalMin) ? IntervalMin : cfg.scrub_interval;
  assign timer_done = (timer_q >= interval - 1'b1);

  // the incremented count is kept as a wire so that the late grant and drop only select it
  (* keep *) logic [FixCountWidth-1:0] fixes_next;

  assign fixes_next = fixes_q + 1'b1;

  pcs_secded_enc u_enc (
      .data_i  (ref_port.rsp_data),
      .addr_i  (addr_q),
      .poison_i(1'b0),
      .word_o  (encoded)
  );

  assign ref_port.rd_req  = (state_q == StRead);
  assign ref_port.rd_addr = next_addr_q;
  assign ref_port.wr_req  = (state_q == StWriteBack);
  assign ref_port.wr_addr = addr_q;
  assign ref_port.wr_word = fix_word_q;
  assign ref_port.wr_cond = 1'b1;

  // interval timer, restarted at every read request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (!cfg.scrub_enable || !init_done_i || (state_q == StWait && timer_done)) begin
      timer_q <= '0;
    end else if (!timer_done) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= StWait;
      next_addr_q <= '0;
      addr_q      <= '0;
      fix_word_q  <= '0;
      syndrome_q  <= '0;
      fixes_q     <= '0;
    end else begin
      case (state_q)
        StWait: begin
          if (cfg.scrub_enable && init_done_i && timer_done) begin
            state_q <= StRead;
          end
        end
        StRead: begin
          if (ref_port.rd_gnt) begin
            addr_q  <= next_addr_q;
            state_q <= StResponse;
            if (next_addr_q == ref_addr_t'(Words - 1)) begin
              next_addr_q <= '0;
            end else begin
              next_addr_q <= next_addr_q + 1'b1;
            end
          end
        end
        StResponse: begin
          if (ref_port.rsp_valid) begin
            fix_word_q <= encoded;
            syndrome_q <= ref_port.rsp_syndrome;
            state_q    <= (ref_port.rsp_state == WsCorrected) ? StWriteBack : StWait;
          end
        end
        StWriteBack: begin
          if (ref_port.wr_gnt) begin
            state_q <= StWait;
            if (!ref_port.wr_drop) begin
              fixes_q <= fixes_next;
            end
          end
        end
        default: state_q <= StWait;
      endcase
    end
  end

  // a write-back that was done is reported
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_addr_q <= '0;
      err_syndrome_q <= '0;
    end else begin
      err_valid_q <= (state_q == StWriteBack) && ref_port.wr_gnt && !ref_port.wr_drop;
      err_addr_q <= addr_q;
      err_syndrome_q <= syndrome_q;
    end
  end

  assign err.valid = err_valid_q;
  assign err.err_class = ErrScrubFix;
  assign err.mem = MemIdRef;
  assign err.addr = err_addr_q;
  assign err.syndrome = err_syndrome_q;

  assign status_o = {fixes_q, 2'b00, next_addr_q};

endmodule
