// Assertions on the egress bound that the guard reads in place of the grant in flight.
module cps_tas_egress_checker
  import cps_pkg::*;
  import cps_tas_pkg::*;
#(
    parameter int FREE_W = NEED_W + AHEAD_FRAC + 1
) (
    input logic clk,
    input logic rst_n,

    // EGRESS BUFFER, as cps_tx counts it
    input logic [  BACKLOG_DW_W-1:0] backlog_dw,
    input logic [PENDING_TLPS_W-1:0] pending_tlps,
    input logic [BACKLOG_BYTES_W-1:0] lag_sum,

    // GRANT IN FLIGHT
    input logic               gnt_valid,
    input logic               gnt_acc,
    input logic [BEATS_W-1:0] gnt_beats,
    input logic [ NEED_W-1:0] flight_bytes,

    // BOUNDS
    input logic [BACKLOG_BYTES_W-1:0] ahead,
    input logic [         FREE_W-1:0] free
);

  // Checkers are not synthesized, so this one alone may rely on an initial value
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam longint unsigned AHEAD_MAX = (1 << BACKLOG_BYTES_W) - 1;

  // Exact bytes ahead of a new grant on the link: what the egress buffer holds and the grant in
  // flight, unless it is declined in this cycle
  longint unsigned buffer_bytes;
  longint unsigned exact_bytes;
  longint unsigned bound_bytes;

  always_comb begin
    buffer_bytes = 64'd4 * longint'(backlog_dw) + longint'(TLP_OVERHEAD_BYTES) * longint'(pending_tlps) + longint'(lag_sum);
    exact_bytes  = buffer_bytes;
    if (gnt_valid && gnt_acc) begin
      exact_bytes += longint'(gnt_beats) * longint'(BEAT_BYTES) + longint'(TLP_OVERHEAD_BYTES);
    end
    bound_bytes = longint'(ahead) + longint'(flight_bytes);
  end

  a_bound_covers_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      buffer_bytes <= longint'(ahead) || ahead == BACKLOG_BYTES_W'(AHEAD_MAX));

  a_bound_covers_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exact_bytes <= bound_bytes || ahead == BACKLOG_BYTES_W'(AHEAD_MAX));

  a_bound_covers_late_starts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (longint'(free) + (1 << AHEAD_FRAC) - 1) >> AHEAD_FRAC <= longint'(ahead) || ahead == BACKLOG_BYTES_W'(AHEAD_MAX));

  c_flight_over_backlog :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) gnt_valid && gnt_acc && buffer_bytes != 0);

endmodule
