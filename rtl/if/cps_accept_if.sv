// Accepted grants from the crossbar to one ingress: each names the queue to pop.
interface cps_accept_if;
  import cps_pkg::*;

  logic [NUM_VC-1:0] acc_valid;
  logic [PORT_W-1:0] acc_egress[NUM_VC];
  cls_e              acc_cls   [NUM_VC];
  logic [  TC_W-1:0] acc_tc    [NUM_VC];  // TC queue to pop on VC1
  logic [NUM_VC-1:0] acc_bcast;

  modport fabric(output acc_valid, output acc_egress, output acc_cls, output acc_tc, output acc_bcast);
  modport src(input acc_valid, input acc_egress, input acc_cls, input acc_tc, input acc_bcast);
endinterface
