// Unit test of cps_ord: buffer, scheduler, crossbar and egress credits played around one ingress port.
module tb;
  import cps_pkg::*;

  localparam int PORT = 0;
  localparam int NUM_IDS = 3;
  localparam int MAX_DRAIN = 4000;
  localparam int MAX_LEN_DW = 40;
  localparam int ENTRIES[NUM_VC] = '{HEAD_ENTRIES_VC0, HEAD_ENTRIES_VC1};
  localparam logic [NUM_TC-1:0] TC_VC1 = 8'hE0;  // TCs 5 to 7 on VC1

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DESIGN UNDER TEST
  cps_voq_if voq ();
  cps_credit_if credit[NUM_EGRESS] ();
  cps_route_if route ();
  cps_cand_if cand ();
  cps_admit_if adm[NUM_PORTS] ();

  cps_ord #(
      .PORT(PORT)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .voq  (voq),
      .crd  (credit),
      .adm  (adm),
      .route(route),
      .cand (cand)
  );

  // SCHEDULES: TCs admitted on VC1 per egress, and TCs whose candidate the guard band holds
  logic [NUM_TC-1:0] admit_tc[NUM_PORTS];
  logic [NUM_TC-1:0] refuse_tc[NUM_PORTS];
  bit sched_random = 1'b0;  // redraw both masks now and then

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_sched
    always_comb begin
      adm[e].admit = '0;
      adm[e].refuse = '0;
      adm[e].admit[PORT] = admit_tc[e];
      for (int c = 0; c < NUM_CLS; c++) begin
        adm[e].refuse[PORT][c] = cand.elig[e][1][c] && refuse_tc[e][cand.desc[e][1][c].tc];
      end
    end
  end

  logic [NUM_VC-1:0][NUM_CLS-1:0]             crd_hdr [NUM_EGRESS];
  logic [NUM_VC-1:0][NUM_CLS-1:0][DCRD_W-1:0] crd_data[NUM_EGRESS];

  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_credit
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
        assign credit[e].hdr_avail[v][c] = crd_hdr[e][v][c] ? '1 : '0;
      end
    end
    assign credit[e].data_avail = crd_data[e];
  end

  // TLP RECORDS, by unique number
  cps_desc_t tlp_desc[int];
  bit tlp_killed[int];
  int next_uid = 1;

  // BUFFER: entries, class queues (per TC on VC1) and the broadcast queue per store VC
  int entry_uid[NUM_VC][HEAD_ENTRIES_VC0];
  int free_list[NUM_VC][$];
  int vq[NUM_VC][NUM_EGRESS][NUM_CLS][NUM_TC][$];  // entries in order, VC0 in lane 0
  int bq[NUM_VC][$];
  logic [NUM_EGRESS-1:0] bq_pending[NUM_VC];  // copies of the head broadcast still to send
  logic [NUM_EGRESS-1:0] bq_targets[NUM_VC][HEAD_ENTRIES_VC0];  // downstream ports each broadcast goes to
  int bq_enqueued[NUM_VC];  // broadcasts linked and retired so far
  int bq_retired[NUM_VC];
  int tlp_bstamp[int];  // broadcasts linked before the TLP
  bit shown_killed[NUM_VC][NUM_EGRESS][NUM_CLS][NUM_TC];  // head killed as driven last cycle
  int tc_pool[$];  // TCs of VC1 traffic, all mapped to VC1

  // REFERENCE: every queued TLP per egress and store VC in arrival order
  int ref_list[NUM_EGRESS][NUM_VC][$];

  // EGRESS CREDITS, per egress, link VC and class
  int hdr_limit[NUM_EGRESS][NUM_VC][NUM_CLS];
  int data_limit[NUM_EGRESS][NUM_VC][NUM_CLS];
  int hdr_free[NUM_EGRESS][NUM_VC][NUM_CLS];
  int data_free[NUM_EGRESS][NUM_VC][NUM_CLS];
  int ret_delay[$];  // credits on their way back, one TLP each: cycle due, egress, VC, class, data
  int ret_egress[$];
  int ret_vc[$];
  int ret_cls[$];
  int ret_data[$];
  bit withhold_req;  // partners return no non-posted or completion credit
  int hold_read = -1;  // egress that shows no non-posted header credit
  logic [NUM_EGRESS-1:0] hold_posted = '0;  // egresses that show no posted header credit
  logic [NUM_CLS-1:0] shown_hdr[4][NUM_EGRESS][NUM_VC];  // credits shown in the last four cycles
  int shown_data[4][NUM_EGRESS][NUM_VC][NUM_CLS];

  // SCHEDULER AND CROSSBAR
  bit gnt_valid[NUM_EGRESS];
  int gnt_vc[NUM_EGRESS];
  int gnt_link[NUM_EGRESS];
  int gnt_cls[NUM_EGRESS];
  bit gnt_bcast[NUM_EGRESS];
  int gnt_dcrd[NUM_EGRESS];
  int gnt_tc[NUM_EGRESS];

  // OFFERS OF LAST CYCLE, to check that an eligible offer keeps its descriptor in the next cycle
  bit deq_shown[3][NUM_EGRESS][NUM_CLS];  // VC1 pops driven in the last three cycles
  logic [NUM_TC-1:0] admit_hist[3][NUM_PORTS];
  bit offer_elig[NUM_EGRESS][NUM_CLS];
  cps_desc_t offer_desc[NUM_EGRESS][NUM_CLS];
  bit offer_popped[NUM_EGRESS][NUM_CLS];  // its queue was popped in that cycle
  int offer_pops = 0;  // eligible offers whose egress and class were popped
  int vc1_dispatch[NUM_TC];

  // STIMULUS CONTROL
  int cycle = 0;
  int arrive_pct = 40;
  int kill_pct = 2;
  int bcast_pct = 4;
  int idle_pct = 10;  // cycles in which an egress may not grant
  int script_egress[$];  // TLPs to enqueue on store VC 0 in this order, -1 a broadcast
  int script1_egress[$];  // posted writes to enqueue on store VC 1 in this order, with TC and length
  int script1_tc[$];
  int script1_len[$];
  int accept_pct = 85;
  int return_pct = 30;
  int egress_pool[$];  // egresses that traffic goes to
  bit arrivals_on = 1'b1;
  int force_cls = -1;  // -1 any class, else only this class and egress force_egress
  int force_egress = 1;
  int empty_pct = 20;  // broadcasts that no downstream port is up for
  int partial_pct = 50;  // broadcasts for some downstream ports only

  // SELF POP HOLD: requested by the stimulus, driven by the cycle process
  bit hold_want[NUM_VC];
  bit hold_drive[NUM_VC];
  int hold_age[NUM_VC];  // cycles the hold has been driven before this one
  int hold_pct = 0;  // random holds in random traffic
  int hold_left[NUM_VC];
  int hold_checks = 0;

  // COUNTS
  int errors = 0;
  int sent = 0;
  int killed_pops = 0;
  int bcast_copies = 0;
  int ido_passes = 0;
  int tc_passes = 0;
  int ro_passes = 0;
  int held_checks = 0;
  int bcast_drops = 0;
  int partial_bcasts = 0;

  // POSTED HEADS HELD ELIGIBLE
  // A posted head that ordering, credits and dispatches have left alone for a
  // few cycles must be shown eligible. The window covers the two cycles of
  // registered credits and the cycle of lag behind a broadcast copy. Only
  // downstream egresses are checked, because the unit holds a posted TLP to
  // the upstream port or the local sink until the broadcasts ahead of it have
  // retired, which the reference does not model.
  localparam int HELD_CYCLES = 5;
  int held_uid[NUM_VC][NUM_EGRESS];
  int held_for[NUM_VC][NUM_EGRESS];
  bit held_touched[NUM_VC][NUM_EGRESS];  // P or broadcast dispatch to the egress last cycle

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // STIMULUS HELPERS
  function automatic int queued_total();
    int n = 0;
    for (int v = 0; v < NUM_VC; v++) begin
      n += bq[v].size();
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          for (int t = 0; t < NUM_TC; t++) n += vq[v][e][c][t].size();
        end
      end
    end
    return n;
  endfunction

  function automatic int lane_of(int v, cps_desc_t d);
    return v == 0 ? 0 : int'(d.tc);
  endfunction

  // VC on the egress link: the partner counts a TC that TC_VC1 maps to VC1 there when the egress
  // has VC1 enabled, whichever store the TLP came from. The local sink has no VC1.
  function automatic int link_of(int e, cps_desc_t d);
    return (e < NUM_PORTS && route.vc1_en[e % NUM_PORTS] && TC_VC1[d.tc]) ? 1 : 0;
  endfunction

  function automatic int queued_posted();
    int n = 0;
    for (int v = 0; v < NUM_VC; v++) begin
      n += bq[v].size();
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int t = 0; t < NUM_TC; t++) n += vq[v][e][CLS_P][t].size();
      end
    end
    return n;
  endfunction

  function automatic cps_desc_t make_desc(int egress, int vc, int cls, bit bcast);
    cps_desc_t d;
    d = '0;
    d.egress = PORT_W'(egress);
    d.vc = vc[0];
    d.cls = cls_e'(cls);
    d.len_dw = (cls == int'(CLS_NP)) ? LEN_W'(0) : LEN_W'($urandom_range(0, MAX_LEN_DW));
    d.data_credits = data_credits_of(d.len_dw);
    d.beats = beats_of(1'b0, d.len_dw, 1'b0);
    d.ro = cls == int'(CLS_CPL) && $urandom_range(0, 3) == 0;
    d.ido = cls != int'(CLS_P) && $urandom_range(0, 2) == 0;
    d.id = 16'($urandom_range(0, NUM_IDS - 1));
    d.bcast = bcast;
    d.tc = vc == 1 ? TC_W'(tc_pool[$urandom_range(0, tc_pool.size() - 1)]) : TC_W'($urandom_range(0, NUM_TC - 1));
    if (bcast) begin
      d.egress = '0;
      d.cls = CLS_P;
      d.ro = 1'b0;
      d.ido = 1'b0;
    end
    return d;
  endfunction

  // BROADCAST TARGETS
  // A broadcast goes to the downstream ports reported up in its route stage, which may be any of
  // them or none.
  function automatic logic [NUM_EGRESS-1:0] random_targets();
    logic [NUM_EGRESS-1:0] m;
    if ($urandom_range(0, 99) < empty_pct) return '0;
    if ($urandom_range(0, 99) >= partial_pct) return bcast_mask();
    m = NUM_EGRESS'($urandom) & bcast_mask();
    if (m != bcast_mask() && m != '0) partial_bcasts++;
    return m;
  endfunction

  function automatic void link_bcast(int v, int ent, int uid, logic [NUM_EGRESS-1:0] targets);
    bq_targets[v][ent] = targets;
    if (bq[v].size() == 0) bq_pending[v] = targets;
    bq[v].push_back(ent);
    bq_enqueued[v]++;
    for (int f = 1; f < NUM_PORTS; f++) begin
      if (targets[f]) ref_list[f][v].push_back(uid);
    end
  endfunction

  // The head broadcast retires, and the next one shows its own targets
  function automatic void retire_bcast(int v);
    free_list[v].push_back(bq[v].pop_front());
    bq_retired[v]++;
    if (bq[v].size() > 0) bq_pending[v] = bq_targets[v][bq[v][0]];
  endfunction

  // REFERENCE ORDERING CHECK of TLP uid leaving for egress e, store VC v
  function automatic void ref_leave(int uid, int e, int v);
    int pos = -1;
    cps_desc_t x;
    x = tlp_desc[uid];
    foreach (ref_list[e][v][k]) begin
      if (ref_list[e][v][k] == uid) begin
        pos = k;
        break;
      end
    end
    if (pos < 0) begin
      fail($sformatf("TLP %0d left for egress %0d but was not queued there", uid, e));
      return;
    end
    if (!tlp_killed[uid]) begin
      for (int k = 0; k < pos; k++) begin
        cps_desc_t y;
        int yu;
        yu = ref_list[e][v][k];
        y  = tlp_desc[yu];
        if (tlp_killed[yu]) continue;
        // VC1 keeps order within a TC only
        if (v == 1 && x.tc != y.tc) begin
          if (x.cls == CLS_P && y.cls == CLS_P && !x.bcast && !y.bcast) tc_passes++;
          continue;
        end
        if (x.cls == CLS_P && y.cls == CLS_P) begin
          fail($sformatf("posted TLP %0d passed posted TLP %0d to egress %0d", uid, yu, e));
        end else if (x.cls == CLS_NP && y.cls == CLS_P) begin
          if (x.ido && x.id != y.id) ido_passes++;
          else fail($sformatf("request %0d passed posted TLP %0d to egress %0d", uid, yu, e));
        end else if (x.cls == CLS_CPL && y.cls == CLS_P) begin
          if (x.ro) ro_passes++;
          else if (x.ido && x.id != y.id) ido_passes++;
          else fail($sformatf("completion %0d passed posted TLP %0d to egress %0d", uid, yu, e));
        end else if (x.cls == CLS_CPL && y.cls == CLS_CPL && x.id == y.id) begin
          fail($sformatf("completion %0d passed completion %0d of the same ID", uid, yu));
        end
      end
    end
    ref_list[e][v].delete(pos);
  endfunction

  // EGRESS CREDIT HELPERS
  function automatic void consume(int e, int v, int c, int data, bit aborted);
    if (hdr_free[e][v][c] < 1 || data_free[e][v][c] < data) begin
      fail($sformatf("credit overrun at egress %0d vc %0d class %0d", e, v, c));
    end
    hdr_free[e][v][c]--;
    data_free[e][v][c] -= data;
    // an aborted TLP gives its credits back soon; a sent one when the partner frees them
    ret_delay.push_back(cycle + (aborted ? 4 : $urandom_range(3, 40)));
    ret_egress.push_back(e);
    ret_vc.push_back(v);
    ret_cls.push_back(c);
    ret_data.push_back(data);
  endfunction

  function automatic void return_credits();
    for (int k = ret_delay.size() - 1; k >= 0; k--) begin
      bit held;
      held = withhold_req && ret_cls[k] != int'(CLS_P);
      if (ret_delay[k] <= cycle && !held && $urandom_range(0, 99) < return_pct) begin
        hdr_free[ret_egress[k]][ret_vc[k]][ret_cls[k]]++;
        data_free[ret_egress[k]][ret_vc[k]][ret_cls[k]] += ret_data[k];
        ret_delay.delete(k);
        ret_egress.delete(k);
        ret_vc.delete(k);
        ret_cls.delete(k);
        ret_data.delete(k);
      end
    end
  endfunction

  // SCHEDULER CHECK AT THE GRANT: credits shown less the grant in flight, on the link VC
  function automatic bit grant_fits(int e, int link, int c, int need);
    int hdr;
    int data;
    hdr  = shown_hdr[0][e][link][c] ? 1 : 0;
    data = shown_data[0][e][link][c];
    if (gnt_valid[e] && gnt_link[e] == link && gnt_cls[e] == c) begin
      hdr = 0;  // header credits shown as one bit: a grant in flight may take the last
      data -= gnt_dcrd[e];
    end
    return hdr > 0 && need <= data;
  endfunction

  // ONE CYCLE
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_EGRESS; e++) gnt_valid[e] = 1'b0;

      // Idle queue and credit inputs, so that nothing reaches the unit from the register
      // values the run starts with
      voq.enq_valid    <= '0;
      voq.deq_valid    <= '0;
      voq.deq_bcast    <= '0;
      voq.deq_killed   <= '0;
      voq.pop_hold     <= '0;
      voq.tc_head      <= '0;
      voq.tc_killed    <= '0;
      voq.tc_stored    <= '0;
      voq.head_valid   <= '{default: '0};
      voq.head_stored  <= '{default: '0};
      voq.head_killed  <= '{default: '0};
      voq.bcast_valid  <= '{default: '0};
      voq.bcast_pending <= '{default: '0};
      voq.bcast_stored <= '{default: '0};
      for (int e = 0; e < NUM_EGRESS; e++) begin
        crd_hdr[e]  <= '0;
        crd_data[e] <= '0;
      end
    end else begin
      bit new_valid[NUM_EGRESS];
      int new_vc   [NUM_EGRESS];
      int new_cls  [NUM_EGRESS];
      bit new_bcast[NUM_EGRESS];
      int new_dcrd [NUM_EGRESS];
      int new_tc   [NUM_EGRESS];
      cps_desc_t new_desc[NUM_EGRESS];
      bit popped_vc[    NUM_VC];
      bit kill_now [    NUM_VC] [NUM_EGRESS][NUM_CLS][NUM_TC];
      cycle++;

      // SELF POP HOLD: the unit registers the hold and then loads no eligibility, so from the
      // third cycle of a hold nothing of that VC is eligible and no grant is made for it
      for (int v = 0; v < NUM_VC; v++) begin
        hold_age[v] = hold_drive[v] ? hold_age[v] + 1 : 0;
        if (hold_age[v] >= 3) begin
          hold_checks++;
          for (int e = 0; e < NUM_EGRESS; e++) begin
            for (int c = 0; c < NUM_CLS; c++) begin
              if (cand.elig[e][v][c]) fail($sformatf("egress %0d vc %0d class %0d eligible in cycle %0d of a hold", e, v,
                                                    c, hold_age[v] + 1));
            end
          end
        end
        if (hold_left[v] > 0) hold_left[v]--;
        else if (hold_pct > 0 && $urandom_range(0, 999) < hold_pct) hold_left[v] = $urandom_range(1, 12);
        hold_drive[v] = hold_want[v] || hold_left[v] > 0;
        voq.pop_hold[v] <= hold_drive[v];
      end

      // VC1 OFFERS: one that was eligible stays in the next cycle, also over a pop of any queue of
      // its egress and class, since a grant of it may be answered in that cycle
      for (int h = 2; h > 0; h--) deq_shown[h] = deq_shown[h-1];
      deq_shown[0] = '{default: '0};
      for (int h = 2; h > 0; h--) admit_hist[h] = admit_hist[h-1];
      admit_hist[0] = admit_tc;
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (offer_elig[e][c]) begin
            if (deq_shown[2][e][c]) offer_pops++;
            // a broadcast head that left with this copy is followed by the next one in place
            if (cand.desc[e][1][c] != offer_desc[e][c] && !(offer_desc[e][c].bcast && deq_shown[2][e][c])) begin
              fail($sformatf("egress %0d class %0d: the VC1 offer changed in the cycle after it was eligible", e, c));
            end
          end
          if (cand.elig[e][1][c] && e < NUM_PORTS) begin
            int t;
            t = int'(cand.desc[e][1][c].tc);
            if (!admit_hist[1][e][t] && !admit_hist[2][e][t]) begin
              fail($sformatf("egress %0d class %0d: TC %0d offered while not admitted", e, c, t));
            end
          end
          offer_elig[e][c] = cand.elig[e][1][c];
          offer_desc[e][c] = cand.desc[e][1][c];
        end
      end

      // CHECK ELIGIBILITY OF LAST CYCLE against the credits the unit saw
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int v = 0; v < NUM_VC; v++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            if (cand.elig[e][v][c]) begin
              cps_desc_t d;
              int link;
              d = cand.desc[e][v][c];
              link = link_of(e, d);
              if (!shown_hdr[2][e][link][c] || int'(d.data_credits) > shown_data[2][e][link][c]) begin
                fail($sformatf("egress %0d vc %0d class %0d TC %0d eligible without credits on link VC%0d", e, v, c,
                               d.tc, link));
              end
              if (d.bcast && c != int'(CLS_P)) fail($sformatf("broadcast shown in class %0d", c));
            end
          end
        end
      end

      // CHECK HELD POSTED HEADS against the ordering reference
      for (int v = 0; v < 1; v++) begin
        for (int e = 0; e < NUM_EGRESS; e++) begin
          bit allowed;
          int uid;
          allowed = bcast_mask()[e] && vq[v][e][CLS_P][0].size() > 0 && !held_touched[v][e] && !hold_drive[v];
          uid = allowed ? entry_uid[v][vq[v][e][CLS_P][0][0]] : 0;
          if (allowed) begin
            cps_desc_t d;
            d = tlp_desc[uid];
            allowed = !tlp_killed[uid] && shown_hdr[0][e][link_of(e, d)][CLS_P]
                && int'(d.data_credits) <= shown_data[0][e][link_of(e, d)][CLS_P];
            foreach (ref_list[e][v][k]) begin
              if (ref_list[e][v][k] == uid) break;
              if (tlp_desc[ref_list[e][v][k]].bcast) allowed = 1'b0;
            end
            if (!(tlp_bstamp[uid] == bq_retired[v]
                  || (tlp_bstamp[uid] == bq_retired[v] + 1 && bq[v].size() > 0 && !bq_pending[v][e]))) begin
              allowed = 1'b0;
            end
          end
          if (!allowed) held_for[v][e] = 0;
          else if (uid == held_uid[v][e]) held_for[v][e]++;
          else held_for[v][e] = 1;
          held_uid[v][e] = uid;
          held_touched[v][e] = 1'b0;
          if (held_for[v][e] >= HELD_CYCLES) begin
            held_checks++;
            if (!cand.elig[e][v][CLS_P]) begin
              fail($sformatf("posted TLP %0d at egress %0d vc %0d not eligible after %0d cycles", uid, e, v,
                             held_for[v][e]));
            end
          end
        end
      end

      // SCHEDULERS: one grant per egress from last cycle's eligibility
      for (int e = 0; e < NUM_EGRESS; e++) begin
        int first;
        new_valid[e] = 1'b0;
        first = $urandom_range(0, NUM_VC * NUM_CLS - 1);
        if ($urandom_range(0, 99) < idle_pct) continue;  // may_grant low
        for (int k = 0; k < NUM_VC * NUM_CLS; k++) begin
          int v;
          int c;
          cps_desc_t d;
          v = ((first + k) % (NUM_VC * NUM_CLS)) / NUM_CLS;
          c = ((first + k) % (NUM_VC * NUM_CLS)) % NUM_CLS;
          d = cand.desc[e][v][c];
          if (!cand.elig[e][v][c]) continue;
          if (gnt_valid[e] && gnt_vc[e] == v && gnt_cls[e] == c) continue;  // own grant in flight
          if (!grant_fits(e, link_of(e, d), c, int'(d.data_credits))) continue;
          // the gate: admitted by the slot and not held by the guard band
          if (v == 1 && e < NUM_PORTS && (refuse_tc[e][d.tc] || !admit_tc[e][d.tc])) continue;
          new_valid[e] = 1'b1;
          new_vc[e]    = v;
          new_cls[e]   = c;
          new_bcast[e] = d.bcast;
          new_dcrd[e]  = int'(d.data_credits);
          new_tc[e]    = int'(d.tc);
          new_desc[e]  = d;
          break;
        end
      end

      // CREDITS SHOWN THIS CYCLE, before this cycle's accepts
      for (int h = 3; h > 0; h--) begin
        shown_hdr[h]  = shown_hdr[h-1];
        shown_data[h] = shown_data[h-1];
      end
      return_credits();
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int v = 0; v < NUM_VC; v++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            shown_hdr[0][e][v][c]  = hdr_free[e][v][c] > 0 && !(e == hold_read && c == int'(CLS_NP))
                && !(hold_posted[e] && c == int'(CLS_P));
            shown_data[0][e][v][c] = data_free[e][v][c] > 255 ? 255 : data_free[e][v][c];
            crd_hdr[e][v][c]  <= shown_hdr[0][e][v][c];
            crd_data[e][v][c] <= DCRD_W'(shown_data[0][e][v][c]);
          end
        end
      end

      // QUEUE HEADS SHOWN THIS CYCLE, before this cycle's pops and enqueues
      begin
        logic [HEAD_ENTRIES_VC1-1:0] tc_head;
        logic [HEAD_ENTRIES_VC1-1:0] tc_killed;
        tc_head   = '0;
        tc_killed = '0;
        for (int e = 0; e < NUM_EGRESS; e++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            for (int t = 0; t < NUM_TC; t++) begin
              kill_now[1][e][c][t] = 1'b0;
              if (vq[1][e][c][t].size() > 0) begin
                int ent;
                ent = vq[1][e][c][t][0];
                tc_head[ent] = 1'b1;
                tc_killed[ent] = tlp_killed[entry_uid[1][ent]];
                kill_now[1][e][c][t] = tlp_killed[entry_uid[1][ent]];
              end
            end
          end
        end
        voq.tc_head   <= tc_head;
        voq.tc_killed <= tc_killed;
        voq.tc_stored <= '1;
      end
      for (int v = 0; v < NUM_VC; v++) begin
        for (int e = 0; e < NUM_EGRESS; e++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            bit any;
            any = 1'b0;
            for (int t = 0; t < NUM_TC; t++) any |= vq[v][e][c][t].size() > 0;
            voq.head_valid[e][v][c] <= any;
            if (v != 0) continue;
            if (vq[v][e][c][0].size() > 0) begin
              int ent;
              ent = vq[v][e][c][0][0];
              voq.head_entry[e][c]  <= HEAD_IDX_W'(ent);
              voq.head_desc[e][c]   <= tlp_desc[entry_uid[v][ent]];
              voq.head_stored[e][c] <= 1'b1;
              voq.head_killed[e][c] <= tlp_killed[entry_uid[v][ent]];
              kill_now[v][e][c][0] = tlp_killed[entry_uid[v][ent]];
            end else begin
              voq.head_entry[e][c]  <= '0;
              voq.head_desc[e][c]   <= '0;
              voq.head_stored[e][c] <= 1'b0;
              voq.head_killed[e][c] <= 1'b0;
              kill_now[v][e][c][0] = 1'b0;
            end
          end
        end
        if (bq[v].size() > 0) begin
          voq.bcast_valid[v]   <= 1'b1;
          voq.bcast_entry[v]   <= HEAD_IDX_W'(bq[v][0]);
          voq.bcast_desc[v]    <= tlp_desc[entry_uid[v][bq[v][0]]];
          voq.bcast_pending[v] <= bq_pending[v];
          voq.bcast_stored[v]  <= 1'b1;
        end else begin
          voq.bcast_valid[v]   <= 1'b0;
          voq.bcast_entry[v]   <= '0;
          voq.bcast_desc[v]    <= '0;
          voq.bcast_pending[v] <= '0;
          voq.bcast_stored[v]  <= 1'b0;
        end
      end

      // CROSSBAR: each store VC stream takes at most one grant in flight
      for (int v = 0; v < NUM_VC; v++) begin
        int first;
        int taken;
        popped_vc[v] = 1'b0;
        voq.deq_valid[v]  <= 1'b0;
        voq.deq_entry[v]  <= '0;
        voq.deq_egress[v] <= '0;
        voq.deq_cls[v]    <= CLS_P;
        voq.deq_tc[v]     <= '0;
        voq.deq_bcast[v]  <= 1'b0;
        voq.deq_killed[v] <= 1'b0;
        taken = -1;
        first = $urandom_range(0, NUM_EGRESS - 1);
        if ($urandom_range(0, 99) < accept_pct) begin
          for (int k = 0; k < NUM_EGRESS; k++) begin
            int e;
            e = (first + k) % NUM_EGRESS;
            if (new_valid[e] && new_vc[e] == v) begin
              taken = e;
              break;
            end
          end
        end
        if (taken >= 0) begin
          int e;
          int c;
          int ent;
          int uid;
          e = taken;
          c = new_cls[e];
          if (new_bcast[e]) begin
            if (bq[v].size() == 0 || !bq_pending[v][e]) begin
              fail($sformatf("broadcast copy accepted for egress %0d with none pending", e));
              continue;
            end
            ent = bq[v][0];
            uid = entry_uid[v][ent];
            ref_leave(uid, e, v);
            bq_pending[v][e] = 1'b0;
            bcast_copies++;
            if (bq_pending[v] == '0) retire_bcast(v);
          end else begin
            int t;
            t = v == 0 ? 0 : new_tc[e];
            if (vq[v][e][c][t].size() == 0) begin
              fail($sformatf("accept for the empty queue egress %0d vc %0d class %0d TC %0d", e, v, c, t));
              continue;
            end
            ent = vq[v][e][c][t].pop_front();
            uid = entry_uid[v][ent];
            if (tlp_desc[uid] != new_desc[e]) begin
              fail($sformatf("egress %0d vc %0d class %0d: the granted TLP is not the head of TC queue %0d", e, v,
                             c, t));
            end
            if (v == 1) vc1_dispatch[t]++;
            ref_leave(uid, e, v);
            free_list[v].push_back(ent);
          end
          if (c == int'(CLS_P)) held_touched[v][e] = 1'b1;
          if (v == 1) deq_shown[0][e][c] = 1'b1;
          consume(e, link_of(e, new_desc[e]), c, new_dcrd[e], tlp_killed[uid]);
          sent++;
          sent_vc[v]++;
          popped_vc[v] = 1'b1;
          voq.deq_valid[v]  <= 1'b1;
          voq.deq_entry[v]  <= HEAD_IDX_W'(ent);
          voq.deq_egress[v] <= PORT_W'(e);
          voq.deq_cls[v]    <= cls_e'(c);
          voq.deq_tc[v]     <= TC_W'(v == 0 ? 0 : new_tc[e]);
          voq.deq_bcast[v]  <= new_bcast[e];
        end
      end

      // BUFFER: a broadcast head with no copy to send is popped unsent, reported on the egress of
      // this port, which none of its TLPs use
      for (int v = 0; v < NUM_VC; v++) begin
        if (popped_vc[v] || bq[v].size() == 0 || bq_pending[v] != '0) continue;
        voq.deq_valid[v]  <= 1'b1;
        voq.deq_entry[v]  <= HEAD_IDX_W'(bq[v][0]);
        voq.deq_egress[v] <= PORT_W'(PORT);
        voq.deq_cls[v]    <= CLS_P;
        voq.deq_tc[v]     <= '0;
        voq.deq_bcast[v]  <= 1'b1;
        voq.deq_killed[v] <= 1'b1;
        retire_bcast(v);
        bcast_drops++;
        popped_vc[v] = 1'b1;
      end

      // BUFFER: a killed head that showed killed last cycle is popped unsent
      for (int v = 0; v < NUM_VC; v++) begin
        if (popped_vc[v]) continue;
        for (int e = 0; e < NUM_EGRESS && !popped_vc[v]; e++) begin
          for (int c = 0; c < NUM_CLS && !popped_vc[v]; c++) begin
            for (int t = 0; t < NUM_TC && !popped_vc[v]; t++) begin
              if (vq[v][e][c][t].size() > 0 && shown_killed[v][e][c][t] && kill_now[v][e][c][t]) begin
                int ent;
                ent = vq[v][e][c][t][0];
                if (tlp_killed[entry_uid[v][ent]]) begin
                  void'(vq[v][e][c][t].pop_front());
                  ref_leave(entry_uid[v][ent], e, v);
                  free_list[v].push_back(ent);
                  killed_pops++;
                  if (c == int'(CLS_P)) held_touched[v][e] = 1'b1;
                  if (v == 1) deq_shown[0][e][c] = 1'b1;
                  popped_vc[v] = 1'b1;
                  voq.deq_valid[v]  <= 1'b1;
                  voq.deq_entry[v]  <= HEAD_IDX_W'(ent);
                  voq.deq_egress[v] <= PORT_W'(e);
                  voq.deq_cls[v]    <= cls_e'(c);
                  voq.deq_tc[v]     <= TC_W'(t);
                  voq.deq_bcast[v]  <= 1'b0;
                  voq.deq_killed[v] <= 1'b1;
                end
              end
            end
          end
        end
      end

      shown_killed = kill_now;

      // NULLIFY of a queued TLP, seen at the head from next cycle on
      if ($urandom_range(0, 99) < kill_pct) begin
        int v;
        int e;
        int c;
        int t;
        v = $urandom_range(0, NUM_VC - 1);
        e = egress_pool[$urandom_range(0, egress_pool.size()-1)];
        c = $urandom_range(0, NUM_CLS - 1);
        t = v == 0 ? 0 : $urandom_range(0, NUM_TC - 1);
        if (vq[v][e][c][t].size() > 0) begin
          tlp_killed[entry_uid[v][vq[v][e][c][t][$urandom_range(0, vq[v][e][c][t].size()-1)]]] = 1'b1;
        end
      end

      // ENQUEUE, at most one per store VC
      for (int v = 0; v < NUM_VC; v++) begin
        voq.enq_valid[v] <= 1'b0;
        voq.enq_entry[v] <= '0;
        voq.enq_desc[v]  <= '0;
        if (v == 0 && script_egress.size() > 0) begin
          int e;
          int ent;
          int uid;
          cps_desc_t d;
          e = script_egress.pop_front();
          d = make_desc(e < 0 ? 0 : e, v, int'(CLS_P), e < 0);
          ent = free_list[v].pop_front();
          uid = next_uid++;
          tlp_desc[uid] = d;
          tlp_killed[uid] = 1'b0;
          entry_uid[v][ent] = uid;
          tlp_bstamp[uid] = bq_enqueued[v];
          if (e < 0) begin
            link_bcast(v, ent, uid, bcast_mask());
          end else begin
            vq[v][e][CLS_P][lane_of(v, d)].push_back(ent);
            ref_list[e][v].push_back(uid);
          end
          voq.enq_valid[v] <= 1'b1;
          voq.enq_entry[v] <= HEAD_IDX_W'(ent);
          voq.enq_desc[v]  <= d;
          if (v == 1) voq.tc_desc[ent] <= d;
        end else if (v == 1 && script1_egress.size() > 0) begin
          int e;
          int ent;
          int uid;
          cps_desc_t d;
          e = script1_egress.pop_front();
          d = make_desc(e, v, int'(CLS_P), 1'b0);
          d.tc = TC_W'(script1_tc.pop_front());
          d.len_dw = LEN_W'(script1_len.pop_front());
          d.data_credits = data_credits_of(d.len_dw);
          d.beats = beats_of(1'b0, d.len_dw, 1'b0);
          ent = free_list[v].pop_front();
          uid = next_uid++;
          tlp_desc[uid] = d;
          tlp_killed[uid] = 1'b0;
          entry_uid[v][ent] = uid;
          tlp_bstamp[uid] = bq_enqueued[v];
          vq[v][e][CLS_P][lane_of(v, d)].push_back(ent);
          ref_list[e][v].push_back(uid);
          voq.enq_valid[v] <= 1'b1;
          voq.enq_entry[v] <= HEAD_IDX_W'(ent);
          voq.enq_desc[v]  <= d;
          if (v == 1) voq.tc_desc[ent] <= d;
        end else if (arrivals_on && free_list[v].size() > 2 && $urandom_range(0, 99) < arrive_pct) begin
          int e;
          int c;
          bit bcast;
          int ent;
          int uid;
          cps_desc_t d;
          e = egress_pool[$urandom_range(0, egress_pool.size()-1)];
          c = $urandom_range(0, NUM_CLS - 1);
          bcast = PORT == 0 && force_cls < 0 && $urandom_range(0, 99) < bcast_pct;
          if (force_cls >= 0) begin
            c = force_cls;
            e = force_egress;
          end
          d = make_desc(e, v, c, bcast);
          ent = free_list[v].pop_front();
          uid = next_uid++;
          tlp_desc[uid] = d;
          tlp_killed[uid] = 1'b0;
          entry_uid[v][ent] = uid;
          tlp_bstamp[uid] = bq_enqueued[v];
          if (bcast) begin
            link_bcast(v, ent, uid, random_targets());
          end else begin
            vq[v][e][c][lane_of(v, d)].push_back(ent);
            ref_list[e][v].push_back(uid);
          end
          voq.enq_valid[v] <= 1'b1;
          voq.enq_entry[v] <= HEAD_IDX_W'(ent);
          voq.enq_desc[v]  <= d;
          if (v == 1) voq.tc_desc[ent] <= d;
        end
      end

      for (int e = 0; e < NUM_EGRESS; e++) begin
        gnt_valid[e] = new_valid[e];
        gnt_vc[e]    = new_vc[e];
        gnt_link[e]  = new_valid[e] ? link_of(e, new_desc[e]) : 0;
        gnt_cls[e]   = new_cls[e];
        gnt_bcast[e] = new_bcast[e];
        gnt_dcrd[e]  = new_dcrd[e];
        gnt_tc[e]    = new_tc[e];
      end

      // SCHEDULES: slots open and close, and the guard band holds some TCs
      if (sched_random && cycle % 29 == 0) begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          admit_tc[e]  = $urandom_range(0, 3) == 0 ? '1 : NUM_TC'($urandom);
          refuse_tc[e] = $urandom_range(0, 1) == 0 ? '0 : NUM_TC'($urandom) & NUM_TC'($urandom);
        end
      end
    end
  end

  // Copies of a broadcast go to every downstream port
  function automatic logic [NUM_EGRESS-1:0] bcast_mask();
    logic [NUM_EGRESS-1:0] m;
    m = '0;
    for (int f = 1; f < NUM_PORTS; f++) m[f] = 1'b1;
    return m;
  endfunction

  // Queue heads with their eligibility, on a failure
  function automatic void show_queues();
    for (int v = 0; v < NUM_VC; v++) begin
      if (bq[v].size() > 0) $display("  vc %0d: %0d broadcasts, pending %b", v, bq[v].size(), bq_pending[v]);
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          for (int t = 0; t < NUM_TC; t++) begin
            if (vq[v][e][c][t].size() > 0) begin
              cps_desc_t d;
              d = tlp_desc[entry_uid[v][vq[v][e][c][t][0]]];
              $display(
                  "  vc %0d egress %0d class %0d TC %0d: %0d queued, head entry %0d uid %0d killed %b ro %b ido %b id %0d, elig %b",
                  v, e, c, t, vq[v][e][c][t].size(), vq[v][e][c][t][0], entry_uid[v][vq[v][e][c][t][0]],
                  tlp_killed[entry_uid[v][vq[v][e][c][t][0]]], d.ro, d.ido, d.id, cand.elig[e][v][c]);
            end
          end
        end
      end
    end
  endfunction

  // PHASES
  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(bit posted_only, string what);
    int waited = 0;
    while ((posted_only ? queued_posted() : queued_total()) > 0 && waited < MAX_DRAIN) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= MAX_DRAIN) begin
      fail($sformatf(
           "%s: %0d TLPs still queued after %0d cycles", what, posted_only ? queued_posted() : queued_total(), MAX_DRAIN
           ));
      show_queues();
    end else begin
      $display("cycle %0d: %s drained in %0d cycles", cycle, what, waited);
    end
  endtask

  task automatic set_limits(int hdr_max, int data_max);
    for (int e = 0; e < NUM_EGRESS; e++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          int h;
          int d;
          h = $urandom_range(1, hdr_max);
          d = $urandom_range(MAX_LEN_DW / 4, data_max);
          hdr_free[e][v][c] += h - hdr_limit[e][v][c];
          data_free[e][v][c] += d - data_limit[e][v][c];
          hdr_limit[e][v][c]  = h;
          data_limit[e][v][c] = d;
        end
      end
    end
  endtask

  task automatic open_schedules();
    sched_random = 1'b0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      admit_tc[e]  = '1;
      refuse_tc[e] = '0;
    end
  endtask

  // Random traffic, then posted traffic must drain with request and completion credits withheld, then all
  task automatic random_round(int cycles);
    arrivals_on  = 1'b1;
    withhold_req = 1'b0;
    sched_random = 1'b1;
    run(cycles);
    open_schedules();
    arrivals_on  = 1'b0;
    withhold_req = 1'b1;
    drain(1'b1, "posted, request and completion credits withheld");
    withhold_req = 1'b0;
    drain(1'b0, "all traffic");
  endtask

  // A read waits for its credit while more posted writes pass it than the counters count
  task automatic wrap_case(int egress, int writes);
    int sent_start;
    int waited;
    $display("cycle %0d: read held at egress %0d while %0d writes pass", cycle, egress, writes);
    hold_read = egress;
    force_egress = egress;
    force_cls = int'(CLS_NP);
    arrivals_on = 1'b1;
    arrive_pct = 100;
    @(posedge clk);
    force_cls = int'(CLS_P);
    sent_start = sent;
    waited = 0;
    while (sent - sent_start < writes && waited < 4 * MAX_DRAIN) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 4 * MAX_DRAIN) fail("writes stopped while a read was held");
    arrivals_on = 1'b0;
    drain(1'b1, "writes past the held read");
    if (queued_total() != NUM_VC) fail("the held reads left before their credit");
    hold_read = -1;
    drain(1'b0, "the held read");
    force_cls  = -1;
    arrive_pct = 40;
  endtask

  // Posted P0, broadcast B1, posted P1, broadcast B2 with P0 held for its credit.
  // B1 leaves for the held port last, and B2 must not pass P1 in the cycle
  // after. The other ports are held then, so that B2 is offered to this one.
  task automatic bcast_case(int egress);
    $display("cycle %0d: two broadcasts around a posted write held at egress %0d", cycle, egress);
    arrivals_on         = 1'b0;
    hold_posted         = '0;
    hold_posted[egress] = 1'b1;
    idle_pct            = 0;
    accept_pct          = 100;
    script_egress       = '{egress, -1, egress, -1};
    // enough posted credits on either VC that B2 could leave in the cycle after B1
    for (int v = 0; v < NUM_VC; v++) begin
      hdr_free[egress][v][CLS_P] += 8 - hdr_limit[egress][v][CLS_P];
      hdr_limit[egress][v][CLS_P] = 8;
    end
    run(40);
    hold_posted = ~hold_posted;
    run(40);
    hold_posted = '0;
    drain(1'b0, "broadcasts around the held write");
    idle_pct   = 10;
    accept_pct = 85;
  endtask

  // Waits up to a number of cycles for a count of VC1 dispatches of one TC
  task automatic wait_dispatch(int tc, int count, int cycles, string what);
    int waited = 0;
    while (vc1_dispatch[tc] < count && waited < cycles) begin
      @(posedge clk);
      waited++;
    end
    if (vc1_dispatch[tc] < count) fail($sformatf("%s: TC %0d not sent within %0d cycles", what, tc, cycles));
    else $display("cycle %0d: %s: TC %0d sent after %0d cycles", cycle, what, tc, waited);
  endtask

  // Credits of one egress and class that no directed VC1 case runs short of, on whichever VC its
  // TLPs leave
  task automatic plenty_vc1(int egress, int cls);
    for (int v = 0; v < NUM_VC; v++) begin
      hdr_free[egress][v][cls] += 8 - hdr_limit[egress][v][cls];
      hdr_limit[egress][v][cls] = 8;
      data_free[egress][v][cls] += 255 - data_limit[egress][v][cls];
      data_limit[egress][v][cls] = 255;
    end
  endtask

  // A TC7 write and then a TC6 write to one egress just after the TC7 slot; the TC6 slot opens next
  // and the TC6 write leaves in it, ahead of the older TC7 write
  task automatic slot_case(int egress);
    int sent6;
    $display("cycle %0d: TC6 slot opens with an older TC7 write queued at egress %0d", cycle, egress);
    arrivals_on = 1'b0;
    plenty_vc1(egress, int'(CLS_P));
    admit_tc[egress] = ~NUM_TC'(8'hC0);
    sent6 = vc1_dispatch[6];
    script1_egress = '{egress, egress};
    script1_tc = '{7, 6};
    script1_len = '{16, 16};
    run(16);
    if (vc1_dispatch[6] != sent6) fail("the TC6 write left before its slot");
    admit_tc[egress] = NUM_TC'(8'h40);
    wait_dispatch(6, sent6 + 1, 10, "TC6 slot");
    if (queued_total() != 1) fail("the TC7 write left outside its slot");
    open_schedules();
    drain(1'b0, "the TC7 write");
  endtask

  // A slot admits TCs 5 and 6. The older TC6 write is 512 bytes and the guard band holds it, so the
  // younger TC5 write is offered in its place and leaves in the slot
  task automatic refusal_case(int egress);
    int sent5;
    int sent6;
    $display("cycle %0d: guard band holds an older TC6 write at egress %0d", cycle, egress);
    arrivals_on = 1'b0;
    plenty_vc1(egress, int'(CLS_P));
    admit_tc[egress] = NUM_TC'(8'h60);
    refuse_tc[egress] = NUM_TC'(8'h40);
    sent5 = vc1_dispatch[5];
    sent6 = vc1_dispatch[6];
    script1_egress = '{egress, egress};
    script1_tc = '{6, 5};
    script1_len = '{128, 16};
    run(2);
    wait_dispatch(5, sent5 + 1, 12, "TC5 in place of the held TC6");
    if (vc1_dispatch[6] != sent6) fail("the held TC6 write left");
    refuse_tc[egress] = '0;
    wait_dispatch(6, sent6 + 1, 12, "TC6 once it fits");
    open_schedules();
    drain(1'b0, "after the held TC6 write");
  endtask

  // Posted writes to every egress pass back to back while a self pop holds one VC. Its grants stop
  // from the third cycle of the hold (checked every cycle), the other VC goes on, and the held VC
  // resumes once the hold falls.
  int sent_vc[NUM_VC];

  task automatic hold_case(int v);
    int sent_start[NUM_VC];
    int waited;
    $display("cycle %0d: self pop hold on store VC %0d under back-to-back accepts", cycle, v);
    egress_pool = '{1, 2, 3};
    arrivals_on = 1'b1;
    arrive_pct  = 100;
    accept_pct  = 100;
    idle_pct    = 0;
    force_cls   = int'(CLS_P);
    force_egress = 1;
    return_pct = 100;
    for (int e = 1; e <= 3; e++) begin
      for (int w = 0; w < NUM_VC; w++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          hdr_free[e][w][c] += 32 - hdr_limit[e][w][c];
          hdr_limit[e][w][c] = 32;
          data_free[e][w][c] += 255 - data_limit[e][w][c];
          data_limit[e][w][c] = 255;
        end
      end
    end
    // One posted queue is granted at most every other cycle, so three egresses are filled
    for (int e = 1; e <= 3; e++) begin
      force_egress = e;
      run(20);
    end
    force_egress = 1;
    force_cls = -1;
    sent_start = sent_vc;
    run(8);
    if (sent_vc[v] - sent_start[v] < 4) fail($sformatf("store VC %0d: only %0d accepts in 8 cycles before the hold", v,
                                                  sent_vc[v] - sent_start[v]));
    hold_want[v] = 1'b1;
    run(3);
    sent_start = sent_vc;
    run(12);
    if (sent_vc[v] != sent_start[v]) fail($sformatf("store VC %0d: %0d accepts from the fourth cycle of a hold", v,
                                               sent_vc[v] - sent_start[v]));
    hold_want[v] = 1'b0;
    sent_start = sent_vc;
    waited = 0;
    while (sent_vc[v] == sent_start[v] && waited < 20) begin
      run(1);
      waited++;
    end
    if (sent_vc[v] == sent_start[v]) fail($sformatf("store VC %0d: no accept within 20 cycles after the hold", v));
    arrivals_on = 1'b0;
    drain(1'b0, "after the hold");
    arrive_pct = 40;
    accept_pct = 85;
    idle_pct   = 10;
    return_pct = 30;
    set_limits(4, 80);
  endtask

  initial begin
    for (int t = 1; t < NUM_TC; t++) if (TC_VC1[t]) tc_pool.push_back(t);
    open_schedules();
    for (int v = 0; v < NUM_VC; v++) begin
      for (int k = 0; k < ENTRIES[v]; k++) free_list[v].push_back(k);
      bq_pending[v] = '0;
      bq_enqueued[v] = 0;
      bq_retired[v] = 0;
      hold_want[v] = 1'b0;
      hold_drive[v] = 1'b0;
      hold_age[v] = 0;
      hold_left[v] = 0;
      sent_vc[v] = 0;
    end
    for (int e = 0; e < NUM_EGRESS; e++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          hdr_limit[e][v][c]  = 0;
          data_limit[e][v][c] = 0;
          hdr_free[e][v][c]   = 0;
          data_free[e][v][c]  = 0;
        end
      end
    end
    route.bridge = '{default: '0};
    // Egress 1 leaves VC1 enabled and egress 2 has it disabled, so the heads of one VC0 queue and
    // the copies of one broadcast draw on different VCs
    route.tc_vc1 = TC_VC1;
    route.vc1_en = NUM_PORTS'($urandom);
    route.vc1_en[1] = 1'b1;
    route.vc1_en[2] = 1'b0;
    route.fwd_block = '0;
    withhold_req = 1'b0;
    egress_pool = '{1, 2, LOCAL_PORT};
    set_limits(2, 24);
    repeat (4) @(posedge clk);
    // Released after every process of this edge has run, so that the unit,
    // its checkers and the stimulus all leave reset at the same edge
    rst_n <= 1'b1;

    // scarce credits, then plentiful ones, then every egress
    random_round(3000);
    set_limits(4, 80);
    kill_pct = 8;
    random_round(3000);
    egress_pool = {};
    for (int e = 0; e < NUM_EGRESS; e++) egress_pool.push_back(e);
    kill_pct = 2;
    random_round(3000);

    // random self pop holds on both VCs
    hold_pct = 20;
    random_round(3000);
    hold_pct = 0;
    hold_case(0);
    hold_case(1);
    egress_pool = {};
    for (int e = 0; e < NUM_EGRESS; e++) egress_pool.push_back(e);

    bcast_case(1);
    slot_case(1);
    refusal_case(2);

    // broadcasts back to back among the TLPs to one port
    egress_pool = '{1};
    bcast_pct   = 40;
    random_round(3000);
    bcast_pct = 4;

    // directed: the stamp of a held read wraps on both store VCs
    egress_pool = '{1};
    kill_pct = 0;
    wrap_case(1, 5 * HEAD_ENTRIES_VC0);

    $display(
        "sent %0d, killed pops %0d, broadcast copies %0d, IDO passes %0d, RO passes %0d, held heads %0d, TC passes %0d, VC1 offers over a pop %0d",
        sent, killed_pops, bcast_copies, ido_passes, ro_passes, held_checks, tc_passes, offer_pops);
    $display("broadcasts with some targets %0d, popped with none %0d, cycles checked under a hold %0d", partial_bcasts,
             bcast_drops, hold_checks);
    if (bcast_copies == 0 || killed_pops == 0 || ido_passes == 0 || ro_passes == 0 || held_checks == 0
        || tc_passes == 0 || offer_pops == 0 || partial_bcasts == 0 || bcast_drops == 0 || hold_checks == 0) begin
      fail("a case was never exercised");
    end
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
