module pcs_mem_wrapper_formal
  import pcs_pkg::*;
#(
    parameter  int unsigned Words     = 64,
    parameter  int unsigned Width     = 8,
    parameter  int unsigned RowWords  = 8,
    parameter  int unsigned Number    = 2,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      rd_en_i,
    input logic      [AddrWidth-1:0] rd_addr_i,
    input logic                      wr_en_i,
    input logic      [AddrWidth-1:0] wr_addr_i,
    input logic      [    Width-1:0] wr_data_i,
    input logic                      test_ack_i,
    input logic                      lost_clear_i,
    input logic                      mtb_valid_i,
    input mtb_id_t                   mtb_id_i,
    input mtb_op_e                   mtb_op_i,
    input mtb_addr_t                 mtb_addr_i,
    input mtb_data_t                 mtb_wdata_i,
    input logic                      mtb_keep_i,
    input logic                      mtb_own_i
);

  localparam int unsigned StoreWidth = Width + 1;
  localparam mtb_data_t Descriptor = wrap_descriptor(
      WrapLog2Width'($clog2(
          Words
      )),
      WrapWidthWidth'(Width),
      WrapLog2Width'($clog2(
          RowWords
      )),
      mtb_id_t'(Number)
  );

  logic      [Width-1:0] rd_data;
  logic                  rd_error;
  logic                  test_req;
  logic                  owned_port;
  logic                  lost;
  logic                  mtb_ack;
  logic                  mtb_rvalid;
  mtb_data_t             mtb_rdata;
  mtb_err_t              mtb_err;

  pcs_mem_wrapper #(
      .Words   (Words),
      .Width   (Width),
      .RowWords(RowWords),
      .Number  (Number)
  ) u_wrapper (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (rd_en_i),
      .rd_addr_i   (rd_addr_i),
      .rd_data_o   (rd_data),
      .rd_error_o  (rd_error),
      .wr_en_i     (wr_en_i),
      .wr_addr_i   (wr_addr_i),
      .wr_data_i   (wr_data_i),
      .test_req_o  (test_req),
      .test_ack_i  (test_ack_i),
      .owned_o     (owned_port),
      .lost_o      (lost),
      .lost_clear_i(lost_clear_i),
      .mtb_valid_i (mtb_valid_i),
      .mtb_id_i    (mtb_id_i),
      .mtb_op_i    (mtb_op_i),
      .mtb_addr_i  (mtb_addr_i),
      .mtb_wdata_i (mtb_wdata_i),
      .mtb_keep_i  (mtb_keep_i),
      .mtb_own_i   (mtb_own_i),
      .mtb_ack_o   (mtb_ack),
      .mtb_rvalid_o(mtb_rvalid),
      .mtb_rdata_o (mtb_rdata),
      .mtb_err_o   (mtb_err)
  );

  // the array's pins
  logic                  ram_rd_en;
  logic [ AddrWidth-1:0] ram_rd_addr;
  logic                  ram_wr_en;
  logic [ AddrWidth-1:0] ram_wr_addr;
  logic [StoreWidth-1:0] ram_wr_data;

  assign ram_rd_en   = u_wrapper.ram_rd_en;
  assign ram_rd_addr = u_wrapper.ram_rd_addr;
  assign ram_wr_en   = u_wrapper.ram_wr_en;
  assign ram_wr_addr = u_wrapper.ram_wr_addr;
  assign ram_wr_data = u_wrapper.ram_wr_data;

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // the bus input register and ownership as seen at the ports
  logic      valid_q;
  mtb_id_t   id_q;
  mtb_op_e   op_q;
  mtb_addr_t addr_q;
  mtb_data_t wdata_q;
  logic      keep_q;
  logic      own_q;

  always_ff @(posedge clk_i) begin
    valid_q <= rst_ni && mtb_valid_i;
    id_q    <= mtb_id_i;
    op_q    <= mtb_op_i;
    addr_q  <= mtb_addr_i;
    wdata_q <= mtb_wdata_i;
    keep_q  <= mtb_keep_i;
    own_q   <= mtb_own_i;
  end

  logic owned;
  logic addressed;
  logic test_read;
  logic test_write;
  logic test_descriptor;
  logic test_release;
  logic user_access;
  logic same_word;

  assign owned = rst_ni && owned_port;
  assign addressed = owned && valid_q && (id_q == mtb_id_t'(Number));
  assign test_read = addressed && (op_q == MtbRead);
  assign test_write = addressed && (op_q == MtbWrite);
  assign test_descriptor = addressed && (op_q == MtbDescriptor);
  assign test_release = addressed && (op_q == MtbRelease);
  assign user_access = rd_en_i || wr_en_i;
  assign same_word = rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i);

  // the history that the properties need, each the value of the cycle before
  logic running_q = 1'b0;
  logic owned_q;
  logic request_q;
  logic ack_q;
  logic own_prev_q;
  logic start_q;
  logic hold_q;
  logic end_q;
  logic written_q;
  logic own_low_seen_q;
  logic ended_q;
  logic lost_due_q;
  logic blocked_q;
  logic user_read_q;
  logic same_word_q;
  logic [1:0] response_q;
  logic [1:0] descriptor_q;

  always_ff @(posedge clk_i) begin
    running_q <= rst_ni;
    owned_q <= owned_port;
    request_q <= test_req;
    ack_q <= test_ack_i;
    own_prev_q <= own_q;
    start_q <= rst_ni && test_req && !owned_port && test_ack_i && own_q;
    hold_q <= owned && test_ack_i && own_q && !test_release;
    end_q <= owned && (!test_ack_i || !own_q || test_release);
    lost_due_q <= !rst_ni || (test_release && !keep_q) ||
        (owned && (written_q || test_write) && !test_release && (!test_ack_i || !own_q));
    blocked_q <= owned && user_access;
    user_read_q <= rst_ni && !owned && rd_en_i;
    same_word_q <= same_word;
    response_q <= {rst_ni && response_q[0], test_read || test_descriptor};
    descriptor_q <= {rst_ni && descriptor_q[0], test_descriptor};
    if (!rst_ni) begin
      written_q <= 1'b0;
      own_low_seen_q <= 1'b0;
      ended_q <= 1'b0;
    end else begin
      written_q <= owned && (written_q || test_write);
      if (!own_q && running_q) begin
        own_low_seen_q <= 1'b1;
      end
      if (!own_q) begin
        ended_q <= 1'b0;
      end else if (owned && (!test_ack_i || test_release)) begin
        ended_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q) begin
      // no functional access while owned, the user's accesses exactly otherwise
      if (!owned) begin
        assert (ram_rd_en == (rst_ni && rd_en_i));
        assert (ram_wr_en == (rst_ni && wr_en_i));
        assert (!ram_rd_en || ram_rd_addr == rd_addr_i);
        assert (!ram_wr_en || ram_wr_addr == wr_addr_i);
        assert (!ram_wr_en || ram_wr_data == {(^wr_data_i) ^ (^wr_addr_i), wr_data_i});
      end

      // no test operation unless owned, the addressed operation exactly then, one at a time
      if (owned) begin
        assert (ram_rd_en == test_read);
        assert (ram_wr_en == test_write);
        assert (!ram_rd_en || ram_rd_addr == addr_q[AddrWidth-1:0]);
        assert (!ram_wr_en || ram_wr_addr == addr_q[AddrWidth-1:0]);
        assert (!ram_wr_en || ram_wr_data == wdata_q[StoreWidth-1:0]);
        assert (!(ram_rd_en && ram_wr_en));
      end

      // the acknowledge is the ownership, and reports and responses follow their cause
      assert (mtb_ack == owned_port);
      assert (mtb_err[MtbErrOwnedAccess] == blocked_q);
      assert (mtb_rvalid == response_q[1]);
      assert (!descriptor_q[1] || mtb_rdata == Descriptor);
      assert (!rd_error || (user_read_q && !same_word_q));
      assert (!blocked_q || (rd_data == '0 && !rd_error));

      // contents lost on reset, on a release without keep and on any other end of ownership
      // after a test write of the grant
      assert (!lost_due_q || lost);
    end

    if (rst_ni && running_q) begin
      // ownership one cycle after the request and the acknowledge are both high, held until
      // the release, the acknowledge's fall or the block request's fall, and then ended
      // together with the request to the user
      assert (!owned_port || test_req);
      assert (!owned_port || owned_q || (request_q && ack_q && own_prev_q));
      assert (!start_q || owned_port);
      assert (!hold_q || owned_port);
      assert (!end_q || (!owned_port && !test_req));

      // a request to the user only with the acknowledge low and the block's request high,
      // once the block's request was seen low after the reset, and never again on the same
      // block request after a release or a dropped acknowledge
      assert (!test_req || request_q || (!ack_q && own_prev_q));
      assert (!test_req || own_low_seen_q);
      assert (!ended_q || !test_req);
    end
  end

  // reachability, for the cover run
  always_comb begin
    if (rst_ni && running_q) begin
      cover (owned_port && !owned_q);
      cover (test_release && keep_q && written_q);
      cover (owned && !test_ack_i && own_q && written_q);
      cover (owned && !own_q && written_q);
      cover (descriptor_q[1]);
      cover (response_q[1] && !descriptor_q[1] && test_write);
      cover (blocked_q);
      cover (rd_error);
      cover (ended_q && test_ack_i && own_q);
    end
  end

endmodule
