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

    output logic [NUM_PORTS-1:0] refuse
);

  // The TC bitmap does not matter to the link.
  logic unused_tc;

  always_comb begin
    unused_tc = 1'b0;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      unused_tc = unused_tc ^ (^prot_slot[egress].tc);
    end
  end

  // HORIZON
  localparam int LEAVE_DELAY = SLOT_LEAVE_CYCLES - 1;

  logic [LEAVE_DELAY-1:0][63:0] time_line_q;
  logic                         time_valid_q;
  logic [           63:0]       horizon_q;

  // Every register of this pipeline resets to refusal, so L1 is refused
  // until the pipeline holds a real comparison. The time comes from its pin
  // register, time_line_q[0], and SLOT_MARGIN_NS covers that cycle. The pin
  // register still holds its reset value in the first cycle after a reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_valid_q <= 1'b0;
      horizon_q    <= '1;
    end else begin
      time_valid_q <= 1'b1;
      horizon_q    <= time_valid_q ? time_line_q[0] + 64'(l1_window) + 64'(SLOT_MARGIN_NS) : '1;
    end
  end

  // NEAR SLOTS PER EGRESS
  // The look-ahead knows the ingress ports of its slots up to its horizon,
  // given as the end of the slot. A horizon inside the window may hide a slot
  // naming any port, so every port then counts as named.
  logic [NUM_PORTS-1:0]                near_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] names_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_q  <= '1;
      names_q <= '1;
    end else begin
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        near_q[egress]  <= prot_slot[egress].valid && prot_slot[egress].start_ns <= horizon_q;
        names_q[egress] <= NUM_PORTS'(prot_slot[egress].ingress);
        if (prot_slot[egress].end_ns <= horizon_q) names_q[egress] <= '1;
      end
    end
  end

  // SLOTS THAT LEFT THE LOOK-AHEAD
  // A slot leaves prot_slot up to SLOT_LEAVE_NS before its end, so its
  // refusal is held until the time of SLOT_LEAVE_CYCLES before the leave,
  // plus SLOT_LEAVE_NS, has passed. That bound is never below the real end.
  // The bound is also formed a cycle early, so that the start comparison of
  // the next cycle can be registered instead of following the bound.
  logic [63:0] leave_bound_next_q;
  logic [63:0] leave_bound_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_line_q        <= '0;
      leave_bound_next_q <= 64'(SLOT_LEAVE_NS);
      leave_bound_q      <= '0;
    end else begin
      time_line_q[0] <= ptp_time_ns;
      for (int stage = 1; stage < LEAVE_DELAY; stage++) begin
        time_line_q[stage] <= time_line_q[stage-1];
      end
      leave_bound_next_q <= time_line_q[LEAVE_DELAY-2] + 64'(SLOT_LEAVE_NS);
      leave_bound_q      <= leave_bound_next_q;
    end
  end

  logic [NUM_PORTS-1:0]                slot_valid_q;
  logic [NUM_PORTS-1:0][         63:0] slot_start_q;
  logic [NUM_PORTS-1:0]                slot_before_q;  // slot_start_q below leave_bound_q
  logic [NUM_PORTS-1:0]                leave;
  logic [NUM_PORTS-1:0][         63:0] hold_end_q;
  logic [NUM_PORTS-1:0]                hold_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] hold_names_q;

  always_comb begin
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      leave[egress] = slot_valid_q[egress] && prot_slot[egress].valid
          && prot_slot[egress].start_ns != slot_start_q[egress] && slot_before_q[egress];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q  <= '0;
      slot_start_q  <= '0;
      slot_before_q <= '0;
      hold_end_q    <= '0;
      hold_q        <= '1;
      hold_names_q  <= '1;
    end else begin
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        slot_valid_q[egress]  <= prot_slot[egress].valid;
        slot_start_q[egress]  <= prot_slot[egress].start_ns;
        slot_before_q[egress] <= prot_slot[egress].start_ns < leave_bound_next_q;
        hold_q[egress]        <= leave[egress] || hold_end_q[egress] > time_line_q[0];
        if (leave[egress]) begin
          hold_end_q[egress]   <= leave_bound_q;
          hold_names_q[egress] <= names_q[egress] | (hold_q[egress] ? hold_names_q[egress] : '0);
        end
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
      refuse_next[port] = near_q[port] || hold_q[port];
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        refuse_next[port] = refuse_next[port] || (near_q[egress] && names_q[egress][port])
            || (hold_q[egress] && hold_names_q[egress][port]);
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
