interface pcs_log_if;
  import pcs_pkg::*;

  // alarms and interrupts
  logic       [     NumAlarms-1:0]                     alarm_status;
  logic       [     NumAlarms-1:0]                     alarm_enable;
  logic       [     NumAlarms-1:0]                     alarm_clear;
  logic                                                force_fault;
  logic       [       NumIrqs-1:0]                     irq_status;
  logic       [       NumIrqs-1:0]                     irq_enable;
  logic       [       NumIrqs-1:0]                     irq_clear;

  // fail-address fifo head
  logic                                                fifo_pop;
  logic       [FifoCountWidth-1:0]                     fifo_count;
  logic                                                fifo_empty;
  logic                                                fifo_full;
  logic       [  CounterWidth-1:0]                     fifo_lost;
  err_class_e                                          head_class;
  mem_id_t                                             head_mem;
  ref_addr_t                                           head_addr;
  check_t                                              head_syndrome;

  // per-class counters
  logic       [ NumErrClasses-1:0]                     count_clear;
  logic       [ NumErrClasses-1:0][  CounterWidth-1:0] count;
  logic       [ NumErrClasses-1:0][ThresholdWidth-1:0] threshold;

  modport regs(
      input alarm_status,
      output alarm_enable,
      output alarm_clear,
      output force_fault,
      input irq_status,
      output irq_enable,
      output irq_clear,
      output fifo_pop,
      input fifo_count,
      input fifo_empty,
      input fifo_full,
      input fifo_lost,
      input head_class,
      input head_mem,
      input head_addr,
      input head_syndrome,
      output count_clear,
      input count,
      output threshold
  );

  modport logger(
      output alarm_status,
      input alarm_enable,
      input alarm_clear,
      input force_fault,
      output irq_status,
      input irq_enable,
      input irq_clear,
      input fifo_pop,
      output fifo_count,
      output fifo_empty,
      output fifo_full,
      output fifo_lost,
      output head_class,
      output head_mem,
      output head_addr,
      output head_syndrome,
      input count_clear,
      output count,
      input threshold
  );
endinterface
