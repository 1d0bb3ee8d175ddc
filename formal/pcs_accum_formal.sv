module pcs_accum_formal
  import pcs_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_done_i,
    input logic                           evt_valid_i,
    input logic       [BinIndexWidth-1:0] evt_bin_i,
    input fine_time_t                     evt_fine_i,
    input logic                           slot_start_i,
    input logic                           slot_in_slot_i,
    input logic                           slot_enable_i,
    input hist_len_e                      slot_length_i,
    input bin_map_t                       slot_bin_map_i,
    input logic                           slot_bank_valid_i,
    input bank_id_t                       slot_bank_i,
    input logic                           rd_valid_i,
    input word_t                          rd_data_i
);

  localparam int unsigned MapStages = 2;
  localparam int unsigned AcceptToRead = 1;
  localparam int unsigned ReadToWrite = 7;
  localparam int unsigned ReadToIncrement = BankReadLatency + 2;
  localparam int unsigned InputToRead = MapStages + AcceptToRead;
  localparam int unsigned InputToWrite = InputToRead + ReadToWrite;
  localparam int unsigned DrainDelay = InputToWrite + BankWriteLatency - 1;

  // slot starts of one channel are 64 cycles apart; a gap just past the drain keeps the proof
  // short and still lets a boundary fall while the previous bank drains no longer
  localparam int unsigned SlotGap = DrainDelay + 2;

  pcs_slot_if slot ();
  pcs_bank_if bank ();
  pcs_err_if err ();
  pcs_stat_if stat ();

  assign slot.in_slot = slot_in_slot_i;
  assign slot.enable = slot_enable_i;
  assign slot.length = slot_length_i;
  assign slot.bin_map = slot_bin_map_i;
  assign slot.bank_valid = slot_bank_valid_i;
  assign slot.bank = slot_bank_i;
  assign bank.rd_valid = rd_valid_i;
  assign bank.rd_data = rd_data_i;

  pcs_accum u_accum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done_i),
      .evt_valid_i (evt_valid_i),
      .evt_bin_i   (evt_bin_i),
      .evt_fine_i  (evt_fine_i),
      .slot_start_i(slot_start_i),
      .slot        (slot),
      .bank        (bank),
      .err         (err),
      .stat        (stat)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // slot boundaries at least SlotGap cycles apart
  logic [4:0] since_boundary_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_boundary_q <= '1;
    end else if (slot.boundary) begin
      since_boundary_q <= '0;
    end else if (since_boundary_q != '1) begin
      since_boundary_q <= since_boundary_q + 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && slot.boundary) begin
      assume (since_boundary_q >= 5'(SlotGap - 1));
    end
  end

  // slot of each event, by a bit that flips at every boundary, and its bank, from the input
  // stage to the acceptance; the word comes from the map stages, which their own proof covers
  logic                     epoch_q;
  logic                     in_epoch;
  logic     [MapStages-1:0] map_epoch_q;
  bank_id_t                 map_bank_q  [MapStages];

  assign in_epoch = epoch_q ^ slot.boundary;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
    end else begin
      epoch_q <= in_epoch;
    end
    map_epoch_q   <= {map_epoch_q[MapStages-2:0], in_epoch};
    map_bank_q[0] <= slot_bank_i;
    for (int unsigned index = 1; index < MapStages; index++) begin
      map_bank_q[index] <= map_bank_q[index-1];
    end
  end

  // bank, word and slot of each event as it was accepted, carried to its write
  localparam int unsigned AcceptToWrite = AcceptToRead + ReadToWrite;

  logic       [AcceptToWrite-1:0] tag_valid_q;
  bank_id_t                       tag_bank_q  [AcceptToWrite];
  bank_addr_t                     tag_word_q  [AcceptToWrite];
  logic       [AcceptToWrite-1:0] tag_epoch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[AcceptToWrite-2:0], u_accum.accept};
    end
    tag_bank_q[0]  <= map_bank_q[MapStages-1];
    tag_word_q[0]  <= u_accum.map_bin[BinIndexWidth-1:LaneWidth];
    tag_epoch_q[0] <= map_epoch_q[MapStages-1];
    for (int unsigned index = 1; index < AcceptToWrite; index++) begin
      tag_bank_q[index]  <= tag_bank_q[index-1];
      tag_word_q[index]  <= tag_word_q[index-1];
      tag_epoch_q[index] <= tag_epoch_q[index-1];
    end
  end

  // drain: one pulse DrainDelay cycles after each boundary, and no read or write of an event of
  // the ending slot in the pulse's cycle or later
  logic [DrainDelay-1:0] boundary_q;
  logic                  drained_since_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boundary_q      <= '0;
      drained_since_q <= 1'b0;
    end else begin
      boundary_q <= {boundary_q[DrainDelay-2:0], slot.boundary};
      if (slot.boundary) begin
        drained_since_q <= 1'b0;
      end else if (slot.drained) begin
        drained_since_q <= 1'b1;
      end
    end
  end

  logic read_old;
  logic write_old;

  assign read_old  = bank.rd_en && (tag_epoch_q[AcceptToRead-1] != epoch_q);
  assign write_old = bank.wr_en && (tag_epoch_q[AcceptToWrite-1] != epoch_q);

  always_comb begin
    if (rst_ni) begin
      assert (slot.drained == boundary_q[DrainDelay-1]);
      assert (!read_old || !(slot.drained || drained_since_q));
      assert (!write_old || !(slot.drained || drained_since_q));
      // invariants that make the proof inductive: the engine's drain delay line is the
      // harness's, a boundary in it is the last one, and an event of the ending slot in flight
      // entered the input stage before the last boundary
      assert (u_accum.drain_pipe == boundary_q);
      assert (!drained_since_q || since_boundary_q >= 5'(DrainDelay));
      for (int unsigned age = 0; age < DrainDelay; age++) begin
        assert (!boundary_q[age] || since_boundary_q == 5'(age));
      end
      for (int unsigned age = 0; age < AcceptToWrite; age++) begin
        assert (!(tag_valid_q[age] && tag_epoch_q[age] != epoch_q)
                || since_boundary_q < 5'(MapStages + age));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (bank.wr_en == tag_valid_q[AcceptToWrite-1]);
      assert (!bank.wr_en || bank.wr_bank == tag_bank_q[AcceptToWrite-1]);
      assert (!bank.wr_en || bank.wr_addr == tag_word_q[AcceptToWrite-1]);
      assert (bank.rd_en == tag_valid_q[AcceptToRead-1]);
      assert (!bank.rd_en || bank.rd_bank == tag_bank_q[AcceptToRead-1]);
    end
  end

  // each read against every write up to its own increment, the same cycle included
  logic       [ReadToIncrement:0] read_valid_q;
  bank_id_t                       read_bank_q    [ReadToIncrement+1];
  bank_addr_t                     read_word_q    [ReadToIncrement+1];
  logic       [ReadToIncrement:0] read_meets_q;
  logic       [ReadToIncrement:0] read_collide_q;
  logic                           forward_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[ReadToIncrement-1:0], bank.rd_en};
    end
    read_bank_q[0] <= bank.rd_bank;
    read_word_q[0] <= bank.rd_addr;
    read_meets_q[0] <= bank.wr_en && bank.wr_bank == bank.rd_bank && bank.wr_addr == bank.rd_addr;
    read_collide_q[0] <= bank.wr_en && bank.wr_bank == bank.rd_bank && bank.wr_addr == bank.rd_addr;
    for (int unsigned index = 1; index <= ReadToIncrement; index++) begin
      read_bank_q[index] <= read_bank_q[index-1];
      read_word_q[index] <= read_word_q[index-1];
      read_collide_q[index] <= read_collide_q[index-1];
      read_meets_q[index] <= read_meets_q[index-1] || (bank.wr_en &&
          bank.wr_bank == read_bank_q[index-1] && bank.wr_addr == read_word_q[index-1]);
    end
    forward_seen_q <= u_accum.inc_forward;
  end

  // the read's own write comes ReadToWrite cycles after it, so every write up to one cycle
  // before that is older and not visible to the read
  logic forward_expected;

  assign forward_expected = read_meets_q[ReadToIncrement] || (bank.wr_en &&
      bank.wr_bank == read_bank_q[ReadToIncrement] && bank.wr_addr == read_word_q[ReadToIncrement]);

  always_comb begin
    if (rst_ni) begin
      assert (!(read_valid_q[ReadToIncrement] && read_collide_q[ReadToIncrement]) || forward_seen_q);
      assert (!read_valid_q[ReadToIncrement] || forward_seen_q == forward_expected);
    end
  end

  // reachability of a collision, of forwarding from the far end of the window, and of the
  // last read and write of the ending slot just before the drain pulse
  always_comb begin
    if (rst_ni) begin
      cover (read_old && boundary_q[MapStages-1]);
      cover (write_old && boundary_q[DrainDelay-2]);
      cover (read_valid_q[ReadToIncrement] && read_collide_q[ReadToIncrement]);
      cover (read_valid_q[ReadToIncrement] && forward_expected && !read_meets_q[ReadToIncrement-1]);
    end
  end

endmodule
