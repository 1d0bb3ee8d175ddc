module tb_fifo;

  localparam int unsigned Width = 12;
  localparam int unsigned NumFifos = 4;
  localparam int unsigned Depths[NumFifos] = '{1, 4, 5, 32};
  localparam int unsigned TestCycles = 20_000;
  localparam int unsigned CycleLimit = TestCycles + 100;

  logic clk;
  logic rst_ni;
  int unsigned cycles;
  int unsigned errors[NumFifos];
  int unsigned pushes[NumFifos];
  int unsigned pops[NumFifos];
  int unsigned full_cycles[NumFifos];
  int unsigned push_pop_full[NumFifos];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("FAIL fifo: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // traffic phases: fill, drain, balanced; a reset in mid-traffic
  function automatic int unsigned push_percent(int unsigned cycle);
    case ((cycle / 500) % 3)
      0: return 80;
      1: return 20;
      default: return 50;
    endcase
  endfunction

  for (genvar index = 0; index < NumFifos; index++) begin : g_fifo
    localparam int unsigned Depth = Depths[index];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                  push;
    logic [     Width-1:0] push_data;
    logic                  full;
    logic                  pop;
    logic [     Width-1:0] head;
    logic                  empty;
    logic [CountWidth-1:0] count;
    logic [     Width-1:0] model     [$];

    pcs_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i  (clk),
        .rst_ni (rst_ni),
        .push_i (push),
        .data_i (push_data),
        .full_o (full),
        .pop_i  (pop),
        .data_o (head),
        .empty_o(empty),
        .count_o(count)
    );

    // drive on the falling edge, legal requests only
    always @(negedge clk) begin
      pop = (model.size() > 0) && ($urandom_range(99) >= push_percent(cycles));
      push = ($urandom_range(99) < push_percent(cycles)) && (model.size() < Depth || pop);
      push_data = Width'($urandom());
    end

    always @(posedge clk) begin
      if (!rst_ni) begin
        model.delete();
      end else begin
        if (count !== CountWidth'(model.size()) || empty !== (model.size() == 0) ||
            full !== (model.size() == Depth)) begin
          errors[index]++;
          $display("error: fifo %0d count %0d empty %0d full %0d, model holds %0d", Depth, count,
                   empty, full, model.size());
        end
        if (model.size() > 0 && head !== model[0]) begin
          errors[index]++;
          $display("error: fifo %0d head %h, expected %h", Depth, head, model[0]);
        end
        if (full && push && pop) begin
          push_pop_full[index]++;
        end
        if (full) begin
          full_cycles[index]++;
        end
        if (pop) begin
          void'(model.pop_front());
          pops[index]++;
        end
        if (push) begin
          model.push_back(push_data);
          pushes[index]++;
        end
      end
    end
  end

  initial begin
    int unsigned total_errors;
    cycles = 0;
    for (int unsigned index = 0; index < NumFifos; index++) begin
      errors[index] = 0;
      pushes[index] = 0;
      pops[index] = 0;
      full_cycles[index] = 0;
      push_pop_full[index] = 0;
    end
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_ni = 1'b1;
    repeat (TestCycles / 2) @(posedge clk);
    @(negedge clk) rst_ni = 1'b0;
    @(negedge clk) rst_ni = 1'b1;
    repeat (TestCycles / 2) @(posedge clk);

    total_errors = 0;
    for (int unsigned index = 0; index < NumFifos; index++) begin
      $display("depth %0d: %0d pushes, %0d pops, %0d cycles full, %0d push and pop when full",
               Depths[index], pushes[index], pops[index], full_cycles[index], push_pop_full[index]);
      total_errors += errors[index];
      if (full_cycles[index] == 0 || push_pop_full[index] == 0) begin
        total_errors++;
        $display("error: depth %0d never exercised push and pop when full", Depths[index]);
      end
    end
    if (total_errors == 0) begin
      $display("PASS fifo");
    end else begin
      $display("FAIL fifo: %0d errors", total_errors);
      $fatal(1, "fifo failed");
    end
    $finish;
  end

endmodule
