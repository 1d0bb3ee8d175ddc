module pcs_bank_router_port
  import pcs_pkg::*;
#(
    parameter int unsigned NumSources = 18,
    parameter int unsigned BankIndex  = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic       [NumSources-1:0] rd_source_i,
    input  phys_addr_t                  rd_addr_i,
    input  logic                        wr_en_i,
    input  logic                        wr_engine_i,
    input  logic                        wr_clear_i,
    input  phys_addr_t                  wr_addr_i,
    input  word_t                       wr_data_i,
    input  row_entry_t [ SpareRows-1:0] rows_i,
    input  logic                        wr_inject_arm_i,
    input  logic                        rd_inject_arm_i,
    input  logic                        power_ok_i,
    input  logic                        wr_inject_hit_i,
    input  logic                        rd_inject_hit_i,
    input  word_t                       wr_inject_mask_i,
    input  word_t                       rd_inject_mask_i,
    input  logic       [CamEntries-1:0] cam_match_i,
    input  bank_addr_t [CamEntries-1:0] cam_word_i,
    input  word_t      [CamEntries-1:0] cam_data_i,
    output logic       [CamEntries-1:0] cam_wr_hit_o,
    output word_t                       cam_wr_data_o,
    output logic                        wr_inject_o,
    output logic                        rd_inject_o,
    output logic                        rd_taken_o,
    output logic                        wr_taken_o,
    output logic       [NumSources-1:0] rd_source_o,
    output word_t                       rd_data_o
);

  // physical row of an engine address: a logical row held by a spare in use moves to that
  // spare row, and test row 32+s of a spare in use reaches the row it replaced, so that a test
  // of rows 0..33 meets every physical row once; the clear takes its address as it is
  function automatic phys_addr_t physical(phys_addr_t addr, logic direct,
                                          row_entry_t [SpareRows-1:0] rows);
    phys_addr_t result;
    logic in_use;
    result = addr;
    for (int spare = SpareRows - 1; spare >= 0; spare--) begin
      in_use = rows[spare].valid && !rows[spare].bad;
      if (!direct && in_use) begin
        if (!addr[PhysAddrWidth-1] && (rows[spare].row == addr[ColumnWidth+:RowWidth])) begin
          result = {phys_row_t'(LogicalRows + spare), addr[ColumnWidth-1:0]};
        end
        if (addr[PhysAddrWidth-1] && (addr[ColumnWidth+:RowWidth] == row_t'(spare))) begin
          result = {phys_row_t'(rows[spare].row), addr[ColumnWidth-1:0]};
        end
      end
    end
    return result;
  endfunction

  // request stage next to the bank, with the engine address for the compares
  logic [NumSources-1:0] rd_source_q;
  phys_addr_t rd_addr_q;
  logic wr_en_q;
  logic wr_engine_q;
  phys_addr_t wr_addr_q;
  word_t wr_data_q;

  // requests taken by the bank: a request whose bank lost its power since the select is dropped
  // here, so that neither the memory nor a repair entry sees it and no read data returns
  logic rd_taken;
  logic wr_taken;
  logic wr_engine_taken;

  // memory stage
  logic [NumSources-1:0] rd_source_mem_q;
  logic rd_inject_q;

  // injection: the word compare is registered with the request, and the repair entry takes
  // the write data through a decision and a flip of its own, so the wide net to the memory
  // pins carries no other load; kept, so that synthesis never merges the two copies
  logic rd_inject_hit_q;
  (* keep *) logic wr_inject_hit_q;
  (* keep *) logic cam_inject_hit_q;
  logic cam_inject;

  // repair lookup
  logic [CamEntries-1:0] cam_rd_hit;
  word_t cam_rd_data;
  logic cam_rd_hit_q;
  word_t cam_rd_data_q;

  logic store_rd_en;
  phys_addr_t store_rd_addr;
  word_t store_rd_data;
  logic store_wr_en;
  phys_addr_t store_wr_addr;
  word_t store_wr_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_source_q <= '0;
      wr_en_q <= 1'b0;
      wr_engine_q <= 1'b0;
      rd_source_mem_q <= '0;
      rd_inject_q <= 1'b0;
      cam_rd_hit_q <= 1'b0;
      rd_inject_hit_q <= 1'b0;
      wr_inject_hit_q <= 1'b0;
      cam_inject_hit_q <= 1'b0;
    end else begin
      rd_source_q <= rd_source_i;
      wr_en_q <= wr_en_i;
      wr_engine_q <= wr_engine_i;
      rd_source_mem_q <= rd_taken ? rd_source_q : '0;
      rd_inject_q <= rd_inject_o;
      cam_rd_hit_q <= |cam_rd_hit;
      rd_inject_hit_q <= rd_inject_hit_i;
      wr_inject_hit_q <= wr_inject_hit_i;
      cam_inject_hit_q <= wr_inject_hit_i;
    end
  end

  // the macros get their own copy of the address, translated to the physical row ahead of the
  // register, so the fan-out to every macro's pins stays off the repair and injection compares
  // on the engine address; kept, so that synthesis never shares them with the engine copies
  (* keep *)phys_addr_t macro_rd_addr_q;
  (* keep *)phys_addr_t macro_wr_addr_q;

  always_ff @(posedge clk_i) begin
    rd_addr_q <= rd_addr_i;
    wr_addr_q <= wr_addr_i;
    macro_rd_addr_q <= physical(rd_addr_i, 1'b0, rows_i);
    macro_wr_addr_q <= physical(wr_addr_i, wr_clear_i, rows_i);
    wr_data_q <= wr_data_i;
  end

  assign rd_taken = (|rd_source_q) && power_ok_i;
  assign wr_taken = wr_en_q && power_ok_i;
  assign wr_engine_taken = wr_engine_q && power_ok_i;

  // fault injection on the logical address, ahead of the repair substitution so that a repaired
  // word carries it too; the hit comes from an engine request, and the arm and the power are
  // checked in the cycle that the bank takes it
  assign wr_inject_o = wr_inject_arm_i && power_ok_i && wr_inject_hit_q;
  assign cam_inject = wr_inject_arm_i && power_ok_i && cam_inject_hit_q;
  assign rd_inject_o = rd_inject_arm_i && power_ok_i && rd_inject_hit_q;

  // repair lookup: a repaired word is read from and written to its entry, never the memory;
  // the clear writes the memory alone
  always_comb begin
    cam_rd_data = '0;
    for (int unsigned entry = 0; entry < CamEntries; entry++) begin
      cam_rd_hit[entry] = cam_match_i[entry] && rd_taken
          && (phys_addr_t'(cam_word_i[entry]) == rd_addr_q);
      cam_wr_hit_o[entry] = cam_match_i[entry] && wr_engine_taken
          && (phys_addr_t'(cam_word_i[entry]) == wr_addr_q);
      cam_rd_data |= {WordWidth{cam_rd_hit[entry]}} & cam_data_i[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    cam_rd_data_q <= cam_rd_data;
  end

  assign cam_wr_data_o = wr_data_q ^ (cam_inject ? wr_inject_mask_i : '0);
  assign store_rd_en   = rd_taken && !(|cam_rd_hit);
  assign store_rd_addr = macro_rd_addr_q;
  assign store_wr_en   = wr_taken && !(|cam_wr_hit_o);
  assign store_wr_addr = macro_wr_addr_q;
  assign store_wr_data = wr_data_q ^ (wr_inject_o ? wr_inject_mask_i : '0);

  pcs_ram_1r1w #(
      .Words(PhysWords),
      .Width(WordWidth),
      .MemId(mem_id_t'(BankIndex))
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (store_rd_en),
      .rd_addr_i(store_rd_addr),
      .rd_data_o(store_rd_data),
      .wr_en_i  (store_wr_en),
      .wr_addr_i(store_wr_addr),
      .wr_data_i(store_wr_data)
  );

  assign rd_taken_o = rd_taken;
  assign wr_taken_o = wr_taken;
  assign rd_source_o = rd_source_mem_q;
  assign rd_data_o   = (cam_rd_hit_q ? cam_rd_data_q : store_rd_data)
      ^ (rd_inject_q ? rd_inject_mask_i : '0);

endmodule
