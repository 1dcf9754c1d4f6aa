// Crossbar side of one ingress read stream: accept arbiter, queue of accepted TLPs and input register.
module cps_xbar_stream
  import cps_pkg::*;
#(
    parameter int ACC_TAIL = MAX_TLP_BEATS - 1,
    parameter int STREAM_WAIT = 8,
    parameter bit ANY_EGRESS = 1'b0,
    parameter int BACKLOG_W = 8,
    parameter int RESERVE_W = 8,
    parameter int DUE_AGE = 512,
    parameter int HOLD_CYCLES = 512
) (
    input logic clk,
    input logic rst_n,
    input logic src_rst_n,
    input logic src_rst_next_n, // the value src_rst_n takes at the next edge

    // GRANTS THAT NAME THIS STREAM
    input  logic [NUM_EGRESS-1:0]              gnt_req,
    input  logic [NUM_EGRESS-1:0][BEATS_W-1:0] gnt_beats,
    input  logic [NUM_EGRESS-1:0]              gnt_stored,
    input  logic [NUM_EGRESS-1:0]              head_elig,   // egresses with an eligible head here
    output logic [NUM_EGRESS-1:0]              acc_win,

    // EGRESS STATE OF THE NEXT CYCLE
    input logic [NUM_EGRESS-1:0][BACKLOG_W-1:0] egr_backlog,   // beats matched and not yet taken
    input logic [NUM_EGRESS-1:0]                egr_hungry,    // its buffer is low, a cycle old
    input logic [NUM_EGRESS-1:0][RESERVE_W-1:0] egr_reserved,  // beats matched or in its buffer, at least
    input logic [NUM_EGRESS-1:0]                egr_empty,     // nothing matched and its buffer free

    // BOUNDED WAIT
    output logic                  open,  // the queue can take a TLP
    output logic [NUM_EGRESS-1:0] due,   // the egress tracked for DUE_AGE cycles, one-hot
    output logic                  hold,  // only due egresses are taken

    // BUFFER READ STREAM
    cps_stream_if.fabric strm,

    // INPUT REGISTER
    output logic                    in_valid,
    output logic      [ PORT_W-1:0] in_egress,
    output cps_beat_t               in_beat,
    output cps_desc_t               in_desc,
    output logic                    in_desc_par,
    output logic                    in_abort,
    output logic      [BEAT_DW-1:0] in_lane_err,
    output logic                    in_desc_err,
    input  logic                    in_take,      // an egress moves the beat on
    input  logic                    in_cut,       // and ends the TLP with it, so the rest is discarded

    // PARITY ERROR INJECTION
    input  inject_kind_e inject_kind,
    output logic         inject_want,  // the offered sop beat can take the injection
    output logic         inject_take,  // and it enters
    input  logic         inject_fire   // it takes it if it enters
);

  localparam int HIGH_LANE = BEAT_DW - 1;

  localparam int QUEUE_DEPTH = 2;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int AGE_W = $clog2(DUE_AGE + HOLD_CYCLES + 1);

  // QUEUE OF ACCEPTED TLPS
  logic [   COUNT_W-1:0] queue_count;
  logic [    PORT_W-1:0] front_egress;
  logic [    PORT_W-1:0] second_egress;
  logic [   BEATS_W-1:0] second_beats;
  logic [   BEATS_W-1:0] front_left;  // beats of the front TLP not yet taken from the buffer
  logic                  front_started;
  logic                  front_single;  // the front TLP has one beat
  logic                  front_late;  // the front TLP was not stored at its grant
  logic                  second_late;

  // QUEUE STATE OF THE NEXT CYCLE
  logic [   COUNT_W-1:0] count_next;
  logic [   BEATS_W-1:0] left_next;
  logic                  started_next;
  logic                  single_next;
  logic                  late_next;

  // INPUT REGISTER STATE
  logic                  in_full;
  logic                  drop;  // discarding the rest of a cut TLP
  logic                  in_free;
  logic                  take;
  logic                  front_done;

  // ACCEPT RULES, decided a cycle ahead
  logic                  open_next;
  logic [ BACKLOG_W-1:0] stream_left;  // beats still to read in the next cycle
  logic                  short_left;  // the front moves and has at most STREAM_WAIT beats left
  logic [NUM_EGRESS-1:0] alone;  // no eligible head for any other egress
  logic [NUM_EGRESS-1:0] timely_next;
  logic [NUM_EGRESS-1:0] timely;  // the egress takes the TLP within a few beats of the stream's turn

  // BOUNDED WAIT
  logic [NUM_EGRESS-1:0] waiting;  // a grant was declined since the egress was last taken
  logic [NUM_EGRESS-1:0] waiting_next;
  logic                  track_valid;
  logic [NUM_EGRESS-1:0] track;  // the waiting egress whose age is counted, one-hot
  logic [NUM_EGRESS-1:0] track_next;
  logic [     AGE_W-1:0] track_age;
  logic                  track_due;
  logic                  track_end;

  // ACCEPT ARBITER
  logic [NUM_EGRESS-1:0] request;
  logic [NUM_EGRESS-1:0] request_due;
  logic [NUM_EGRESS-1:0] request_hungry;
  logic [NUM_EGRESS-1:0] pool;
  logic [NUM_EGRESS-1:0] pool_pick;
  logic                  accept;
  logic [    PORT_W-1:0] accept_egress;
  logic [   BEATS_W-1:0] accept_beats;
  logic                  accept_stored;

  // ACCEPT ARBITER
  // The rules are registered, so the grant registers, the rule registers and the round-robin
  // pointer are all that reach the ingress buffer's fetch through the accept. A due egress comes
  // first and needs no timeliness, and while the stream holds for one no other egress is taken.
  assign request = gnt_req & {NUM_EGRESS{open}} & (timely | due) & (hold ? due : '1);
  assign request_due = request & due;
  // Egresses whose buffers run low come next, so streams are not spent on egresses already well fed
  assign request_hungry = request & egr_hungry;
  assign pool = (|request_hungry) ? request_hungry : request;

  // The pointer passes the egress taken, also when that is a due one
  cps_rr_arbiter #(
      .WIDTH(NUM_EGRESS)
  ) u_accept_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(pool),
      .grant  (pool_pick),
      .take   (accept),
      .winner (acc_win),
      .stay   (1'b0),
      .pointer()
  );

  assign acc_win = (|request_due) ? request_due : pool_pick;

  assign accept  = |acc_win;

  always_comb begin
    accept_egress = '0;
    accept_beats  = '0;
    accept_stored = 1'b0;
    for (int e = 0; e < NUM_EGRESS; e++) begin
      if (acc_win[e]) begin
        accept_egress = PORT_W'(e);
        accept_beats  = gnt_beats[e];
        accept_stored = gnt_stored[e];
      end
    end
  end

  // QUEUE STATE OF THE NEXT CYCLE
  always_comb begin
    count_next   = queue_count + COUNT_W'(accept) - COUNT_W'(front_done);
    left_next    = front_left;
    started_next = front_started;
    single_next  = front_single;
    late_next    = front_late;
    if (front_done) begin
      started_next = 1'b0;
      if (queue_count == COUNT_W'(2)) begin
        left_next   = second_beats;
        single_next = second_beats == BEATS_W'(1);
        late_next   = second_late;
      end else begin
        left_next   = accept_beats;
        single_next = accept_beats == BEATS_W'(1);
        late_next   = !accept_stored;
      end
    end else begin
      if (accept && queue_count == '0) begin
        left_next   = accept_beats;
        single_next = accept_beats == BEATS_W'(1);
        late_next   = !accept_stored;
      end else if (take && front_left != '0) begin
        left_next = front_left - BEATS_W'(1);
      end
      if (in_take && in_beat.sop && !in_beat.eop) begin
        started_next = 1'b1;
      end
    end
    if (!rst_n || !src_rst_n) begin
      count_next = '0;
    end
  end

  // ACCEPT RULES
  // A front that was cut through at its grant may move slower than the link, so nothing is
  // accepted behind it. The egress would otherwise idle while it waits for the front's tail. A
  // one-beat front leaves the buffer in the cycle after its accept, so the next TLP is taken at once.
  assign open_next = src_rst_next_n && (count_next == '0 || (count_next == COUNT_W'(1) && !late_next
                     && (single_next || (started_next && left_next <= BEATS_W'(ACC_TAIL)))));

  // A stream takes a grant from an egress that will be free within a few beats of the stream's
  // turn, so the stream seldom waits. The egress may wait for the stream as long as what it has
  // matched and buffered keeps its link busy meanwhile. Where the ingress has credits for about
  // one VC1 TLP of a class, its VC1 stream takes any grant, because the partner sends the next
  // VC1 TLP only once this one has been read. An idle egress has no link to keep busy, so a
  // stream may accept ahead into it while its front has at most STREAM_WAIT beats left.
  assign stream_left = (count_next == '0) ? '0 : BACKLOG_W'(left_next);
  assign short_left = (started_next || single_next) && left_next <= BEATS_W'(STREAM_WAIT);

  // A stream with no eligible head for any other egress gives up nothing by waiting, so it takes
  // the grant of its one egress however long that egress is from free. It still needs the beats
  // that keep the egress's link busy meanwhile.
  always_comb begin
    for (int e = 0; e < NUM_EGRESS; e++) begin
      logic backlog_ok;
      logic reserve_ok;
      alone[e]       = head_elig[e] && (head_elig & ~(NUM_EGRESS'(1) << e)) == '0;
      backlog_ok     = egr_backlog[e] <= stream_left + BACKLOG_W'(STREAM_WAIT);
      reserve_ok     = RESERVE_W'(stream_left) <= egr_reserved[e] || (egr_empty[e] && short_left);
      timely_next[e] = ANY_EGRESS || ((backlog_ok || alone[e]) && reserve_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open   <= 1'b0;
      timely <= '0;
    end else begin
      open   <= open_next;
      timely <= timely_next;
    end
  end

  // BOUNDED WAIT
  // Every egress whose grant the stream has declined waits, and the stream counts the age of one
  // waiting egress at a time, taken in round-robin order. From DUE_AGE on the egress is due: its
  // grant comes first and needs no timeliness, and one that finds the queue closed makes the
  // stream hold, taking no other egress until the due one is taken. The turn of the egress ends
  // when it is taken, when it has no eligible head left here, or after HOLD_CYCLES more, so an
  // egress that has lost its credits cannot stall the stream's other traffic for long.
  assign track_due = track_valid && track_age >= AGE_W'(DUE_AGE);
  assign track_end = !track_valid || (track & waiting_next) == '0 || track_age == AGE_W'(DUE_AGE + HOLD_CYCLES - 1);
  assign due = track_due ? track : '0;
  assign waiting_next = (waiting | gnt_req) & ~acc_win & head_elig;

  cps_rr_arbiter #(
      .WIDTH(NUM_EGRESS)
  ) u_track_arbiter (
      .clk    (clk),
      .rst_n  (rst_n && src_rst_n),
      .request(waiting_next),
      .grant  (track_next),
      .take   (track_end && |waiting_next),
      .winner (track_next),
      .stay   (1'b0),
      .pointer()
  );

  always_ff @(posedge clk) begin
    if (!rst_n || !src_rst_n) begin
      waiting     <= '0;
      track_valid <= 1'b0;
      track       <= '0;
      track_age   <= '0;
      hold        <= 1'b0;
    end else begin
      waiting <= waiting_next;
      if (track_end) begin
        track_valid <= |waiting_next;
        track       <= track_next;
        track_age   <= '0;
      end else begin
        track_age <= track_age + AGE_W'(1);
      end
      if (track_end) begin
        hold <= 1'b0;
      end else if (|(gnt_req & due) && !open) begin
        hold <= 1'b1;
      end
    end
  end

  // BUFFER HANDSHAKE
  assign in_free = !in_full || in_take || drop;
  assign strm.ready = src_rst_n && in_free;
  assign take = strm.valid && strm.ready;
  assign front_done = take && strm.beat.eop;

  // QUEUE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n || !src_rst_n) begin
      queue_count   <= '0;
      front_left    <= '0;
      front_started <= 1'b0;
      front_single  <= 1'b0;
      front_late    <= 1'b0;
      second_late   <= 1'b0;
    end else begin
      queue_count   <= count_next;
      front_left    <= left_next;
      front_started <= started_next;
      front_single  <= single_next;
      front_late    <= late_next;
      if (accept && queue_count != '0) begin
        second_late <= !accept_stored;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_egress  <= '0;
      second_egress <= '0;
      second_beats  <= '0;
    end else begin
      if (front_done) begin
        front_egress <= (queue_count == COUNT_W'(2)) ? second_egress : accept_egress;
      end else if (accept && queue_count == '0) begin
        front_egress <= accept_egress;
      end
      if (accept && queue_count != '0) begin
        second_egress <= accept_egress;
        second_beats  <= accept_beats;
      end
    end
  end

  // INPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n || !src_rst_n) begin
      in_full <= 1'b0;
      drop    <= 1'b0;
    end else begin
      if (take) begin
        in_full <= 1'b1;
      end else if (in_free) begin
        in_full <= 1'b0;
      end
      if (in_take && in_cut) begin
        drop <= 1'b1;
      end else if (drop && in_full && in_beat.eop) begin
        drop <= 1'b0;
      end
    end
  end

  // INJECTION
  // The beat is changed as it enters the input register, so the mux stage check finds it.
  // The second beat of a TLP that took a later-beat injection is changed one take later.
  logic inject_late;  // the next beat taken gets its lane 0 parity inverted
  logic inject_fit;
  logic [BEAT_DW-1:0] take_hdr_mask;
  cps_beat_t take_beat;
  logic take_desc_par;

  assign take_hdr_mask = header_lanes(strm.desc.hdr4);

  assign inject_fit = inject_fits(inject_kind, strm.beat.dwen, take_hdr_mask, strm.desc.beats);

  assign inject_want = strm.valid && strm.beat.sop && !strm.abort && inject_fit;
  assign inject_take = take;

  always_ff @(posedge clk) begin
    if (!rst_n || !src_rst_n) begin
      inject_late <= 1'b0;
    end else if (take) begin
      inject_late <= inject_fire && inject_kind == INJECT_LATE;
    end
  end

  always_comb begin
    take_beat     = strm.beat;
    take_desc_par = strm.desc_par;
    if (inject_fire && inject_kind == INJECT_HDR) begin
      take_desc_par = !strm.desc_par;
    end
    if (inject_fire && inject_kind == INJECT_PAY0) begin
      take_beat.par[HIGH_LANE] = !strm.beat.par[HIGH_LANE];
    end
    if (inject_late && !strm.beat.sop) begin
      take_beat.par[0] = !strm.beat.par[0];
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_beat     <= take_beat;
      in_desc     <= strm.desc;
      in_desc_par <= take_desc_par;
      in_abort    <= strm.abort;
      in_egress   <= front_egress;
    end
  end

  assign in_valid = in_full && !drop;

  // PARITY CHECK
  assign in_lane_err = lane_errors(in_beat.data, in_beat.par, in_beat.dwen);

  assign in_desc_err = in_desc_par != ^in_desc;

endmodule
