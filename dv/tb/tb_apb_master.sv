module tb_apb_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int WaitLimit = 2000;

  bit busy;
  int unsigned transfers;
  int unsigned max_waits;
  longint last_done;
  bit last_aborted;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // every access has one wait state, and writes to the logger's command registers five
  function automatic int expected_waits(input int unsigned addr, input bit write);
    if (write && (addr[11:0] == 12'(tb_pkg::hdr("PCS_ALARM_STATUS_OFFSET"))
        || addr[11:0] == 12'(tb_pkg::hdr("PCS_IRQ_STATUS_OFFSET"))
        || addr[11:0] == 12'(tb_pkg::hdr("PCS_FIFO_POP_OFFSET"))
        || addr[11:0] == 12'(tb_pkg::hdr("PCS_COUNT_CLEAR_OFFSET")))) begin
      return 5;
    end
    return 1;
  endfunction

  // one process drives every transfer, so that each call site stays small when the
  // simulator inlines the tasks
  bit request_write;
  int unsigned request_addr;
  int unsigned request_data;
  bit [3:0] request_strobes;
  int unsigned response_data;
  bit response_slverr;
  int response_waits;
  int unsigned requested;
  int unsigned completed;

  task automatic transfer(input bit write, input int unsigned addr, input int unsigned data,
                          input bit [3:0] strobes, output int unsigned rdata, output bit slverr,
                          output int waits);
    int unsigned ticket;
    while (busy) begin
      @(negedge clk);
    end
    busy = 1'b1;
    request_write = write;
    request_addr = addr;
    request_data = data;
    request_strobes = strobes;
    requested++;
    ticket = requested;
    // an edge-driven loop instead of a level wait: Verilator gives every inlined copy of a level
    // wait its own trigger, checked on every evaluation, which took most of a top-level run
    while (completed != ticket) begin
      @(completed);
    end
    rdata  = response_data;
    slverr = response_slverr;
    waits  = response_waits;
  endtask

  // setup phase at the next falling edge, access phase one cycle later;
  // pready and the response are sampled at the rising edges
  initial begin
    forever begin
      wait (requested != completed);
      drive(request_write, request_addr, request_data, request_strobes);
    end
  end

  task automatic drive(input bit write, input int unsigned addr, input int unsigned data,
                       input bit [3:0] strobes);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[11:0];
    pwdata = write ? data : $urandom();
    pstrb = write ? strobes : 4'h0;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    last_aborted = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        last_aborted = 1'b1;
        break;
      end
      if (pready === 1'b1) begin
        break;
      end
      waits++;
      if (waits > WaitLimit) begin
        tb_pkg::tb_error($sformatf(
                         "APB access to 0x%03x not completed after %0d wait states", addr, waits));
        last_aborted = 1'b1;
        break;
      end
    end
    response_data = prdata;
    response_slverr = pslverr;
    response_waits = waits;
    last_done = tb_pkg::cycle;
    if (!last_aborted) begin
      transfers++;
      if (addr[11:0] != 12'(tb_pkg::hdr("PCS_REF_CMD_OFFSET")) && waits != expected_waits(addr, write)) begin
        tb_pkg::tb_error(
            $sformatf("APB access to 0x%03x completed after %0d wait states, not %0d", addr, waits,
                      expected_waits(addr, write)
            ));
      end
      if (waits > max_waits) begin
        max_waits = waits;
      end
      if ($isunknown({prdata, pslverr}) && !write) begin
        tb_pkg::tb_error($sformatf("APB read of 0x%03x returned unknown bits", addr));
      end
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    busy = 1'b0;
    completed++;
  endtask

  task automatic write(input int unsigned addr, input int unsigned data, output bit slverr);
    int unsigned rdata;
    int waits;
    transfer(1'b1, addr, data, 4'hf, rdata, slverr, waits);
  endtask

  task automatic write_strobed(input int unsigned addr, input int unsigned data,
                               input bit [3:0] strobes, output bit slverr);
    int unsigned rdata;
    int waits;
    transfer(1'b1, addr, data, strobes, rdata, slverr, waits);
  endtask

  task automatic read(input int unsigned addr, output int unsigned data, output bit slverr);
    int waits;
    transfer(1'b0, addr, 0, 4'h0, data, slverr, waits);
  endtask

endmodule
