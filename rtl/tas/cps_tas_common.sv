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
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0]              accept_stored,  // its tail was stored at the grant
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0]              take,           // a beat left the buffer
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0]              take_eop,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0][ PORT_W-1:0] accept_egress,

    // GRANTS IN FLIGHT, per egress
    input logic [NUM_EGRESS-1:0]              granted,
    input logic [NUM_EGRESS-1:0][ PORT_W-1:0] granted_src,
    input logic [NUM_EGRESS-1:0]              granted_vc,
    input logic [NUM_EGRESS-1:0][BEATS_W-1:0] granted_beats,
    input logic [NUM_EGRESS-1:0]              granted_stored,

    // MATCHED TLPS AND BEATS, per egress of the crossbar
    input logic [NUM_EGRESS-1:0]              matched,        // a grant was accepted
    input logic [NUM_EGRESS-1:0][BEATS_W-1:0] matched_beats,
    input logic [NUM_EGRESS-1:0]              moved,          // a beat reached the egress
    input logic [NUM_EGRESS-1:0]              moved_eop,

    // STREAM OCCUPANCY AND SLOTS
    output logic          [BUSY_W-1:0] stream_busy [NUM_EGRESS][NUM_VC],
    output logic                       stream_late [NUM_EGRESS][NUM_VC],  // holds a TLP not stored at its grant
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

  // CROSSBAR EGRESS QUEUES
  // Beats matched for each egress and not yet moved to it, kept per TLP so that one ending early
  // with abort leaves nothing behind.
  localparam int EGRESS_DEPTH = 4;  // matched TLPs a crossbar egress holds
  localparam int EGRESS_INDEX_W = $clog2(EGRESS_DEPTH);
  localparam int EGRESS_COUNT_W = $clog2(EGRESS_DEPTH + 1);
  localparam int STREAM_TAIL = MAX_TLP_BEATS - 1;  // beats a stream may still owe its front TLP

  logic [2**PORT_W-1:0][BUSY_W-1:0] egress_backlog;  // padded for any egress number
  logic [NUM_EGRESS-1:0][EGRESS_COUNT_W-1:0] egress_count_flat;

  for (genvar egress = 0; egress < 2 ** PORT_W; egress++) begin : g_egress
    if (egress < NUM_EGRESS) begin : g_port
      logic [       BEATS_W-1:0] entry_q    [EGRESS_DEPTH];
      logic [EGRESS_INDEX_W-1:0] head_q;
      logic [EGRESS_INDEX_W-1:0] tail_q;
      logic [EGRESS_COUNT_W-1:0] count_q;
      logic [       BEATS_W-1:0] front_q;
      logic [        BUSY_W-1:0] total_q;
      logic                      pop;
      logic [EGRESS_COUNT_W-1:0] kept;
      logic [        BUSY_W-1:0] total_less;

      assign pop = moved[egress] && moved_eop[egress] && count_q != '0;
      assign kept = count_q - EGRESS_COUNT_W'(pop);
      assign total_less = pop ? BUSY_W'(front_q) : BUSY_W'(moved[egress] && total_q != '0);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          head_q  <= '0;
          tail_q  <= '0;
          count_q <= '0;
          front_q <= '0;
          total_q <= '0;
        end else begin
          count_q <= kept + EGRESS_COUNT_W'(matched[egress]);
          total_q <= ((total_q > total_less) ? total_q - total_less : '0)
              + (matched[egress] ? BUSY_W'(matched_beats[egress]) : '0);
          if (matched[egress]) begin
            tail_q <= tail_q + EGRESS_INDEX_W'(1);
          end
          if (pop) begin
            head_q  <= head_q + EGRESS_INDEX_W'(1);
            front_q <= (kept != '0) ? entry_q[head_q+EGRESS_INDEX_W'(1)] : '0;
          end else if (moved[egress] && front_q != '0) begin
            front_q <= front_q - BEATS_W'(1);
          end
          if (matched[egress] && kept == '0) begin
            front_q <= matched_beats[egress];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (matched[egress]) begin
          entry_q[tail_q] <= matched_beats[egress];
        end
      end

      assign egress_backlog[egress]    = total_q;
      assign egress_count_flat[egress] = count_q;
    end else begin : g_none
      assign egress_backlog[egress] = '0;
    end
  end


  // STREAM OCCUPANCY
  // Beats each stream has accepted and not yet taken from its buffer. A TLP leaves the count at
  // its last beat, which also covers one that ends early with abort.
  logic [NUM_EGRESS-1:0][NUM_VC-1:0][QUEUE_W-1:0] queued_flat;
  logic [NUM_EGRESS-1:0][NUM_VC-1:0][BEATS_W-1:0] front_flat;

  for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_ingress
    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
      logic [BEATS_W-1:0] second_q;
      logic               front_late_q;
      logic               second_late_q;
      logic               pop;
      logic [QUEUE_W-1:0] kept;

      assign pop  = take[ingress][vc] && take_eop[ingress][vc] && queued_flat[ingress][vc] != '0;
      assign kept = queued_flat[ingress][vc] - QUEUE_W'(pop);

      always_ff @(posedge clk) begin
        if (!src_rst_n[ingress]) begin
          queued_flat[ingress][vc] <= '0;
          front_flat[ingress][vc]  <= '0;
          second_q                 <= '0;
          front_late_q             <= 1'b0;
          second_late_q            <= 1'b0;
        end else begin
          queued_flat[ingress][vc] <= kept + QUEUE_W'(accept[ingress][vc]);
          if (pop) begin
            front_flat[ingress][vc] <= second_q;
            front_late_q            <= second_late_q;
          end else if (take[ingress][vc] && front_flat[ingress][vc] != '0) begin
            front_flat[ingress][vc] <= front_flat[ingress][vc] - BEATS_W'(1);
          end
          if (accept[ingress][vc]) begin
            if (kept == '0) begin
              front_flat[ingress][vc] <= accept_beats[ingress][vc];
              front_late_q            <= !accept_stored[ingress][vc];
            end else begin
              second_q      <= accept_beats[ingress][vc];
              second_late_q <= !accept_stored[ingress][vc];
            end
          end
        end
      end

      // Cycles until the stream has sent what it accepted. A TLP waits for the beats matched ahead
      // of it on its egress, and the front of that egress for at most the tail of its own stream.
      logic [BUSY_W+1:0] done_start;
      logic [BUSY_W+1:0] done_next;
      logic [BUSY_W-1:0] done_q;

      always_comb begin
        logic [BUSY_W+1:0] waiting;
        waiting    = (BUSY_W + 2)'(egress_backlog[accept_egress[ingress][vc]]) + (BUSY_W + 2)'(STREAM_TAIL);
        done_start = (done_q > BUSY_W'(0)) ? (BUSY_W + 2)'(done_q - BUSY_W'(1)) : '0;
        if (accept[ingress][vc]) begin
          done_next = ((waiting > done_start) ? waiting : done_start) + (BUSY_W + 2)'(accept_beats[ingress][vc]);
        end else begin
          done_next = done_start;
        end
      end

      always_ff @(posedge clk) begin
        if (!src_rst_n[ingress]) begin
          done_q <= '0;
        end else begin
          done_q <= (|done_next[BUSY_W+1:BUSY_W]) ? '1 : done_next[BUSY_W-1:0];
        end
      end

      // A grant registered to the stream may be accepted in this cycle, which the stream's
      // registers show only from the next one, so its beats count already.
      logic [NUM_EGRESS-1:0] granted_here;
      logic [BUSY_W+2:0]     busy_sum;

      for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_granted
        assign granted_here[egress] = granted[egress] && granted_src[egress] == PORT_W'(ingress)
            && granted_vc[egress] == 1'(vc);
      end

      always_comb begin
        busy_sum = (BUSY_W + 3)'(done_q);
        for (int egress = 0; egress < NUM_EGRESS; egress++) begin
          busy_sum += granted_here[egress] ? (BUSY_W + 3)'(granted_beats[egress]) : '0;
        end
      end

      assign stream_late[ingress][vc] = (queued_flat[ingress][vc] != '0 && front_late_q)
          || (queued_flat[ingress][vc] == QUEUE_W'(QUEUE_DEPTH) && second_late_q)
          || |(granted_here & ~granted_stored);
      assign stream_busy[ingress][vc] = (|busy_sum[BUSY_W+2:BUSY_W]) ? '1 : busy_sum[BUSY_W-1:0];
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
