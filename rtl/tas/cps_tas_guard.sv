// Guard band of one egress: tells for every candidate whether it may start now.
module cps_tas_guard
  import cps_pkg::*;
  import cps_tas_pkg::*;
#(
    parameter int EGRESS = 0,
    parameter int GRANT_TO_PINS = 6,  // cycles from the grant decision to the first beat at the pins
    parameter int CROSS_AGE_NS = 2,  // the ingress slot inputs are a cycle older than this guard's own
    localparam int DELAY_NS = guard_delay_ns(GRANT_TO_PINS)
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] now_ns,  // ptp_time_ns through one register

    // CONFIGURATION
    input logic              enable,
    input logic [RATE_W-1:0] rate,    // bytes per ns, unsigned 8.8
    input logic [ REM_W-1:0] window,  // ns before a slot in which only stored TLPs start
    input logic              vc1_en,

    // LOOK-AHEAD
    input prot_slot_t               slot      [2],
    input logic       [ TIME_W-1:0] horizon_ns,
    input logic       [NAMED_W-1:0] named,

    // PROTECTED SLOTS NAMING EACH INGRESS, over all egresses
    output ahead_t        ahead,
    input  ingress_slot_t ingress_slot[NUM_PORTS],

    // WHAT IS AHEAD, in bytes of link time from the guard time, this cycle
    input logic [BACKLOG_BYTES_W-1:0] egress_ahead,                      // until the link is free, grant in flight aside
    input logic [         NEED_W-1:0] flight_bytes,                      // link time of the grant in flight, or 0
    input logic [         NEED_W-1:0] flight_start,                      // earliest start of the grant in flight
    input logic                       stream_late [NUM_EGRESS][NUM_VC],  // a TLP not stored at its grant

    // CANDIDATES
    input  logic [        2:0] cand_tc    [NUM_EGRESS][NUM_VC][NUM_CLS],
    input  logic [BEATS_W-1:0] cand_beats [NUM_EGRESS][NUM_VC][NUM_CLS],
    input  logic               cand_stored[NUM_EGRESS][NUM_VC][NUM_CLS],
    input  logic [ BUSY_W-1:0] stream_busy[NUM_EGRESS][NUM_VC],           // cycles until the stream is free
    output logic [ NEED_W-1:0] cand_start [NUM_EGRESS][NUM_VC][NUM_CLS],  // earliest start on its stream
    output logic               gate       [NUM_EGRESS][NUM_VC][NUM_CLS],

    // COVERING SLOT, a cycle ahead of the gates
    output logic                 slot_now,
    output logic [NUM_PORTS-1:0] slot_now_ingress,
    output logic [ BITMAP_W-1:0] slot_now_tc
);

  localparam int HALF_W = TIME_W / 2;
  localparam int PRODUCT_W = REM_W + RATE_W;
  localparam int BYTES_W = PRODUCT_W - RATE_FRAC;

  // STAGE 1: GUARD TIME
  // The guard time is an upper bound of the first beat's time at the pins, and at most 1.5 ns
  // above it, so a slot counts as over only from 2 ns after its end.
  logic [TIME_W-1:0] base_q;
  logic [TIME_W-1:0] base_early_q;
  logic [HALF_W-1:0] base_high_inc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q          <= '0;
      base_early_q    <= '0;
      base_high_inc_q <= '0;
    end else begin
      base_q          <= now_ns + TIME_W'(DELAY_NS);
      base_early_q    <= now_ns + TIME_W'(DELAY_NS - 2);
      base_high_inc_q <= now_ns[TIME_W-1:HALF_W] + HALF_W'(1);
    end
  end

  // STAGE 2: DISTANCES OF THE SLOT STARTS AND THE HORIZON
  // Each distance is kept as its low half with flags, and saturated in the next stage.
  typedef struct packed {
    logic              after;  // the time is after the guard time
    logic [HALF_W-1:0] low;    // low half of the difference
    logic              close;  // the difference is below 2^32
  } distance_t;

  function automatic distance_t distance_of(input logic [TIME_W-1:0] point, input logic [TIME_W-1:0] base,
                                            input logic [HALF_W-1:0] base_high_inc);
    distance_t result;
    logic      borrow;
    {borrow, result.low} = {1'b0, point[HALF_W-1:0]} - {1'b0, base[HALF_W-1:0]};
    result.after = point > base;
    result.close = point[TIME_W-1:HALF_W] == base[TIME_W-1:HALF_W]
               || (point[TIME_W-1:HALF_W] == base_high_inc && borrow);
    return result;
  endfunction

  function automatic logic [REM_W-1:0] remaining(input distance_t distance);
    if (!distance.after) begin
      return '0;
    end
    if (!distance.close || |distance.low[HALF_W-1:REM_W]) begin
      return '1;
    end
    return distance.low[REM_W-1:0];
  endfunction

  distance_t                s2_start_q   [2];
  distance_t                s2_end_q     [2];
  distance_t                s2_horizon_q;
  logic      [         1:0] s2_valid_q;
  logic      [         1:0] s2_over_q;
  logic      [BITMAP_W-1:0] s2_ingress_q [2];
  logic      [BITMAP_W-1:0] s2_tc_q      [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= '0;
      s2_over_q  <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        s2_valid_q[index] <= slot[index].valid;
        s2_over_q[index]  <= base_early_q >= slot[index].end_ns;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      s2_start_q[index]   <= distance_of(slot[index].start_ns, base_q, base_high_inc_q);
      s2_end_q[index]     <= distance_of(slot[index].end_ns, base_q, base_high_inc_q);
      s2_ingress_q[index] <= slot[index].ingress;
      s2_tc_q[index]      <= slot[index].tc;
    end
    s2_horizon_q <= distance_of(horizon_ns, base_q, base_high_inc_q);
  end

  // STAGE 3: CURRENT AND NEXT SLOT, LIMITS
  // The limit of a candidate is the start of the next slot, or for one that the next slot admits,
  // the start of the slot after it. A slot not in the look-ahead starts at the horizon or later.
  logic [REM_W-1:0] start_rem[2];
  logic [REM_W-1:0] horizon_rem;
  logic [1:0] ahead_slot;
  logic [1:0] current_slot;
  logic next_valid;
  logic [NUM_PORTS-1:0] next_ingress;
  logic [BITMAP_W-1:0] next_tc;
  logic cur_valid;
  logic [REM_W-1:0] cur_end_rem;  // to the end of the last slot that covers the guard time
  logic [NUM_PORTS-1:0] cur_ingress;
  logic [BITMAP_W-1:0] cur_tc;
  logic [REM_W-1:0] limit[2];  // 0: next slot, 1: after the next slot

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      start_rem[index]    = remaining(s2_start_q[index]);
      ahead_slot[index]   = s2_valid_q[index] && s2_start_q[index].after;
      current_slot[index] = s2_valid_q[index] && !s2_start_q[index].after && !s2_over_q[index];
    end
    horizon_rem = remaining(s2_horizon_q);

    next_valid = ahead_slot[0] || ahead_slot[1];
    next_ingress = ahead_slot[0] ? s2_ingress_q[0][NUM_PORTS-1:0] : s2_ingress_q[1][NUM_PORTS-1:0];
    next_tc = ahead_slot[0] ? s2_tc_q[0] : s2_tc_q[1];
    // Near the end of one slot and the start of the next both count, and a candidate must be
    // admitted by both
    cur_valid = current_slot[0] || current_slot[1];
    cur_end_rem = current_slot[1] ? remaining(s2_end_q[1]) : remaining(s2_end_q[0]);
    cur_ingress  = (current_slot[0] ? s2_ingress_q[0][NUM_PORTS-1:0] : '1)
                 & (current_slot[1] ? s2_ingress_q[1][NUM_PORTS-1:0] : '1);
    cur_tc = (current_slot[0] ? s2_tc_q[0] : '1) & (current_slot[1] ? s2_tc_q[1] : '1);

    limit[0] = ahead_slot[0] ? start_rem[0] : ahead_slot[1] ? start_rem[1] : horizon_rem;
    limit[1] = (ahead_slot[0] && s2_valid_q[1]) ? start_rem[1] : horizon_rem;
  end

  logic [    REM_W-1:0]               s3_limit_q        [2];
  logic                               s3_next_q;
  logic [NUM_PORTS-1:0]               s3_next_ingress_q;
  logic [ BITMAP_W-1:0]               s3_next_tc_q;
  logic                               s3_cur_q;
  logic [    REM_W-1:0]               s3_cur_end_q;
  logic [NUM_PORTS-1:0]               s3_cur_ingress_q;
  logic [ BITMAP_W-1:0]               s3_cur_tc_q;
  logic [          1:0]               ahead_valid_q;
  logic [          1:0][BITMAP_W-1:0] ahead_ingress_q;
  logic [          1:0][   REM_W-1:0] ahead_rem_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_next_q     <= 1'b0;
      s3_cur_q      <= 1'b0;
      ahead_valid_q <= '0;
    end else begin
      s3_next_q     <= next_valid;
      s3_cur_q      <= cur_valid;
      ahead_valid_q <= enable ? ahead_slot : '0;
    end
  end

  always_ff @(posedge clk) begin
    s3_limit_q[0]     <= limit[0];
    s3_limit_q[1]     <= limit[1];
    s3_next_ingress_q <= next_ingress;
    s3_next_tc_q      <= next_tc;
    s3_cur_ingress_q  <= cur_ingress;
    s3_cur_end_q      <= cur_end_rem;
    s3_cur_tc_q       <= cur_tc;
    ahead_rem_q       <= {start_rem[1], start_rem[0]};
    ahead_ingress_q   <= {s2_ingress_q[1], s2_ingress_q[0]};
  end

  assign ahead.valid   = ahead_valid_q;
  assign ahead.ingress = ahead_ingress_q;
  assign ahead.rem     = ahead_rem_q;

  // STAGE 4: ALLOWANCE IN BYTES
  // A product by the 8.8 rate is kept as two partial products, by its whole and by its fraction
  // bits, and the next stage adds them. The sum equals the full product shifted down.
  typedef struct packed {
    logic [BYTES_W-1:0] whole;
    logic [REM_W-1:0]   fraction;
  } partial_t;

  function automatic partial_t partial_of(input logic [REM_W-1:0] time_ns,
                                          input logic [RATE_W-1:0] bytes_per_ns);
    partial_t result;
    result.whole = BYTES_W'(time_ns) * BYTES_W'(bytes_per_ns[RATE_W-1:RATE_FRAC]);
    result.fraction = REM_W'(((REM_W + RATE_FRAC)'(time_ns) * (REM_W + RATE_FRAC)'(bytes_per_ns[RATE_FRAC-1:0]))
        >> RATE_FRAC);
    return result;
  endfunction

  function automatic logic [BYTES_W-1:0] sum_of(input partial_t partial);
    return partial.whole + BYTES_W'(partial.fraction);
  endfunction

  partial_t                 s4_bytes_q        [2];
  logic     [          1:0] s4_window_ok_q;
  logic                     s4_next_q;
  logic     [NUM_PORTS-1:0] s4_next_ingress_q;
  logic     [ BITMAP_W-1:0] s4_next_tc_q;
  logic                     s4_cur_q;
  partial_t                 s4_cur_bytes_q;
  logic     [NUM_PORTS-1:0] s4_cur_ingress_q;
  logic     [ BITMAP_W-1:0] s4_cur_tc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_next_q <= 1'b0;
      s4_cur_q  <= 1'b0;
    end else begin
      s4_next_q <= s3_next_q;
      s4_cur_q  <= s3_cur_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      s4_bytes_q[index] <= partial_of(s3_limit_q[index], rate);
      s4_window_ok_q[index] <= s3_limit_q[index] >= window;
    end
    s4_next_ingress_q <= s3_next_ingress_q;
    s4_next_tc_q      <= s3_next_tc_q;
    s4_cur_ingress_q  <= s3_cur_ingress_q;
    s4_cur_bytes_q    <= partial_of(s3_cur_end_q, rate);
    s4_cur_tc_q       <= s3_cur_tc_q;
  end

  assign slot_now         = s4_cur_q;
  assign slot_now_ingress = s4_cur_ingress_q;
  assign slot_now_tc      = s4_cur_tc_q;

  // STAGE 5: ALLOWANCE LESS THE LINK OVERHEAD, CLIPPED
  logic [NEED_W-1:0] s5_allow_q[2];
  logic [NUM_PORTS-1:0] s5_cross_ok_q;
  logic [1:0] s5_window_ok_q;
  logic s5_next_q;
  logic [NUM_PORTS-1:0] s5_next_ingress_q;
  logic [BITMAP_W-1:0] s5_next_tc_q;
  logic s5_cur_q;
  logic [NEED_W-1:0] s5_cur_left_q;  // bytes the link moves before the covering slot ends
  logic [NUM_PORTS-1:0] s5_cur_ingress_q;
  logic [BITMAP_W-1:0] s5_cur_tc_q;

  function automatic logic [NEED_W-1:0] allowance_of(input logic [BYTES_W-1:0] bytes);
    logic [BYTES_W-1:0] payload;
    payload = bytes - BYTES_W'(TLP_OVERHEAD_BYTES);
    if (bytes < BYTES_W'(TLP_OVERHEAD_BYTES)) begin
      return '0;
    end
    if (|payload[BYTES_W-1:NEED_W]) begin
      return '1;
    end
    return payload[NEED_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_next_q     <= 1'b0;
      s5_cur_q      <= 1'b0;
      s5_cross_ok_q <= '0;
    end else begin
      s5_next_q <= s4_next_q;
      s5_cur_q  <= s4_cur_q;
      for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
        logic [REM_W-1:0] other;
        logic [REM_W+1:0] need;
        other = (ingress_slot[ingress].first_egress == SELECT_W'(EGRESS)) ? ingress_slot[ingress].second
                                                                           : ingress_slot[ingress].first;
        need = (REM_W + 2)'(window) + (REM_W + 2)'({stream_busy[ingress][1], 1'b0}) + (REM_W + 2)'(CROSS_AGE_NS);
        s5_cross_ok_q[ingress] <= (REM_W + 2)'(other) >= need;
      end
    end
  end

  logic [BYTES_W-1:0] s4_allow_bytes[2];
  logic [BYTES_W-1:0] s4_cur_left_bytes;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      s4_allow_bytes[index] = sum_of(s4_bytes_q[index]);
    end
    s4_cur_left_bytes = sum_of(s4_cur_bytes_q);
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      s5_allow_q[index] <= allowance_of(s4_allow_bytes[index]);
    end
    s5_window_ok_q    <= s4_window_ok_q;
    s5_next_ingress_q <= s4_next_ingress_q;
    s5_next_tc_q      <= s4_next_tc_q;
    s5_cur_ingress_q  <= s4_cur_ingress_q;
    s5_cur_left_q     <= (|s4_cur_left_bytes[BYTES_W-1:NEED_W]) ? '1 : s4_cur_left_bytes[NEED_W-1:0];
    s5_cur_tc_q       <= s4_cur_tc_q;
  end

  // GUARD WINDOW AT THE LINK RATE
  // Two stages, as for the allowances
  partial_t           window_partial_q;
  logic [BYTES_W-1:0] window_product;  // bytes
  logic [ NEED_W-1:0] window_bytes_q;

  assign window_product = sum_of(window_partial_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_partial_q <= '0;
      window_bytes_q   <= '0;
    end else begin
      window_partial_q <= partial_of(window, rate);
      window_bytes_q   <= (|window_product[BYTES_W-1:NEED_W]) ? '1 : window_product[NEED_W-1:0];
    end
  end

  // LIMITS LESS WHAT IS AHEAD ON THE EGRESS
  // The grant in flight ends after the egress's own bound or after its stream's start, whichever
  // is later, so each limit is taken less both and the candidate is compared with its own bytes
  // plus the flight's. A negative difference admits nothing.
  localparam int SIGNED_W = NEED_W + 2;

  function automatic logic [SIGNED_W-1:0] less(input logic [NEED_W-1:0] bytes, input logic [NEED_W-1:0] taken);
    return SIGNED_W'(bytes) - SIGNED_W'(taken);
  endfunction

  function automatic logic fits_in(input logic [NEED_W:0] bytes, input logic [SIGNED_W-1:0] room);
    return !room[SIGNED_W-1] && SIGNED_W'(bytes) <= room;
  endfunction

  logic [SIGNED_W-1:0] room_base  [2];
  logic [SIGNED_W-1:0] room_flight[2];
  logic [SIGNED_W-1:0] cur_base;
  logic [SIGNED_W-1:0] cur_flight;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      room_base[index]   = less(s5_allow_q[index], NEED_W'(egress_ahead));
      room_flight[index] = less(s5_allow_q[index], flight_start);
    end
    cur_base   = less(s5_cur_left_q, NEED_W'(egress_ahead));
    cur_flight = less(s5_cur_left_q, flight_start);
  end

  // STREAM TERMS
  // A busy cycle counts as a whole beat, which is never less than the link moves in a cycle. A
  // stream that holds a TLP not stored at its grant may need the whole window for it.
  logic [NEED_W-1:0] busy_bytes[NUM_EGRESS][NUM_VC];

  for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_busy
    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
      assign busy_bytes[ingress][vc] = NEED_W'(stream_busy[ingress][vc]) * NEED_W'(BEAT_BYTES);
    end
  end
  // GATES, from the candidates of this cycle
  for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_ingress
    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
      for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
        logic              named_pair;
        logic              admit_cur;
        logic              admit_next;
        logic              limit_index;
        logic              late;
        logic [NEED_W:0]   own_bytes;
        logic [NEED_W:0]   with_flight;
        logic [NEED_W+1:0] with_stream;
        logic [NEED_W+1:0] with_window;
        logic              stream_fits;
        logic              egress_fits;
        logic              fits;
        logic              slot_ok;
        logic              cross_ok;

        assign late = stream_late[ingress][vc];
        assign own_bytes = (NEED_W + 1)'(cand_beats[ingress][vc][cls]) * (NEED_W + 1)'(BEAT_BYTES);
        assign with_flight = own_bytes + (NEED_W + 1)'(flight_bytes);
        assign with_stream = (NEED_W + 2)'(own_bytes) + (NEED_W + 2)'(busy_bytes[ingress][vc]);
        assign with_window = (NEED_W + 2)'(own_bytes) + (NEED_W + 2)'(window_bytes_q);

        // Start on its own stream, for the bound of the grant in flight once it wins
        assign cand_start[ingress][vc][cls] = ((late || !cand_stored[ingress][vc][cls])
            && window_bytes_q > busy_bytes[ingress][vc]) ? window_bytes_q : busy_bytes[ingress][vc];

        if (ingress < NUM_PORTS) begin : g_port
          logic [2:0] tc;
          logic       link_vc1;
          logic       cur_fits;

          assign tc = cand_tc[ingress][vc][cls];
          assign link_vc1 = vc == 1 && vc1_en;
          assign named_pair = link_vc1 && named[ingress*NUM_TC+int'(tc)];
          assign admit_next = link_vc1 && s5_next_q && s5_next_ingress_q[ingress] && s5_next_tc_q[tc];
          assign cross_ok = !link_vc1 || s5_cross_ok_q[ingress];

          // An admitted TLP that could not reach the link before the slot ends waits for its next
          // slot, so VC1 departs inside its slots even behind a backlog
          assign cur_fits = busy_bytes[ingress][vc] < s5_cur_left_q && (!late || window_bytes_q < s5_cur_left_q)
              && fits_in((NEED_W + 1)'(flight_bytes) + (NEED_W + 1)'(1), cur_base)
              && fits_in((NEED_W + 1)'(flight_bytes) + (NEED_W + 1)'(1), cur_flight);
          assign admit_cur = link_vc1 && s5_cur_ingress_q[ingress] && s5_cur_tc_q[tc] && cur_fits;
        end else begin : g_local
          assign named_pair = 1'b0;
          assign admit_cur  = 1'b0;
          assign admit_next = 1'b0;
          assign cross_ok   = 1'b1;
        end

        assign limit_index = admit_next;
        assign stream_fits = with_stream <= (NEED_W + 2)'(s5_allow_q[limit_index])
            && (!late || with_window <= (NEED_W + 2)'(s5_allow_q[limit_index]));
        assign egress_fits = fits_in(with_flight, room_base[limit_index])
            && fits_in(with_flight, room_flight[limit_index]);
        assign fits = stream_fits && egress_fits && (cand_stored[ingress][vc][cls] || s5_window_ok_q[limit_index]);
        assign slot_ok = s5_cur_q ? admit_cur : !named_pair;
        assign gate[ingress][vc][cls] = !enable || (slot_ok && fits && cross_ok);
      end
    end
  end

endmodule
