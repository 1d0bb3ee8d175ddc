// the peak detector's four buffers in memory wrappers, the integrator's stages between them and the
// block, faults on the bus for the protocol tests, and the bus judge of the model at the block's pins
module tb_wrap_bus #(
    parameter int NumWrappers = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         mtb_valid,
    input  logic [            2:0]       mtb_id,
    input  logic [            1:0]       mtb_op,
    input  logic [           11:0]       mtb_addr,
    input  logic [           64:0]       mtb_wdata,
    input  logic                         mtb_keep,
    input  logic [NumWrappers-1:0]       mtb_own,
    output logic [NumWrappers-1:0]       mtb_ack,
    output logic [NumWrappers-1:0]       mtb_rvalid,
    output logic [NumWrappers-1:0][64:0] mtb_rdata,
    output logic [NumWrappers-1:0][ 1:0] mtb_err
);
  import tb_pkg::*;

  localparam int RequestWidth = 1 + 3 + 2 + 12 + 65 + 1;
  localparam int ResponseWidth = NumWrappers * 66;

  // stages per signal group, from the plusargs
  int request_stages;
  int own_stages;
  int ack_stages;
  int rdata_stages;
  int err_stages;

  // faults on the bus, at the block's side, for the protocol tests
  logic [NumWrappers-1:0] ack_hold;
  logic [NumWrappers-1:0] inject_rvalid;
  bit drop_response[NumWrappers];
  bit corrupt_descriptor[NumWrappers];
  int dropped_responses;
  int corrupted_descriptors;

  // descriptors of the four buffers, as the plan's format gives them
  function automatic logic [64:0] descriptor(int index);
    int words_log2[4] = '{10, 8, 12, 6};
    int width[4] = '{64, 32, 16, 48};
    int row_log2[4] = '{5, 4, 6, 3};
    if (index > 3) begin
      return '0;
    end
    return 65'(words_log2[index] | (width[index] << 4) | (row_log2[index] << 11) | (index << 15) | (1 << 18));
  endfunction

  // the power-on reset of the wrappers is the block's first reset; later block resets leave them
  bit powered;
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      powered <= 1'b1;
    end
  end

  // request stream and ownership to the wrappers
  logic [RequestWidth-1:0] request_block;
  logic [RequestWidth-1:0] request_wrapper;
  logic w_valid;
  logic [2:0] w_id;
  logic [1:0] w_op;
  logic [11:0] w_addr;
  logic [64:0] w_wdata;
  logic w_keep;
  logic [NumWrappers-1:0] w_own;

  assign request_block = {mtb_valid, mtb_id, mtb_op, mtb_addr, mtb_wdata, mtb_keep};
  assign {w_valid, w_id, w_op, w_addr, w_wdata, w_keep} = request_wrapper;

  tb_wrap_stage #(
      .Width(RequestWidth)
  ) request_stage (
      .clk  (clk),
      .depth(request_stages),
      .in   (request_block),
      .out  (request_wrapper)
  );

  tb_wrap_stage #(
      .Width(NumWrappers)
  ) own_stage (
      .clk  (clk),
      .depth(own_stages),
      .in   (mtb_own),
      .out  (w_own)
  );

  // responses from the wrappers
  logic [NumWrappers-1:0] w_ack;
  logic [NumWrappers-1:0] w_rvalid;
  logic [NumWrappers-1:0][64:0] w_rdata;
  logic [NumWrappers-1:0][1:0] w_err;
  logic [NumWrappers-1:0] s_ack;
  logic [NumWrappers-1:0] s_rvalid;
  logic [NumWrappers-1:0][64:0] s_rdata;
  logic [NumWrappers-1:0][1:0] s_err;

  tb_wrap_stage #(
      .Width(NumWrappers)
  ) ack_stage (
      .clk  (clk),
      .depth(ack_stages),
      .in   (w_ack),
      .out  (s_ack)
  );

  tb_wrap_stage #(
      .Width(ResponseWidth)
  ) rdata_stage (
      .clk  (clk),
      .depth(rdata_stages),
      .in   ({w_rvalid, w_rdata}),
      .out  ({s_rvalid, s_rdata})
  );

  tb_wrap_stage #(
      .Width(2 * NumWrappers)
  ) err_stage (
      .clk  (clk),
      .depth(err_stages),
      .in   (w_err),
      .out  (s_err)
  );

  // bus faults: a held acknowledge, a response that never arrives, a corrupted descriptor, and
  // read data that nobody asked for
  bit drop_now[NumWrappers];
  always_comb begin
    mtb_ack   = s_ack | ack_hold;
    mtb_err   = s_err;
    mtb_rdata = s_rdata;
    for (int index = 0; index < NumWrappers; index++) begin
      mtb_rvalid[index] = (s_rvalid[index] && !drop_now[index]) || inject_rvalid[index];
      if (s_rvalid[index] && corrupt_descriptor[index] && s_rdata[index] == descriptor(index)) begin
        mtb_rdata[index][4] = !s_rdata[index][4];
      end
      if (inject_rvalid[index] && !s_rvalid[index]) begin
        mtb_rdata[index] = '0;
      end
    end
  end

  always @(posedge clk) begin
    for (int index = 0; index < NumWrappers; index++) begin
      if (s_rvalid[index] && corrupt_descriptor[index] && s_rdata[index] == descriptor(index)) begin
        corrupt_descriptor[index] = 1'b0;
        corrupted_descriptors++;
      end
      if (s_rvalid[index] && drop_response[index]) begin
        drop_response[index] = 1'b0;
        dropped_responses++;
      end
    end
  end

  // a dropped response is taken off the valid of the cycle in which it arrives
  always_comb begin
    for (int index = 0; index < NumWrappers; index++) begin
      drop_now[index] = drop_response[index] && s_rvalid[index];
    end
  end

  // the four buffers
  localparam int Words0 = 1024;
  localparam int Width0 = 64;
  localparam int Words1 = 256;
  localparam int Width1 = 32;
  localparam int Words2 = 4096;
  localparam int Width2 = 16;
  localparam int Words3 = 64;
  localparam int Width3 = 48;

  `define TB_WRAP_BUFFER(N, WORDS, WIDTH, ROW)                                                 \
    logic rst_n``N;                                                                         \
    logic rd_en``N;                                                                         \
    logic [$clog2(WORDS)-1:0] rd_addr``N;                                                   \
    logic [WIDTH-1:0] rd_data``N;                                                           \
    logic rd_error``N;                                                                      \
    logic wr_en``N;                                                                         \
    logic [$clog2(WORDS)-1:0] wr_addr``N;                                                   \
    logic [WIDTH-1:0] wr_data``N;                                                           \
    logic test_req``N;                                                                      \
    logic test_ack``N;                                                                      \
    logic owned``N;                                                                         \
    logic lost``N;                                                                          \
    logic lost_clear``N;                                                                    \
    tb_wrap_user #(                                                                          \
        .Words (WORDS),                                                                      \
        .Width (WIDTH),                                                                      \
        .Number(N)                                                                           \
    ) user``N (                                                                              \
        .clk           (clk),                                                                \
        .power_on_rst_n(powered),                                                            \
        .rst_n         (rst_n``N),                                                           \
        .rd_en         (rd_en``N),                                                           \
        .rd_addr       (rd_addr``N),                                                         \
        .rd_data       (rd_data``N),                                                         \
        .rd_error      (rd_error``N),                                                        \
        .wr_en         (wr_en``N),                                                           \
        .wr_addr       (wr_addr``N),                                                         \
        .wr_data       (wr_data``N),                                                         \
        .test_req      (test_req``N),                                                        \
        .test_ack      (test_ack``N),                                                        \
        .owned         (owned``N),                                                           \
        .lost          (lost``N),                                                            \
        .lost_clear    (lost_clear``N)                                                       \
    );                                                                                       \
    pcs_mem_wrapper #(                                                                       \
        .Words   (WORDS),                                                                    \
        .Width   (WIDTH),                                                                    \
        .RowWords(ROW),                                                                      \
        .Number  (N)                                                                         \
    ) wrapper``N (                                                                           \
        .clk_i       (clk),                                                                  \
        .rst_ni      (rst_n``N),                                                             \
        .rd_en_i     (rd_en``N),                                                             \
        .rd_addr_i   (rd_addr``N),                                                           \
        .rd_data_o   (rd_data``N),                                                           \
        .rd_error_o  (rd_error``N),                                                          \
        .wr_en_i     (wr_en``N),                                                             \
        .wr_addr_i   (wr_addr``N),                                                           \
        .wr_data_i   (wr_data``N),                                                           \
        .test_req_o  (test_req``N),                                                          \
        .test_ack_i  (test_ack``N),                                                          \
        .owned_o     (owned``N),                                                             \
        .lost_o      (lost``N),                                                              \
        .lost_clear_i(lost_clear``N),                                                        \
        .mtb_valid_i (w_valid),                                                              \
        .mtb_id_i    (pcs_pkg::mtb_id_t'(w_id)),                                             \
        .mtb_op_i    (pcs_pkg::mtb_op_e'(w_op)),                                             \
        .mtb_addr_i  (w_addr),                                                               \
        .mtb_wdata_i (w_wdata),                                                              \
        .mtb_keep_i  (w_keep),                                                               \
        .mtb_own_i   (w_own[N]),                                                             \
        .mtb_ack_o   (w_ack[N]),                                                             \
        .mtb_rvalid_o(w_rvalid[N]),                                                          \
        .mtb_rdata_o (w_rdata[N]),                                                           \
        .mtb_err_o   (w_err[N])                                                              \
    );

  `TB_WRAP_BUFFER(0, Words0, Width0, 32)
  `TB_WRAP_BUFFER(1, Words1, Width1, 16)
  `TB_WRAP_BUFFER(2, Words2, Width2, 64)
  `TB_WRAP_BUFFER(3, Words3, Width3, 8)
  `undef TB_WRAP_BUFFER

  bit tracking;
  logic [NumWrappers-1:0] last_own;
  logic [NumWrappers-1:0] last_ack;

  // compares seen on the bus: an answer that differs from the last test write of its word in the
  // grant (a failing march compare), a copy read that fails its check bit, and the last answer
  int widths[4] = '{64, 32, 16, 48};
  int read_queue[NumWrappers][$];
  // the word as last written when the read was issued, so that a write to the same word behind the
  // read does not change what its answer is judged against; unknown when not written in the grant
  logic [64:0] read_expect[NumWrappers][$];
  bit read_known[NumWrappers][$];
  logic [64:0] written[NumWrappers][int];
  longint first_mismatch[NumWrappers];
  longint first_check_fail[NumWrappers];
  longint last_answer[NumWrappers];
  longint own_rises[NumWrappers];
  longint own_falls[NumWrappers];
  longint last_own_rise[NumWrappers];
  longint last_own_fall[NumWrappers];
  longint longest_grant[NumWrappers];
  longint answers[NumWrappers];
  longint last_err[NumWrappers];
  longint last_owned_err[NumWrappers];
  longint grant_last_answer[NumWrappers][$];
  bit release_keep[NumWrappers][$];

  function automatic void arm_compare(int index);
    first_mismatch[index]   = -1;
    first_check_fail[index] = -1;
  endfunction

  function automatic bit check_bit_fails(int index, int addr, logic [64:0] data);
    logic [64:0] mask;
    mask = (65'd1 << widths[index]) - 1;
    return data[widths[index]] != ((^(data & mask)) ^ (^addr));
  endfunction

  always @(posedge clk) begin
    for (int index = 0; index < NumWrappers; index++) begin
      last_own[index] <= mtb_own[index] === 1'b1;
      last_ack[index] <= mtb_ack[index] === 1'b1;
    end
    if (rst_n !== 1'b1) begin
      for (int index = 0; index < NumWrappers; index++) begin
        read_queue[index].delete();
        read_expect[index].delete();
        read_known[index].delete();
      end
    end else begin
      for (int index = 0; index < NumWrappers; index++) begin
        if (mtb_own[index] === 1'b1 && last_own[index] !== 1'b1) begin
          written[index].delete();
          own_rises[index]++;
          last_own_rise[index] = cycle;
        end
        if (mtb_own[index] !== 1'b1 && last_own[index] === 1'b1) begin
          own_falls[index]++;
          last_own_fall[index] = cycle;
          grant_last_answer[index].push_back(last_answer[index]);
          if (cycle - last_own_rise[index] > longest_grant[index]) begin
            longest_grant[index] = cycle - last_own_rise[index];
          end
        end
        if (mtb_err[index][1] === 1'b1) begin
          last_err[index] = cycle;
        end
        if (mtb_err[index][0] === 1'b1) begin
          last_owned_err[index] = cycle;
        end
        if (mtb_rvalid[index] === 1'b1) begin
          answers[index]++;
          last_answer[index] = cycle;
          if (read_queue[index].size() > 0) begin
            int addr;
            logic [64:0] expect_word;
            bit known;
            addr = read_queue[index].pop_front();
            expect_word = read_expect[index].pop_front();
            known = read_known[index].pop_front();
            if (addr >= 0 && index < 4) begin
              if (known) begin
                if (mtb_rdata[index] !== expect_word && first_mismatch[index] < 0) begin
                  first_mismatch[index] = cycle;
                end
              end else if (check_bit_fails(
                      index, addr, mtb_rdata[index]
                  ) && first_check_fail[index] < 0) begin
                first_check_fail[index] = cycle;
              end
            end
          end
        end
      end
      if (mtb_valid === 1'b1 && int'(mtb_id) < NumWrappers && int'(mtb_id) < 4) begin
        int index;
        index = int'(mtb_id);
        case (mtb_op)
          2'd0: begin
            bit known;
            known = written[index].exists(int'(mtb_addr));
            read_queue[index].push_back(int'(mtb_addr));
            read_known[index].push_back(known);
            read_expect[index].push_back(known ? written[index][int'(mtb_addr)] : '0);
          end
          2'd1: written[index][int'(mtb_addr)] = mtb_wdata & ((65'd1 << (widths[index] + 1)) - 1);
          2'd2: begin
            read_queue[index].push_back(-1);
            read_known[index].push_back(1'b0);
            read_expect[index].push_back('0);
          end
          default: release_keep[index].push_back(mtb_keep === 1'b1);
        endcase
      end
    end
  end

  // bus judge: pins, operations and read data as the block sees them
  always @(posedge clk) begin
    if (tracking && rst_n === 1'b1) begin
      int own_bits;
      int ack_bits;
      int rvalid_bits;
      int err_bits;
      own_bits = 0;
      ack_bits = 0;
      rvalid_bits = 0;
      err_bits = 0;
      for (int index = 0; index < NumWrappers; index++) begin
        own_bits[index] = mtb_own[index] === 1'b1;
        ack_bits[index] = mtb_ack[index] === 1'b1;
        rvalid_bits[index] = mtb_rvalid[index] === 1'b1;
        err_bits[2*index+:2] = mtb_err[index];
        if ($isunknown(
                mtb_own[index]
            ) || $isunknown(
                mtb_ack[index]
            ) || $isunknown(
                mtb_rvalid[index]
            ) || $isunknown(
                mtb_err[index]
            )) begin
          tb_error($sformatf("memory test bus of wrapper %0d unknown", index));
        end
      end
      if (own_bits != 0 || ack_bits != 0 || rvalid_bits != 0 || err_bits != 0 ||
          NumWrappers'(own_bits) != last_own || NumWrappers'(ack_bits) != last_ack || mtb_valid === 1'b1) begin
        pcs_wrap_pins(own_bits, ack_bits, rvalid_bits, err_bits, cycle);
      end
      if (mtb_valid === 1'b1) begin
        pcs_wrap_op(int'(mtb_id), int'(mtb_op), int'(mtb_addr), longint'(mtb_wdata[63:0]),
                    longint'(mtb_wdata[64]), int'(mtb_keep), cycle);
      end else if ($isunknown(mtb_valid)) begin
        tb_error("mtb_valid_o unknown");
      end
      for (int index = 0; index < NumWrappers; index++) begin
        if (rvalid_bits[index]) begin
          pcs_wrap_rdata(index, longint'(mtb_rdata[index][63:0]), longint'(mtb_rdata[index][64]),
                         cycle);
        end
      end
    end
  end

  // the arrays of more than 4,096 bits sit in memory cells, folded in rows like the wrappers
  initial begin
    int row_words[4];
    row_words = '{32, 16, 64, 8};
    @(posedge clk);
    for (int index = 0; index < NumWrappers; index++) begin
      if (pcs_sram_fault_pkg::sram_exists(
              pcs_pkg::MemIdWrapperBase + pcs_pkg::mem_id_t'(index)
          )) begin
        pcs_sram_fault_pkg::sram_set_fold(pcs_pkg::MemIdWrapperBase + pcs_pkg::mem_id_t'(index),
                                          row_words[index]);
        // the model starts from the power-up contents of the array
        for (
            int addr = 0;
            addr < pcs_sram_fault_pkg::sram_words(
                pcs_pkg::MemIdWrapperBase + pcs_pkg::mem_id_t'(index)
            );
            addr++
        ) begin
          pcs_sram_fault_pkg::sram_word_t word;
          word = pcs_sram_fault_pkg::sram_peek(
              pcs_pkg::MemIdWrapperBase + pcs_pkg::mem_id_t'(index), addr);
          pcs_wrap_poke(index, addr, longint'(word[63:0]), longint'(word[127:64]), cycle);
        end
      end
    end
  end

  initial begin
    int stages;
    for (int index = 0; index < NumWrappers; index++) begin
      first_mismatch[index] = -1;
      first_check_fail[index] = -1;
      last_answer[index] = -1;
      last_own_rise[index] = -1;
      last_own_fall[index] = -1;
      last_err[index] = -1;
      last_owned_err[index] = -1;
    end
    ack_hold = '0;
    inject_rvalid = '0;
    stages = 0;
    void'($value$plusargs("mtb_stages=%d", stages));
    request_stages = stages;
    own_stages = stages;
    ack_stages = stages;
    rdata_stages = stages;
    err_stages = stages;
    void'($value$plusargs("mtb_request_stages=%d", request_stages));
    void'($value$plusargs("mtb_own_stages=%d", own_stages));
    void'($value$plusargs("mtb_ack_stages=%d", ack_stages));
    void'($value$plusargs("mtb_rdata_stages=%d", rdata_stages));
    void'($value$plusargs("mtb_err_stages=%d", err_stages));
    $display(
        "memory test bus stages: request %0d, ownership %0d, acknowledge %0d, read data %0d, error %0d",
        request_stages, own_stages, ack_stages, rdata_stages, err_stages);
  end

endmodule
