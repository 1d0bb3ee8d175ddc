interface pcs_ref_if #(
    parameter int unsigned AddrWidth = pcs_pkg::RefAddrWidth,
    parameter int unsigned DataWidth = pcs_pkg::WordWidth
);
  import pcs_pkg::*;

  // read request, held until granted
  logic                        rd_req;
  logic        [AddrWidth-1:0] rd_addr;
  logic                        rd_gnt;

  // read response, in grant order
  logic                        rsp_valid;
  logic        [DataWidth-1:0] rsp_word;
  data_t                       rsp_data;
  word_state_e                 rsp_state;
  check_t                      rsp_syndrome;

  // write request, held until granted
  logic                        wr_req;
  logic        [AddrWidth-1:0] wr_addr;
  logic        [DataWidth-1:0] wr_word;
  logic                        wr_cond;
  logic                        wr_gnt;
  logic                        wr_drop;

  modport client(
      output rd_req,
      output rd_addr,
      input rd_gnt,
      input rsp_valid,
      input rsp_word,
      input rsp_data,
      input rsp_state,
      input rsp_syndrome,
      output wr_req,
      output wr_addr,
      output wr_word,
      output wr_cond,
      input wr_gnt,
      input wr_drop
  );

  modport arbiter(
      input rd_req,
      input rd_addr,
      output rd_gnt,
      output rsp_valid,
      output rsp_word,
      output rsp_data,
      output rsp_state,
      output rsp_syndrome,
      input wr_req,
      input wr_addr,
      input wr_word,
      input wr_cond,
      output wr_gnt,
      output wr_drop
  );

  modport monitor(
      input rd_req,
      input rd_addr,
      input rd_gnt,
      input rsp_valid,
      input rsp_word,
      input rsp_data,
      input rsp_state,
      input rsp_syndrome,
      input wr_req,
      input wr_addr,
      input wr_word,
      input wr_cond,
      input wr_gnt,
      input wr_drop
  );
endinterface
