interface pcs_stat_if;
  import pcs_pkg::*;

  logic [    CounterWidth-1:0]                   accepted;
  logic [NumRejectReasons-1:0][CounterWidth-1:0] rejected;
  logic [    CounterWidth-1:0]                   poison_hits;

  modport engine(output accepted, output rejected, output poison_hits);

  modport view(input accepted, input rejected, input poison_hits);
endinterface
