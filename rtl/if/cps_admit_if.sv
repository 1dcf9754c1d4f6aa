// Schedule state of one egress that the ordering units of the ingress ports read for their VC1 offers.
interface cps_admit_if;
  import cps_pkg::*;

  logic [NUM_PORTS-1:0][ NUM_TC-1:0] admit;  // per ingress, TCs whose VC1 TLPs the schedule lets start now
  logic [NUM_PORTS-1:0][NUM_CLS-1:0] refuse;  // per ingress and class, the VC1 candidate is held by the guard band

  modport sched(output admit, output refuse);
  modport order(input admit, input refuse);
endinterface
