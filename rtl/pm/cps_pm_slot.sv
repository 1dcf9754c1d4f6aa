// Refusal of L1 ahead of the protected slots that use a port.
module cps_pm_slot
  import cps_pkg::*;
  import cps_pm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    [        63:0] ptp_time_ns,
    input logic                    [WINDOW_W-1:0] l1_window,
    input cps_tas_pkg::prot_slot_t                prot_slot  [NUM_PORTS],

    // Ports named by any protected slot of each egress's tables
    input logic [NUM_PORTS-1:0][cps_tas_pkg::BITMAP_W-1:0] table_names,

    output logic [NUM_PORTS-1:0] refuse
);

  // The TC bitmap and the end of a slot do not matter to the link.
  logic unused_fields;

  always_comb begin
    unused_fields = 1'b0;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      unused_fields = unused_fields ^ (^{prot_slot[egress].tc, prot_slot[egress].end_ns});
    end
  end

  // HORIZON
  logic [63:0] horizon_q;

  // Every register of this pipeline resets to refusal, so L1 is refused
  // until the pipeline holds a real comparison.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      horizon_q <= '1;
    end else begin
      horizon_q <= ptp_time_ns + 64'(l1_window) + 64'(SLOT_MARGIN_NS);
    end
  end

  // NEAR SLOTS PER EGRESS
  logic [NUM_PORTS-1:0]                near_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] names_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_q  <= '1;
      names_q <= '1;
    end else begin
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        near_q[egress]  <= prot_slot[egress].valid && prot_slot[egress].start_ns <= horizon_q;
        names_q[egress] <= NUM_PORTS'(table_names[egress] | prot_slot[egress].ingress);
      end
    end
  end

  // REFUSAL PER PORT
  // The next slot of an egress starts no later than its next slot that names
  // the port, so testing it is early but never late.
  logic [NUM_PORTS-1:0] refuse_next;
  logic [NUM_PORTS-1:0] refuse_q;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      refuse_next[port] = near_q[port];
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        refuse_next[port] = refuse_next[port] || (near_q[egress] && names_q[egress][port]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refuse_q <= '1;
    end else begin
      refuse_q <= refuse_next;
    end
  end

  assign refuse = refuse_q;

endmodule
