module sch_jtp_timing
  import sch_jtp_pkg::*;
#(
    parameter sch_jtp_cfg_t CFG = JTP_CFG_DEFAULT,
    parameter type ctrl_t = sch_jtp_global_ctrl_t,
    parameter type sched_t = sch_jtp_sched_t,
    parameter type close_t = sch_jtp_close_t,
    parameter type accept_t = sch_jtp_accept_t,
    parameter type events_t = sch_jtp_events_t,
    localparam int unsigned Pairs = CFG.links / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // timing interface
    input logic strobe_i,
    input logic [JTP_BCID_W-1:0] strobe_bcid_i,
    input logic [JTP_EVID_W-1:0] strobe_evid_i,
    input logic accept_i,
    input logic [JTP_BCID_W-1:0] accept_bcid_i,
    input logic [JTP_EVID_W-1:0] accept_evid_i,

    input ctrl_t ctrl_i,

    // crossing timebase
    output logic strobe_o,
    output logic [JTP_XING_W-1:0] crossing_o,
    output logic [JTP_BCID_W-1:0] crossing_bcid_o,

    // processing schedule
    output sched_t sched_o,
    output close_t close_o,
    output logic   active_bank_o,
    output logic   swap_taken_o,

    // accept queue
    output logic busy_o,
    output logic [JTP_QCOUNT_W-1:0] queue_count_o,
    output logic head_valid_o,
    output accept_t head_o,
    input logic head_pop_i,

    output events_t events_o
);

  localparam int unsigned GapW = 4;
  localparam logic [GapW-1:0] StrobePeriod = GapW'(8);
  localparam int unsigned CloseDelay = Pairs + 13;
  localparam int unsigned CloseDepth = 16;
  localparam int unsigned CloseIndexW = $clog2(CloseDepth);
  localparam logic [JTP_PAIR_W-1:0] LastPair = JTP_PAIR_W'(Pairs - 1);
  localparam logic [JTP_BCID_W-1:0] ExpireDistance = JTP_BCID_W'(JTP_EXPIRE_AGE);
  localparam logic [JTP_BCID_W-1:0] ExpireDistanceNext = JTP_BCID_W'(JTP_EXPIRE_AGE - 1);
  localparam logic [JTP_XING_W-1:0] ExpireCrossings = JTP_XING_W'(JTP_EXPIRE_AGE);
  localparam int unsigned LeadW = JTP_ALIGN_W + 1;
  localparam logic [LeadW-1:0] LeadFar = '1;
  localparam logic [JTP_QCOUNT_W-1:0] QueueDepth = JTP_QCOUNT_W'(JTP_ACCEPT_DEPTH);

  typedef struct packed {
    logic [JTP_XING_W-1:0] crossing;
    logic [JTP_BCID_W-1:0] bcid;
    logic bank;
    logic startup;
  } pending_close_t;

  // port stage
  logic strobe_taken;
  logic strobe_q;
  logic [JTP_BCID_W-1:0] strobe_bcid_q;
  logic [JTP_EVID_W-1:0] strobe_evid_q;
  logic ignored_q;
  logic accept_q;
  logic [JTP_BCID_W-1:0] accept_bcid_q;
  logic [JTP_EVID_W-1:0] accept_evid_q;

  // timebase
  logic [JTP_XING_W-1:0] crossing;
  logic [JTP_XING_W-1:0] crossing_next;
  logic [JTP_BCID_W-1:0] crossing_bcid;
  logic [JTP_EVID_W-1:0] announced_evid;
  logic announced;

  // strobe regularity
  logic strobe_seen;
  logic [GapW-1:0] gap;
  logic [JTP_BCID_W-1:0] expected_bcid;
  logic irregular;
  logic cut;
  logic [JTP_ALIGN_W-1:0] strobes_seen;

  // processing start
  logic start;
  logic again;
  logic [LeadW-1:0] started_lead;
  logic [LeadW-1:0] align_wide;
  logic [LeadW-1:0] next_first_lead;
  logic [JTP_XING_W-1:0] processed;
  logic [JTP_BCID_W:0] bcid_back;
  logic [JTP_BCID_W-1:0] bcid_wrapped;
  logic [JTP_BCID_W-1:0] processed_bcid;
  logic swap_now;
  logic start_bank;
  logic active_bank;
  logic last_started;
  logic started;
  logic [JTP_XING_W-1:0] latest_crossing;
  logic first_known;
  logic [JTP_XING_W-1:0] first_crossing;
  logic [JTP_XING_W-1:0] first_age;
  logic first_passed;

  // schedule and close
  sched_t sched;
  logic sched_held;
  logic [CloseDelay-1:0] close_due;
  pending_close_t [CloseDepth-1:0] close_entry;
  logic [CloseDepth-1:0] close_cut;
  logic [CloseIndexW-1:0] close_wr;
  logic [CloseIndexW-1:0] close_rd;
  logic [CloseIndexW-1:0] close_last;
  logic [CloseIndexW:0] close_count;
  logic close_fire;
  close_t close_q;

  // accept stage a, crossing from the bcid distance
  logic accept_taken;
  logic accept_queued;
  logic accept_dropped;
  logic [JTP_XING_W-1:0] accept_crossing;
  logic [JTP_BCID_W-1:0] accept_bcid_ref;
  logic [JTP_EVID_W-1:0] accept_evid_ref;
  logic [JTP_BCID_W:0] dist_back;
  logic [JTP_BCID_W-1:0] dist_wrapped;
  logic [JTP_BCID_W-1:0] distance;
  logic [JTP_XING_W-1:0] first_lead;
  logic evid_jump;
  logic lost_pending;
  logic queue_full;
  logic [JTP_QCOUNT_W-1:0] queue_level;

  // accept stage b, crossing and expiry
  logic admit_valid;
  logic [JTP_XING_W-1:0] admit_crossing_ref;
  logic [JTP_BCID_W-1:0] admit_distance;
  logic [JTP_XING_W-1:0] admit_first_lead;
  logic admit_first_passed;
  logic [JTP_XING_W-1:0] admit_first_gap;
  logic [JTP_BCID_W-1:0] admit_bcid;
  logic [JTP_EVID_W-1:0] admit_evid;
  logic admit_towers;
  logic admit_lost;
  logic admit_jump;
  logic admit_before_first;
  logic admit_out_of_reach;
  accept_t admit_entry;

  // busy
  logic head_valid;
  accept_t head;
  logic [JTP_XING_W-1:0] busy_crossing;
  logic [JTP_XING_W-1:0] head_age;
  logic head_old;
  logic [JTP_QCOUNT_W-1:0] busy_level;
  logic [JTP_QCOUNT_W-1:0] level_ahead;
  logic [JTP_QCOUNT_W-1:0] level_next;
  logic busy_ahead;
  logic busy_next;
  logic queue_busy;
  logic [JTP_QCOUNT_W-1:0] level_after_accept;
  logic busy_q;

  events_t events_q;

  // port stage

  // A strobe in the cycle after a taken strobe is dropped here and only counted.
  assign strobe_taken = strobe_i && !strobe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q  <= 1'b0;
      ignored_q <= 1'b0;
      accept_q  <= 1'b0;
    end else begin
      strobe_q  <= strobe_taken;
      ignored_q <= strobe_i && strobe_q;
      accept_q  <= accept_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (strobe_taken) begin
      strobe_bcid_q <= strobe_bcid_i;
      strobe_evid_q <= strobe_evid_i;
    end
    accept_bcid_q <= accept_bcid_i;
    accept_evid_q <= accept_evid_i;
  end

  // timebase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing <= '0;
      crossing_next <= JTP_XING_W'(1);
      crossing_bcid <= '0;
      announced_evid <= '0;
      announced <= 1'b0;
    end else if (strobe_q) begin
      crossing <= crossing_next;
      crossing_next <= crossing_next + 1'b1;
      crossing_bcid <= strobe_bcid_q;
      announced_evid <= strobe_evid_q;
      announced <= 1'b1;
    end
  end

  assign strobe_o = strobe_q;
  assign crossing_o = crossing;
  assign crossing_bcid_o = crossing_bcid;

  // strobe regularity
  assign expected_bcid = (crossing_bcid + 1'b1 == ctrl_i.orbit) ? '0 : crossing_bcid + 1'b1;
  assign irregular = strobe_q && strobe_seen &&
                     (gap != StrobePeriod || strobe_bcid_q != expected_bcid);
  assign cut = strobe_q && strobe_seen && last_started && gap < StrobePeriod;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_seen <= 1'b0;
      gap <= '0;
      strobes_seen <= '0;
    end else if (strobe_q) begin
      strobe_seen <= 1'b1;
      gap <= GapW'(1);
      if (strobes_seen != '1) begin
        strobes_seen <= strobes_seen + 1'b1;
      end
    end else if (gap != '1) begin
      gap <= gap + 1'b1;
    end
  end

  // processing start

  // A strobe after an enable that follows a raise of ALIGN can name a crossing at or before the
  // latest one started, which is then skipped so that no crossing is processed twice. The lead
  // counts crossings from the latest started one to the one the next strobe opens, and saturates
  // far above any ALIGN, so the test never wraps.
  assign align_wide = LeadW'(ctrl_i.align);
  assign again = started_lead <= align_wide;
  assign start = strobe_q && ctrl_i.enable && !again;
  assign processed = crossing_next - JTP_XING_W'(ctrl_i.align);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_lead <= LeadFar;
    end else if (start) begin
      started_lead <= align_wide + 1'b1;
    end else if (strobe_q && started_lead != LeadFar) begin
      started_lead <= started_lead + 1'b1;
    end
  end

  assign bcid_back = {1'b0, strobe_bcid_q} - {{(JTP_BCID_W + 1 - JTP_ALIGN_W) {1'b0}}, ctrl_i.align};
  assign bcid_wrapped = bcid_back[JTP_BCID_W-1:0] + ctrl_i.orbit;
  assign processed_bcid = bcid_back[JTP_BCID_W] ? bcid_wrapped : bcid_back[JTP_BCID_W-1:0];

  assign swap_now = start && ctrl_i.swap_armed && processed_bcid == ctrl_i.swap_bcid;
  assign start_bank = active_bank ^ swap_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank <= 1'b0;
      last_started <= 1'b0;
      started <= 1'b0;
      latest_crossing <= '0;
      first_known <= 1'b0;
      first_crossing <= '0;
      first_passed <= 1'b0;
    end else begin
      active_bank <= start_bank;
      if (strobe_q) begin
        last_started <= start;
      end
      if (start) begin
        started <= 1'b1;
        latest_crossing <= processed;
      end
      if (!ctrl_i.enable) begin
        first_known <= 1'b0;
      end else if (start && !first_known) begin
        first_known <= 1'b1;
        first_crossing <= processed;
      end
      first_passed <= first_known && (first_passed || first_age >= ExpireCrossings);
    end
  end

  // The test of an accept against the first processed crossing stops for good once the crossing
  // is 504 past it. Any accept that could still fail it is out of reach by then, and the signed
  // difference would turn negative again 32,768 crossings after the enable.
  assign first_age = crossing - first_crossing;

  assign active_bank_o = active_bank;
  assign swap_taken_o = swap_now;

  // schedule, one column pair a cycle, restarted by every taken strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched <= '0;
    end else if (strobe_q) begin
      sched.valid <= start;
      sched.first <= 1'b1;
      sched.last <= LastPair == '0;
      sched.pair <= '0;
      sched.crossing <= processed;
      sched.bank <= start_bank;
    end else if (sched.valid) begin
      sched.valid <= !sched.last;
      sched.first <= 1'b0;
      sched.last  <= sched.pair + 1'b1 == LastPair;
      sched.pair  <= sched.pair + 1'b1;
    end
  end

  assign sched_o = sched;
  assign sched_held = sched.valid && !strobe_q;

  // close queue

  // Each started crossing waits here until its fixed close cycle. The next taken strobe marks the
  // newest entry cut when it came early, which is always before that entry is due.
  assign close_fire = close_due[CloseDelay-1];
  assign close_last = close_wr - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_due <= '0;
      close_wr <= '0;
      close_rd <= '0;
      close_count <= '0;
      close_cut <= '0;
      close_q <= '0;
    end else begin
      close_due <= {close_due[CloseDelay-2:0], start};
      if (start) begin
        close_wr <= close_wr + 1'b1;
        close_cut[close_wr] <= 1'b0;
      end
      if (cut) begin
        close_cut[close_last] <= 1'b1;
      end
      if (close_fire) begin
        close_rd <= close_rd + 1'b1;
      end
      close_count <= close_count + (CloseIndexW + 1)'(start) - (CloseIndexW + 1)'(close_fire);

      close_q <= '0;
      if (close_fire) begin
        close_q.valid <= 1'b1;
        close_q.record_valid <= !close_cut[close_rd] && !close_entry[close_rd].startup;
        close_q.crossing <= close_entry[close_rd].crossing;
        close_q.bcid <= close_entry[close_rd].bcid;
        close_q.bank <= close_entry[close_rd].bank;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      close_entry[close_wr].crossing <= processed;
      close_entry[close_wr].bcid <= processed_bcid;
      close_entry[close_wr].bank <= start_bank;
      close_entry[close_wr].startup <= strobes_seen < ctrl_i.align;
    end
  end

  assign close_o = close_q;

  // accept stage a

  // An accept in the cycle of a taken strobe is judged against the crossing that strobe opens,
  // which the timebase registers show only from the next cycle.
  assign accept_taken = accept_q && ctrl_i.enable;
  assign accept_queued = accept_taken && !queue_full;
  assign accept_dropped = accept_taken && queue_full;

  assign accept_crossing = strobe_q ? crossing_next : crossing;
  assign accept_bcid_ref = strobe_q ? strobe_bcid_q : crossing_bcid;
  assign accept_evid_ref = strobe_q ? strobe_evid_q : announced_evid;
  assign evid_jump = (strobe_q || announced) && accept_evid_q != accept_evid_ref;

  assign dist_back = {1'b0, accept_bcid_ref} - {1'b0, accept_bcid_q};
  assign dist_wrapped = dist_back[JTP_BCID_W-1:0] + ctrl_i.orbit;
  assign distance = dist_back[JTP_BCID_W] ? dist_wrapped : dist_back[JTP_BCID_W-1:0];

  // crossings from the first processed one to the accept's crossing reference, which before the
  // first start is predicted from the crossing that the next strobe opens
  assign next_first_lead = again ? started_lead - 1'b1 : align_wide;

  always_comb begin
    if (first_known) begin
      first_lead = accept_crossing - first_crossing;
    end else if (strobe_q) begin
      first_lead = JTP_XING_W'(next_first_lead);
    end else begin
      first_lead = JTP_XING_W'(next_first_lead) - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_pending <= 1'b0;
      admit_valid  <= 1'b0;
    end else begin
      lost_pending <= accept_dropped || (lost_pending && !accept_queued);
      admit_valid  <= accept_queued;
    end
  end

  always_ff @(posedge clk_i) begin
    admit_crossing_ref <= accept_crossing;
    admit_distance <= distance;
    admit_first_lead <= first_lead;
    admit_first_passed <= first_passed;
    admit_bcid <= accept_bcid_q;
    admit_evid <= accept_evid_q;
    admit_towers <= ctrl_i.tower_readout;
    admit_lost <= lost_pending;
    admit_jump <= evid_jump;
  end

  // accept stage b

  // A strobe in this cycle opens the crossing after the accept's reference, which the queue's own
  // age check does not see for an entry still on its way in.
  assign admit_first_gap = admit_first_lead - JTP_XING_W'(admit_distance);
  assign admit_before_first = !admit_first_passed && admit_first_gap[JTP_XING_W-1];
  assign admit_out_of_reach = admit_distance >= ExpireDistance ||
                              (strobe_q && admit_distance >= ExpireDistanceNext);

  always_comb begin
    admit_entry = '0;
    admit_entry.evid = admit_evid;
    admit_entry.bcid = admit_bcid;
    admit_entry.crossing = admit_crossing_ref - JTP_XING_W'(admit_distance);
    admit_entry.towers = admit_towers;
    admit_entry.expired = admit_before_first || admit_out_of_reach;
    admit_entry.accepts_lost = admit_lost;
    admit_entry.evid_jump = admit_jump;
  end

  sch_jtp_accept_queue #(
      .accept_t(accept_t)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reserve_i        (accept_queued),
      .push_i           (admit_valid),
      .push_entry_i     (admit_entry),
      .strobe_i         (strobe_q),
      .opened_crossing_i(crossing_next),
      .enable_i         (ctrl_i.enable),
      .started_i        (started),
      .last_started_i   (latest_crossing),
      .head_valid_o     (head_valid),
      .head_o           (head),
      .pop_i            (head_pop_i),
      .level_o          (queue_level),
      .full_o           (queue_full)
  );

  assign head_valid_o  = head_valid;
  assign head_o        = head;
  assign queue_count_o = queue_level;

  // busy

  // The margin is added to the crossing before the head's crossing is taken off, so the head
  // multiplexer and that add run side by side.
  assign busy_crossing = accept_crossing + JTP_XING_W'(ctrl_i.age_margin);
  assign head_age      = busy_crossing - head.crossing;
  assign head_old      = head_age >= JTP_XING_W'(JTP_RING_DEPTH);

  // The level counts the accept in stage a and the one on the port, so busy rises in the cycle
  // after the accept that reaches the busy level. Both compares are made ahead and the port only
  // selects one, to keep the input path short. A port accept that will find the queue full adds
  // nothing.
  assign busy_level    = ctrl_i.queue_busy_level;
  assign level_ahead   = queue_level + JTP_QCOUNT_W'(accept_queued);
  assign level_next    = level_ahead + JTP_QCOUNT_W'(level_ahead != QueueDepth);
  assign busy_ahead    = level_ahead >= busy_level;
  assign busy_next     = level_next >= busy_level;
  assign queue_busy    = accept_i ? busy_next : busy_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
    end else begin
      busy_q <= !ctrl_i.enable || queue_busy || (head_valid && !head.expired && head_old);
    end
  end

  assign busy_o = busy_q;

  // counter events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= '0;
      events_q.accepted <= accept_queued;
      events_q.accept_lost <= accept_dropped;
      events_q.evid_mismatch <= accept_queued && evid_jump;
      events_q.timing_error <= irregular || ignored_q;
      events_q.busy_crossing <= strobe_taken && busy_q;
    end
  end

  assign events_o = events_q;

  // assertions
  logic [JTP_XING_W-1:0] start_step;
  logic [JTP_XING_W-1:0] lead_seen;

  assign start_step = processed - latest_crossing;
  assign lead_seen  = crossing_next - latest_crossing;

  initial begin
    assert (Pairs >= 1 && Pairs <= (1 << JTP_PAIR_W));
  end

  // the crossing started for processing only moves forward
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start && started && started_lead != LeadFar |->
                   start_step != '0 && !start_step[JTP_XING_W-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   started_lead != LeadFar |-> started && lead_seen == JTP_XING_W'(started_lead));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sched_o.valid && sched_o.first |-> sched_o.pair == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sched_o.valid && sched_o.last |-> sched_o.pair == LastPair);

  // pairs of one crossing follow each other until the last or the next strobe
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sched_o.valid && !sched_o.last && !strobe_o |=> sched_o.valid && !sched_o.first);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_held |=> $stable(sched_o.crossing));

  // close queue bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_fire |-> close_count != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(close_count) <= CloseDepth);

  // closes never overlap the real-time words of the previous valid crossing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   close_o.valid && close_o.record_valid |=>
                   !close_o.valid ##1 !close_o.valid ##1 !close_o.valid);

  // an entry on its way in holds its reservation
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_valid |-> queue_level != '0);

  // busy is high while the accept that brings the queue to the busy level still reserves its
  // entry, and never lags the level
  assign level_after_accept = queue_level + 1'b1 - JTP_QCOUNT_W'(head_pop_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_queued && level_after_accept >= busy_level && $stable(
      busy_level
  ) |-> busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_level >= busy_level && $stable(
      busy_level
  ) |-> busy_o);

  // ALIGN must hold while enabled, or crossings would be skipped with no expiry
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.enable |-> $stable(ctrl_i.align));

endmodule
