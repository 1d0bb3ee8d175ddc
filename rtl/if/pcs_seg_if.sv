interface pcs_seg_if;
  import pcs_pkg::*;

  // segment lock, held for the whole segment
  logic                      lock;
  logic [SegmentIdWidth-1:0] segment;

  // test engine reads copy their corrected word into the buffer
  logic                      copy;

  // buffer write-back, in word order
  logic                      restore;
  logic                      restore_done;

  modport engine(output lock, output segment, output copy, output restore, input restore_done);

  modport store(input lock, input segment, input copy, input restore, output restore_done);

  modport monitor(input lock, input segment, input copy, input restore, input restore_done);
endinterface
