// the store's transparent engine as the top level connects it, with the segment verdict ports
// left open and every interface signal on a port of its own
module pcs_tte_store_equiv
  import pcs_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 init_done_i,
    input  logic                                 rotation_enable_i,
    input  logic                                 tte_enable_i,
    input  logic                                 scrub_enable_i,
    input  element_t    [       MaxElements-1:0] march_program_i,
    input  logic        [ ElementIndexWidth-1:0] march_last_i,
    input  logic        [    NumBackgrounds-1:0] march_backgrounds_i,
    input  element_t    [       MaxElements-1:0] tte_program_i,
    input  logic        [ ElementIndexWidth-1:0] tte_last_i,
    input  logic        [    NumBackgrounds-1:0] tte_backgrounds_i,
    input  logic        [ScrubIntervalWidth-1:0] scrub_interval_i,
    output logic                                 rd_req_o,
    output ref_addr_t                            rd_addr_o,
    input  logic                                 rd_gnt_i,
    input  logic                                 rsp_valid_i,
    input  word_t                                rsp_word_i,
    input  data_t                                rsp_data_i,
    input  word_state_e                          rsp_state_i,
    input  check_t                               rsp_syndrome_i,
    output logic                                 wr_req_o,
    output ref_addr_t                            wr_addr_o,
    output word_t                                wr_word_o,
    output logic                                 wr_cond_o,
    input  logic                                 wr_gnt_i,
    input  logic                                 wr_drop_i,
    output logic                                 lock_o,
    output logic        [    SegmentIdWidth-1:0] segment_o,
    output logic                                 copy_o,
    output logic                                 restore_o,
    input  logic                                 restore_done_i,
    output logic                                 err_valid_o,
    output err_class_e                           err_class_o,
    output mem_id_t                              err_mem_o,
    output ref_addr_t                            err_addr_o,
    output check_t                               err_syndrome_o,
    output logic        [                  31:0] status_o
);

  pcs_cfg_if cfg_bus ();
  pcs_ref_if ref_bus ();
  pcs_seg_if seg_bus ();
  pcs_err_if err_bus ();

  // configuration
  assign cfg_bus.rotation_enable = rotation_enable_i;
  assign cfg_bus.tte_enable = tte_enable_i;
  assign cfg_bus.scrub_enable = scrub_enable_i;
  assign cfg_bus.march_program = march_program_i;
  assign cfg_bus.march_last = march_last_i;
  assign cfg_bus.march_backgrounds = march_backgrounds_i;
  assign cfg_bus.tte_program = tte_program_i;
  assign cfg_bus.tte_last = tte_last_i;
  assign cfg_bus.tte_backgrounds = tte_backgrounds_i;
  assign cfg_bus.scrub_interval = scrub_interval_i;

  // store port
  assign rd_req_o = ref_bus.rd_req;
  assign rd_addr_o = ref_bus.rd_addr;
  assign ref_bus.rd_gnt = rd_gnt_i;
  assign ref_bus.rsp_valid = rsp_valid_i;
  assign ref_bus.rsp_word = rsp_word_i;
  assign ref_bus.rsp_data = rsp_data_i;
  assign ref_bus.rsp_state = rsp_state_i;
  assign ref_bus.rsp_syndrome = rsp_syndrome_i;
  assign wr_req_o = ref_bus.wr_req;
  assign wr_addr_o = ref_bus.wr_addr;
  assign wr_word_o = ref_bus.wr_word;
  assign wr_cond_o = ref_bus.wr_cond;
  assign ref_bus.wr_gnt = wr_gnt_i;
  assign ref_bus.wr_drop = wr_drop_i;

  // segment lock
  assign lock_o = seg_bus.lock;
  assign segment_o = seg_bus.segment;
  assign copy_o = seg_bus.copy;
  assign restore_o = seg_bus.restore;
  assign seg_bus.restore_done = restore_done_i;

  // error report
  assign err_valid_o = err_bus.valid;
  assign err_class_o = err_bus.err_class;
  assign err_mem_o = err_bus.mem;
  assign err_addr_o = err_bus.addr;
  assign err_syndrome_o = err_bus.syndrome;

  pcs_tte u_tte (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done_i),
      .cfg         (cfg_bus),
      .ref_port    (ref_bus),
      .seg         (seg_bus),
      .err         (err_bus),
      .status_o    (status_o),
      .start_i     (1'b0),
      .segment_i   ('0),
      .geometry_i  ('0),
      .skip_pause_i(1'b0),
      .mem_i       ('0),
      .abort_i     (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .done_o      (),
      .pass_o      (),
      .keep_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );
endmodule
