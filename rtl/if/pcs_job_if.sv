interface pcs_job_if;
  import pcs_pkg::*;

  // readout job, valid and ready
  logic                           job_valid;
  logic                           job_ready;
  channel_id_t                    job_channel;
  bank_id_t                       job_bank;
  hist_len_e                      job_length;
  bin_map_t                       job_map;
  logic        [SlotSeqWidth-1:0] job_seq;

  // bank read and cleared, its last clearing write visible
  logic                           done;
  bank_id_t                       done_bank;

  modport map(
      output job_valid,
      input job_ready,
      output job_channel,
      output job_bank,
      output job_length,
      output job_map,
      output job_seq,
      input done,
      input done_bank
  );

  modport readout(
      input job_valid,
      output job_ready,
      input job_channel,
      input job_bank,
      input job_length,
      input job_map,
      input job_seq,
      output done,
      output done_bank
  );
endinterface
