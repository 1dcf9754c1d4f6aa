// Traffic of each port in either direction, gathered from the queues and streams.
module cps_pm_activity
  import cps_pkg::*;
(
    input logic [NUM_PORTS-1:0] rx_valid,
    input logic [NUM_PORTS-1:0] tx_valid,
    input logic [NUM_PORTS-1:0] tx_idle,

    // Interfaces without a read-only modport are taken whole and only read.
    cps_ingress_if    ing  [       NUM_PORTS],
    cps_voq_if.order  voq  [       NUM_PORTS],
    cps_stream_if     strm [NUM_PORTS*NUM_VC],
    cps_cand_if.sched lcand,
    cps_grant_if      gnt  [       NUM_PORTS],
    cps_egress_if     egr  [       NUM_PORTS],

    output logic [NUM_PORTS-1:0] busy,
    output logic [NUM_PORTS-1:0] rx_wake
);

  // INGRESS SIDE
  logic [NUM_PORTS-1:0] credit_return;
  logic [NUM_PORTS-1:0] ingress_held;
  logic [NUM_PORTS-1:0][NUM_EGRESS-1:0] queued_to;  // a queue of the ingress holds a TLP for the egress

  logic [NUM_PORTS-1:0][NUM_VC-1:0] stream_valid;

  for (genvar index = 0; index < NUM_PORTS * NUM_VC; index++) begin : g_stream
    assign stream_valid[index/NUM_VC][index%NUM_VC] = strm[index].valid;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress

    always_comb begin
      queued_to[port] = '0;
      for (int egress = 0; egress < NUM_EGRESS; egress++) begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          for (int cls = 0; cls < NUM_CLS; cls++) begin
            if (voq[port].head_valid[egress][vc][cls]) queued_to[port][egress] = 1'b1;
          end
          if (voq[port].bcast_valid[vc] && voq[port].bcast_pending[vc][egress]) queued_to[port][egress] = 1'b1;
        end
      end
    end

    // Returns as the slice takes them, from the register ahead of it
    assign credit_return[port] = (|ing[port].ret_hdr) || (|ing[port].ret_data);
    assign ingress_held[port] = ing[port].wr_valid || ing[port].end_valid || (|stream_valid[port]) || (|queued_to[port]);
  end

  // EGRESS SIDE
  logic [NUM_PORTS-1:0] egress_held;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    logic queued;
    logic local_queued;

    always_comb begin
      queued = 1'b0;
      for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
        queued = queued || queued_to[ingress][port];
      end
    end

    always_comb begin
      local_queued = 1'b0;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          local_queued = local_queued || lcand.elig[port][vc][cls];
        end
      end
    end

    assign egress_held[port] = queued || local_queued || gnt[port].gnt_valid || egr[port].valid || egr[port].acc_valid
        || tx_valid[port] || !tx_idle[port];
  end

  // OUTPUTS
  // A credit return is left out of busy, so that power management can give
  // it a shorter tail than a beat. Traffic held in the same cycle shows again
  // in the next one.
  assign rx_wake = rx_valid | credit_return;
  assign busy    = rx_valid | ((ingress_held | egress_held) & ~credit_return);

endmodule
