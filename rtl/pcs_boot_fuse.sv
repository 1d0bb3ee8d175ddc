module pcs_boot_fuse
  import pcs_pkg::*;
#(
    parameter int unsigned NumBanks = 34
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    output logic                            done_o,
    output logic                            fuse_req_o,
    output fuse_addr_t                      fuse_addr_o,
    input  logic                            fuse_ack_i,
    input  fuse_word_t                      fuse_data_i,
    output logic                            wr_en_o,
    output bank_id_t                        wr_bank_o,
    output logic                            wr_spare_o,
    output row_entry_t                      wr_entry_o,
    output logic                            err_valid_o,
    output mem_id_t                         err_mem_o,
    output ref_addr_t                       err_addr_o,
    output check_t                          err_reason_o,
    output logic       [BootCountWidth-1:0] loaded_o,
    output logic       [BootCountWidth-1:0] refused_o
);

  localparam fuse_addr_t LastWord = fuse_addr_t'(2 * NumBanks - 1);
  localparam int unsigned TimerWidth = $clog2(FuseTimeout);
  localparam logic [TimerWidth-1:0] TimerLast = TimerWidth'(FuseTimeout - 1);

  typedef enum logic [1:0] {
    FuseIdle,
    FuseRequest,
    FuseCheck,
    FuseDone
  } fuse_state_e;

  fuse_state_e state_q;
  fuse_addr_t word_q;
  logic req_q;
  logic [TimerWidth-1:0] timer_q;
  fuse_word_t data_q;

  // entry 0 of the bank in hand, for the duplicate check of its spare 1 record
  logic first_valid_q;
  row_t first_row_q;

  logic wr_en_q;
  bank_id_t wr_bank_q;
  logic wr_spare_q;
  row_entry_t wr_entry_q;
  logic err_valid_q;
  fuse_addr_t err_word_q;
  check_t err_reason_q;
  logic [BootCountWidth-1:0] loaded_q;
  logic [BootCountWidth-1:0] refused_q;

  // record fields
  fuse_kind_e kind;
  row_t row;
  logic spare;
  logic good;
  logic duplicate;
  logic timeout;

  assign kind = fuse_kind_e'(data_q[1:0]);
  assign row = data_q[RowWidth+1:2];
  assign spare = word_q[0];
  assign good = (data_q[FuseDataWidth-1:FusePayloadWidth] == fuse_check(
      word_q, kind, row
  )) && (kind != FuseKindBlank);
  assign duplicate = spare && first_valid_q && (first_row_q == row);
  assign timeout = (state_q == FuseRequest) && !fuse_ack_i && (timer_q == TimerLast);

  // word sequence and request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= FuseIdle;
      word_q  <= '0;
      req_q   <= 1'b0;
      timer_q <= '0;
      data_q  <= '0;
    end else begin
      case (state_q)
        FuseIdle: begin
          if (start_i) begin
            state_q <= FuseRequest;
            req_q   <= 1'b1;
            timer_q <= '0;
          end
        end
        FuseRequest: begin
          if (fuse_ack_i) begin
            state_q <= FuseCheck;
            req_q   <= 1'b0;
            data_q  <= fuse_data_i;
          end else if (timeout) begin
            state_q <= FuseDone;
            req_q   <= 1'b0;
          end else begin
            timer_q <= timer_q + 1'b1;
          end
        end
        FuseCheck: begin
          if (word_q == LastWord) begin
            state_q <= FuseDone;
          end else begin
            state_q <= FuseRequest;
            word_q  <= word_q + 1'b1;
            req_q   <= 1'b1;
            timer_q <= '0;
          end
        end
        default: begin
          state_q <= FuseDone;
        end
      endcase
    end
  end

  // record outcome: table write, fuse error and counts
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      first_row_q <= '0;
      wr_en_q <= 1'b0;
      wr_bank_q <= '0;
      wr_spare_q <= 1'b0;
      wr_entry_q <= '0;
      err_valid_q <= 1'b0;
      err_word_q <= '0;
      err_reason_q <= '0;
      loaded_q <= '0;
      refused_q <= '0;
    end else begin
      wr_en_q <= 1'b0;
      err_valid_q <= 1'b0;

      if (timeout) begin
        err_valid_q  <= 1'b1;
        err_word_q   <= word_q;
        err_reason_q <= FuseErrTimeout;
      end

      if (state_q == FuseCheck) begin
        wr_bank_q  <= bank_id_t'(word_q >> 1);
        wr_spare_q <= spare;
        err_word_q <= word_q;
        if (!spare) begin
          first_valid_q <= good && (kind == FuseKindMap);
          first_row_q   <= row;
        end

        if (!good) begin
          err_valid_q  <= 1'b1;
          err_reason_q <= FuseErrCheck;
          refused_q    <= refused_q + 1'b1;
        end else if (kind == FuseKindBad) begin
          wr_en_q    <= 1'b1;
          wr_entry_q <= '{bad: 1'b1, valid: 1'b0, source: RowSourceFuse, row: '0};
          loaded_q   <= loaded_q + 1'b1;
        end else if (kind == FuseKindMap && duplicate) begin
          err_valid_q  <= 1'b1;
          err_reason_q <= FuseErrDuplicate;
          refused_q    <= refused_q + 1'b1;
        end else if (kind == FuseKindMap) begin
          wr_en_q    <= 1'b1;
          wr_entry_q <= '{bad: 1'b0, valid: 1'b1, source: RowSourceFuse, row: row};
          loaded_q   <= loaded_q + 1'b1;
        end
      end
    end
  end

  assign done_o = (state_q == FuseDone);
  assign fuse_req_o = req_q;
  assign fuse_addr_o = word_q;
  assign wr_en_o = wr_en_q;
  assign wr_bank_o = wr_bank_q;
  assign wr_spare_o = wr_spare_q;
  assign wr_entry_o = wr_entry_q;
  assign err_valid_o = err_valid_q;
  assign err_mem_o = mem_id_t'(err_word_q >> 1);
  assign err_addr_o = ref_addr_t'(err_word_q);
  assign err_reason_o = err_reason_q;
  assign loaded_o = loaded_q;
  assign refused_o = refused_q;

endmodule
