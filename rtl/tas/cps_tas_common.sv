// Scheduler state shared by the egresses: time, ingress stream occupancy and slots across egresses.
module cps_tas_common
  import cps_pkg::*;
  import cps_tas_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_EGRESS-1:0] src_rst_n,

    // TIME
    input  logic [TIME_W-1:0] ptp_time_ns,
    output logic [TIME_W-1:0] now_ns,

    // ACCEPTS AND STREAM BEATS, per ingress read stream
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0]              accept,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0][BEATS_W-1:0] accept_beats,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0]              take,          // a beat left the buffer
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0]              take_eop,

    // STREAM OCCUPANCY AND SLOTS
    output logic          [BUSY_W-1:0] stream_busy [NUM_EGRESS][NUM_VC],
    input  ahead_t                     ahead       [ NUM_PORTS],
    output ingress_slot_t              ingress_slot[ NUM_PORTS]
);

  localparam int QUEUE_DEPTH = 2;  // accepted TLPs a crossbar stream holds
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  // TIME
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_ns <= '0;
    end else begin
      now_ns <= ptp_time_ns;
    end
  end

  // STREAM OCCUPANCY
  // Beats each stream has accepted and not yet taken from its buffer. A TLP leaves the count at
  // its last beat, which also covers one that ends early with abort.
  for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_ingress
    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
      logic [QUEUE_W-1:0] queued_q;
      logic [BEATS_W-1:0] front_q;
      logic [BEATS_W-1:0] second_q;
      logic               pop;
      logic [QUEUE_W-1:0] kept;

      assign pop  = take[ingress][vc] && take_eop[ingress][vc] && queued_q != '0;
      assign kept = queued_q - QUEUE_W'(pop);

      always_ff @(posedge clk) begin
        if (!src_rst_n[ingress]) begin
          queued_q <= '0;
          front_q  <= '0;
          second_q <= '0;
        end else begin
          queued_q <= kept + QUEUE_W'(accept[ingress][vc]);
          if (pop) begin
            front_q <= second_q;
          end else if (take[ingress][vc] && front_q != '0) begin
            front_q <= front_q - BEATS_W'(1);
          end
          if (accept[ingress][vc]) begin
            if (kept == '0) begin
              front_q <= accept_beats[ingress][vc];
            end else begin
              second_q <= accept_beats[ingress][vc];
            end
          end
        end
      end

      assign stream_busy[ingress][vc] = BUSY_W'(front_q) + ((queued_q == QUEUE_W'(QUEUE_DEPTH)) ? BUSY_W'(second_q) : '0);
    end
  end

  // SLOTS NAMING EACH INGRESS ACROSS EGRESSES
  cps_tas_cross u_cross (
      .clk         (clk),
      .rst_n       (rst_n),
      .ahead       (ahead),
      .ingress_slot(ingress_slot)
  );

endmodule
