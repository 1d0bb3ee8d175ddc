module pcs_ref_store
  import pcs_pkg::*;
#(
    parameter int unsigned NumChannels = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
           pcs_ref_if.arbiter      readout_port,
           pcs_ref_if.arbiter      apb_port,
           pcs_ref_if.arbiter      scrub_port,
           pcs_ref_if.arbiter      tte_port,
           pcs_inject_if.ref_store inject,
           pcs_err_if.source       err,
           pcs_seg_if.store        seg,
    output logic                   init_done_o
);

  localparam int unsigned NumClients = 4;
  localparam int unsigned ClientWidth = $clog2(NumClients);
  localparam int unsigned ClientReadout = 0;
  localparam int unsigned ClientApb = 1;
  localparam int unsigned ClientScrub = 2;
  localparam int unsigned ClientTte = 3;
  localparam int unsigned Words = RefWordsPerChannel * NumChannels;
  localparam int unsigned MemAddrWidth = $clog2(Words);
  localparam logic [MemAddrWidth:0] InitCount = (MemAddrWidth + 1)'(Words);

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [MemAddrWidth-1:0] mem_addr_t;

  // flattened client ports
  logic        [NumClients-1:0] rd_req;
  ref_addr_t   [NumClients-1:0] rd_addr;
  logic        [NumClients-1:0] rd_gnt;
  logic        [NumClients-1:0] wr_req;
  ref_addr_t   [NumClients-1:0] wr_addr;
  word_t       [NumClients-1:0] wr_word;
  logic        [NumClients-1:0] wr_cond;
  logic        [NumClients-1:0] wr_gnt;
  logic                         arbiter_drop;
  logic                         wr_drop;

  // segment buffer of the transparent test
  logic                         apb_buffer_only;
  logic                         from_buffer;
  word_t                        buffer_word;
  logic                         scrub_locked;
  logic                         restore_req;
  ref_addr_t                    restore_addr;
  word_t                        restore_word;
  logic                         data_from_buffer_q;
  word_t                        data_buffer_word_q;
  ref_addr_t                    rsp_addr_q;

  // initialization clear
  logic        [MemAddrWidth:0] init_count_q;
  logic                         init_done_q;
  logic                         init_req;
  logic                         init_gnt;
  ref_addr_t                    init_addr;
  word_t                        init_word;

  // read pipeline
  logic                         read_grant;
  client_t                      read_client;
  ref_addr_t                    read_addr;
  logic                         access_valid_q;
  client_t                      access_client_q;
  ref_addr_t                    access_addr_q;
  logic                         read_inject;
  logic                         read_hold_q;
  logic                         read_fired_q;
  logic                         data_valid_q;
  client_t                      data_client_q;
  ref_addr_t                    data_addr_q;
  word_t                        data_mask_q;
  word_t                        memory_word;
  word_t                        raw_word;
  check_t                       raw_syndrome;
  logic                         check_valid_q;
  client_t                      check_client_q;
  ref_addr_t                    check_addr_q;
  word_t                        check_word_q;
  check_t                       check_syndrome_q;
  data_t                        corrected_data;
  word_state_e                  corrected_state;
  logic        [NumClients-1:0] rsp_valid_q;
  word_t                        rsp_word_q;
  data_t                        rsp_data_q;
  word_state_e                  rsp_state_q;
  check_t                       rsp_syndrome_q;

  // write pipeline
  logic                         write_grant;
  mem_addr_t                    write_addr;
  word_t                        write_word;
  logic                         store_valid_q;
  mem_addr_t                    store_addr_q;
  word_t                        store_word_q;
  logic                         write_inject;
  logic                         write_hold_q;
  logic                         write_fired_q;
  word_t                        store_data;

  // error report
  logic                         err_valid_q;
  err_class_e                   err_class_q;
  ref_addr_t                    err_addr_q;
  check_t                       err_syndrome_q;

  assign rd_req = {tte_port.rd_req, scrub_port.rd_req, apb_port.rd_req, readout_port.rd_req};
  assign rd_addr = {tte_port.rd_addr, scrub_port.rd_addr, apb_port.rd_addr, readout_port.rd_addr};

  // readout is a read-only client
  // the buffer write-back takes the test engine's write slot
  assign wr_req = {tte_port.wr_req || restore_req, scrub_port.wr_req, apb_port.wr_req, 1'b0};
  assign wr_addr = {
    restore_req ? restore_addr : tte_port.wr_addr,
    scrub_port.wr_addr,
    apb_port.wr_addr,
    ref_addr_t'(0)
  };
  assign wr_word = {
    restore_req ? restore_word : tte_port.wr_word, scrub_port.wr_word, apb_port.wr_word, word_t'(0)
  };
  assign wr_cond = {tte_port.wr_cond, scrub_port.wr_cond, apb_port.wr_cond, 1'b0};

  pcs_ref_arbiter u_arbiter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .open_i    (init_done_q),
      .rd_req_i  (rd_req),
      .rd_addr_i (rd_addr),
      .rd_gnt_o  (rd_gnt),
      .wr_req_i  (wr_req),
      .wr_addr_i (wr_addr),
      .wr_cond_i (wr_cond),
      .wr_gnt_o  (wr_gnt),
      .wr_drop_o (arbiter_drop),
      .init_req_i(init_req),
      .init_gnt_o(init_gnt)
  );

  assign readout_port.rd_gnt = rd_gnt[ClientReadout];
  assign apb_port.rd_gnt = rd_gnt[ClientApb];
  assign scrub_port.rd_gnt = rd_gnt[ClientScrub];
  assign tte_port.rd_gnt = rd_gnt[ClientTte];

  assign readout_port.wr_gnt = 1'b0;
  assign apb_port.wr_gnt = wr_gnt[ClientApb];
  assign scrub_port.wr_gnt = wr_gnt[ClientScrub];
  assign tte_port.wr_gnt = wr_gnt[ClientTte] && !restore_req;

  assign readout_port.wr_drop = 1'b0;
  assign apb_port.wr_drop = 1'b0;
  assign scrub_port.wr_drop = wr_drop;
  assign tte_port.wr_drop = 1'b0;

  // segment lock, buffer and write-back
  pcs_ref_segment u_segment (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seg              (seg),
      .apb_gnt_i        (wr_gnt[ClientApb]),
      .apb_addr_i       (wr_addr[ClientApb]),
      .apb_word_i       (wr_word[ClientApb]),
      .apb_buffer_only_o(apb_buffer_only),
      .copy_valid_i     (rsp_valid_q[ClientTte]),
      .copy_addr_i      (rsp_addr_q),
      .copy_word_i      (rsp_word_q),
      .copy_data_i      (rsp_data_q),
      .copy_state_i     (rsp_state_q),
      .access_valid_i   (access_valid_q),
      .access_other_i   (access_client_q != client_t'(ClientTte)),
      .access_addr_i    (access_addr_q),
      .from_buffer_o    (from_buffer),
      .buffer_word_o    (buffer_word),
      .scrub_segment_i  (wr_addr[ClientScrub][RefAddrWidth-1:SegmentAddrWidth]),
      .scrub_locked_o   (scrub_locked),
      .restore_req_o    (restore_req),
      .restore_addr_o   (restore_addr),
      .restore_word_o   (restore_word),
      .restore_gnt_i    (wr_gnt[ClientTte] && restore_req)
  );

  // a scrub write-back into a locked segment is dropped
  assign wr_drop   = arbiter_drop || (wr_gnt[ClientScrub] && wr_cond[ClientScrub] && scrub_locked);

  // initialization clear, one word per cycle
  assign init_req  = !init_done_q;
  assign init_addr = ref_addr_t'(init_count_q[MemAddrWidth-1:0]);

  pcs_secded_enc u_init_enc (
      .data_i  ('0),
      .addr_i  (init_addr),
      .poison_i(1'b0),
      .word_o  (init_word)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_count_q <= '0;
      init_done_q  <= 1'b0;
    end else if (init_gnt) begin
      init_count_q <= init_count_q + 1'b1;
      init_done_q  <= (init_count_q + 1'b1 == InitCount);
    end
  end

  assign init_done_o = init_done_q;

  // read grant
  assign read_grant  = (rd_gnt != '0);

  always_comb begin
    read_client = '0;
    read_addr   = '0;
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (rd_gnt[client]) begin
        read_client = client_t'(client);
        read_addr   = rd_addr[client];
      end
    end
  end

  // memory access stage with read injection
  assign read_inject = access_valid_q && inject.ref_rd_arm && !read_hold_q &&
      (access_addr_q == inject.ref_addr);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      access_valid_q <= 1'b0;
      access_client_q <= '0;
      access_addr_q <= '0;
      data_valid_q <= 1'b0;
      data_client_q <= '0;
      data_addr_q <= '0;
      data_mask_q <= '0;
      data_from_buffer_q <= 1'b0;
      read_hold_q <= 1'b0;
      read_fired_q <= 1'b0;
    end else begin
      access_valid_q <= read_grant;
      if (read_grant) begin
        access_client_q <= read_client;
        access_addr_q   <= read_addr;
      end
      data_valid_q <= access_valid_q;
      data_client_q <= access_client_q;
      data_addr_q <= access_addr_q;
      data_mask_q <= read_inject ? inject.ref_mask : '0;
      data_from_buffer_q <= from_buffer;
      read_hold_q <= inject.ref_rd_arm && (read_hold_q || read_inject);
      read_fired_q <= read_inject;
    end
  end

  assign inject.ref_rd_fired = read_fired_q;

  // the macros get their own copy of the read address, so its fan-out to every macro's pins
  // stays off the segment select and the injection compare; kept, or synthesis joins the two
  (* keep *) mem_addr_t macro_rd_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      macro_rd_addr_q <= '0;
    end else if (read_grant) begin
      macro_rd_addr_q <= read_addr[MemAddrWidth-1:0];
    end
  end

  pcs_ram_1r1w #(
      .Words(Words),
      .Width(WordWidth),
      .MemId(MemIdRef)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (access_valid_q),
      .rd_addr_i(macro_rd_addr_q),
      .rd_data_o(memory_word),
      .wr_en_i  (store_valid_q),
      .wr_addr_i(store_addr_q),
      .wr_data_i(store_data)
  );

  // the macro output and row select leave no room for the syndrome, so the word is registered first
  logic    raw_valid_q;
  client_t raw_client_q;
  ref_addr_t raw_addr_q;
  word_t   raw_word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      raw_valid_q  <= 1'b0;
      raw_client_q <= '0;
      raw_addr_q   <= '0;
    end else begin
      raw_valid_q  <= data_valid_q;
      raw_client_q <= data_client_q;
      raw_addr_q   <= data_addr_q;
    end
  end

  // the buffer word is sampled with the memory access, so it obeys the same write order
  always_ff @(posedge clk_i) begin
    if (from_buffer) begin
      data_buffer_word_q <= buffer_word;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      raw_word_q <= (data_from_buffer_q ? data_buffer_word_q : memory_word) ^ data_mask_q;
    end
  end

  // syndrome stage, address folded in
  assign raw_word = raw_word_q;

  pcs_secded_syndrome u_syndrome (
      .word_i    (raw_word),
      .addr_i    (raw_addr_q),
      .syndrome_o(raw_syndrome)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_valid_q  <= 1'b0;
      check_client_q <= '0;
      check_addr_q   <= '0;
    end else begin
      check_valid_q  <= raw_valid_q;
      check_client_q <= raw_client_q;
      check_addr_q   <= raw_addr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raw_valid_q) begin
      check_word_q <= raw_word;
      check_syndrome_q <= raw_syndrome;
    end
  end

  // correction stage and responses
  pcs_secded_correct u_correct (
      .word_i    (check_word_q),
      .syndrome_i(check_syndrome_q),
      .data_o    (corrected_data),
      .state_o   (corrected_state)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_word_q <= '0;
      rsp_data_q <= '0;
      rsp_state_q <= WsClean;
      rsp_syndrome_q <= '0;
      rsp_addr_q <= '0;
    end else begin
      for (int unsigned client = 0; client < NumClients; client++) begin
        rsp_valid_q[client] <= check_valid_q && (check_client_q == client_t'(client));
      end
      if (check_valid_q) begin
        rsp_word_q <= check_word_q;
        rsp_data_q <= corrected_data;
        rsp_state_q <= corrected_state;
        rsp_syndrome_q <= check_syndrome_q;
        rsp_addr_q <= check_addr_q;
      end
    end
  end

  assign readout_port.rsp_valid = rsp_valid_q[ClientReadout];
  assign apb_port.rsp_valid = rsp_valid_q[ClientApb];
  assign scrub_port.rsp_valid = rsp_valid_q[ClientScrub];
  assign tte_port.rsp_valid = rsp_valid_q[ClientTte];

  assign readout_port.rsp_word = rsp_word_q;
  assign apb_port.rsp_word = rsp_word_q;
  assign scrub_port.rsp_word = rsp_word_q;
  assign tte_port.rsp_word = rsp_word_q;

  assign readout_port.rsp_data = rsp_data_q;
  assign apb_port.rsp_data = rsp_data_q;
  assign scrub_port.rsp_data = rsp_data_q;
  assign tte_port.rsp_data = rsp_data_q;

  assign readout_port.rsp_state = rsp_state_q;
  assign apb_port.rsp_state = rsp_state_q;
  assign scrub_port.rsp_state = rsp_state_q;
  assign tte_port.rsp_state = rsp_state_q;

  assign readout_port.rsp_syndrome = rsp_syndrome_q;
  assign apb_port.rsp_syndrome = rsp_syndrome_q;
  assign scrub_port.rsp_syndrome = rsp_syndrome_q;
  assign tte_port.rsp_syndrome = rsp_syndrome_q;

  // error reports, the transparent test logs its own reads
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_class_q <= ErrRefCe;
      err_addr_q <= '0;
      err_syndrome_q <= '0;
    end else begin
      err_valid_q <= check_valid_q && (check_client_q != client_t'(ClientTte)) &&
          (corrected_state != WsClean);
      if (check_valid_q) begin
        err_class_q <= (corrected_state == WsCorrected) ? ErrRefCe : ErrRefUe;
        err_addr_q <= check_addr_q;
        err_syndrome_q <= check_syndrome_q;
      end
    end
  end

  assign err.valid = err_valid_q;
  assign err.err_class = err_class_q;
  assign err.mem = MemIdRef;
  assign err.addr = err_addr_q;
  assign err.syndrome = err_syndrome_q;

  // write grant, a dropped write-back or a buffered apb write never reaches the memory
  assign write_grant = ((wr_gnt != '0) && !wr_drop && !apb_buffer_only) || init_gnt;

  // the injection address is compared with every writer beside the arbitration, so the grant
  // only selects the result
  logic [NumClients-1:0] wr_inject_hit;
  logic                  write_inject_hit;
  logic                  write_inject_data;

  always_comb begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      wr_inject_hit[client] = (wr_addr[client] == inject.ref_addr);
    end
  end

  always_comb begin
    write_addr = init_addr[MemAddrWidth-1:0];
    write_word = init_word;
    write_inject_hit = (init_addr == inject.ref_addr);
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (wr_gnt[client]) begin
        write_addr = wr_addr[client][MemAddrWidth-1:0];
        write_word = wr_word[client];
        write_inject_hit = wr_inject_hit[client];
      end
    end
  end

  // write injection at the grant, so the stored word goes from its register straight to every
  // macro's data pins; the flip itself leaves the grant out, as the grant enables the register
  assign write_inject = write_grant && write_inject_data;
  assign write_inject_data = inject.ref_wr_arm && !write_hold_q && write_inject_hit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      store_valid_q <= 1'b0;
      store_addr_q  <= '0;
      store_word_q  <= '0;
      write_hold_q  <= 1'b0;
      write_fired_q <= 1'b0;
    end else begin
      store_valid_q <= write_grant;
      if (write_grant) begin
        store_addr_q <= write_addr;
        store_word_q <= write_inject_data ? (write_word ^ inject.ref_mask) : write_word;
      end
      write_hold_q  <= inject.ref_wr_arm && (write_hold_q || write_inject);
      write_fired_q <= write_inject;
    end
  end

  assign store_data = store_word_q;

  assign inject.ref_wr_fired = write_fired_q;

endmodule
