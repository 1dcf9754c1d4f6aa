// Credits an egress can still give, per link VC and class.
interface cps_credit_if;
  import cps_pkg::*;

  logic [NUM_VC-1:0][NUM_CLS-1:0][HCRD_W-1:0] hdr_avail;   // free header credits, clipped
  logic [NUM_VC-1:0][NUM_CLS-1:0][DCRD_W-1:0] data_avail;  // free data credits, clipped

  modport owner(output hdr_avail, output data_avail);
  modport user(input hdr_avail, input data_avail);
endinterface
