module sch_trigger_sync
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type accept_t = sch_accept_t,
    parameter type link_state_t = sch_link_state_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned Pipes = CFG.pipelines
) (
    input logic clk_i,
    input logic rst_ni,

    // timing interface
    input logic strobe_i,
    input logic [SCH_BCID_W-1:0] strobe_bcid_i,
    input logic [SCH_EVID_W-1:0] strobe_evid_i,
    input logic accept_i,
    input logic [SCH_BCID_W-1:0] accept_bcid_i,
    input logic [SCH_EVID_W-1:0] accept_evid_i,

    // configuration and link state
    input sch_global_ctrl_t gctrl_i,
    input logic swap_arm_i,
    input link_state_t [Links-1:0] link_state_i,
    input logic [Links-1:0] link_busy_next_i,

    // queue readers and fragment completion
    input logic [Links-1:0][SCH_QPTR_W-1:0] builder_ptr_i,
    input logic [Pipes-1:0] commit_valid_i,
    input logic [Pipes-1:0] commit_bank_i,

    // crossing timebase
    output logic xing_tick_o,
    output logic [SCH_XING_W-1:0] xing_o,
    output logic [SCH_BCID_W-1:0] xing_bcid_o,

    // accept queue
    output accept_t [SCH_ACCEPT_DEPTH-1:0] queue_entry_o,
    output logic [SCH_ACCEPT_DEPTH-1:0] queue_expired_o,
    output logic [SCH_ACCEPT_DEPTH-1:0][SCH_DELAY_W:0] queue_split_o,
    output logic [SCH_QPTR_W-1:0] queue_wr_ptr_o,

    // busy, status and counters
    output logic [3:0] link_busy_level_o,
    output logic busy_o,
    output sch_sync_status_t status_o,
    output sch_global_count_t count_o
);

  localparam int unsigned GapW = 4;
  localparam logic [GapW-1:0] StrobePeriod = GapW'(8);
  localparam int unsigned GuardW = $clog2(SCH_RING_DEPTH);
  localparam int unsigned LevelW = $clog2(SCH_ACCEPT_DEPTH + 1);
  localparam int unsigned PopW = $clog2(SCH_MAX_LINKS + 1);
  localparam int unsigned CommitW = $clog2(SCH_MAX_PIPES + 1);
  localparam int unsigned FlightW = 3;
  localparam logic [LevelW-1:0] QueueDepth = LevelW'(SCH_ACCEPT_DEPTH);
  localparam int unsigned MinWindow = 5;

  // Bits are counted in groups of four and then added as a tree, which keeps the adder depth at
  // four.
  function automatic logic [PopW-1:0] popcount(logic [SCH_MAX_LINKS-1:0] mask);
    logic [3:0][2:0] group;
    for (int g = 0; g < 4; g++) begin
      group[g] = (3'(mask[4*g]) + 3'(mask[4*g+1])) + (3'(mask[4*g+2]) + 3'(mask[4*g+3]));
    end
    return (PopW'(group[0]) + PopW'(group[1])) + (PopW'(group[2]) + PopW'(group[3]));
  endfunction

  // configuration as seen by strobes and accepts
  sch_global_ctrl_t gctrl_q;
  sch_global_ctrl_t gctrl_qq;
  logic swap_arm_q;

  // timebase
  logic [SCH_EVID_W-1:0] announced_evid;

  // strobe regularity
  logic strobe_seen;
  logic crossing_open;
  logic [GapW-1:0] strobe_gap;
  logic [SCH_BCID_W-1:0] last_bcid;
  logic [SCH_BCID_W-1:0] next_bcid;
  logic strobe_irregular;
  logic guard_active;
  logic [GuardW-1:0] guard_age;
  logic [SCH_XING_W-1:0] guard_xing;

  // stage 1, accept taken
  logic accept_q;
  logic [SCH_BCID_W-1:0] accept_bcid_q;
  logic [SCH_EVID_W-1:0] accept_evid_q;
  logic accept_taken;
  logic accept_queued;
  logic accept_dropped;
  logic evid_jump;
  logic [SCH_EVID_W-1:0] swap_distance;
  logic swap_now;
  logic [SCH_BCID_W:0] bcid_back;
  logic [SCH_BCID_W-1:0] bcid_wrapped;
  logic [SCH_BCID_W-1:0] distance;
  logic lost_pending;
  logic swap_armed;
  logic active_bank;

  // stage 2, window start
  logic locate_valid;
  logic [SCH_EVID_W-1:0] locate_evid;
  logic [SCH_BCID_W-1:0] locate_bcid;
  logic locate_bank;
  logic locate_evid_jump;
  logic locate_accepts_lost;
  logic locate_window_lost;
  logic [SCH_SEQ_W-1:0] locate_seq;
  logic [SCH_XING_W-1:0] locate_xing;
  logic [SCH_BCID_W-1:0] locate_distance;
  link_state_t [Links-1:0] locate_state;
  sch_bank_ctrl_t locate_bank_ctrl;
  logic [SCH_XING_W-1:0] locate_offset;
  logic [SCH_XING_W-1:0] locate_start;
  accept_t locate_entry;

  // stage 3, live mask and queue write
  logic admit_valid;
  accept_t admit_entry;
  link_state_t [Links-1:0] admit_state;
  logic admit_guard;
  logic [SCH_XING_W-1:0] admit_guard_xing;
  logic [SCH_XING_W-1:0] guard_delta;
  logic [Links-1:0][SCH_XING_W-1:0] since_delta;
  logic [Links-1:0] admit_live;
  accept_t push_entry;

  // stages 4 and 5, bank counts
  logic tally_valid;
  logic tally_bank;
  logic [Links-1:0] tally_live;
  logic charge_valid;
  logic charge_bank;
  logic [PopW-1:0] charge_links;
  logic [1:0][CommitW-1:0] bank_commits;
  logic [1:0][SCH_BANK_COUNT_W-1:0] bank_count;
  logic [1:0] bank_in_flight;
  logic [1:0] bank_idle;
  logic enable_seen;
  logic arm_seen;
  logic drained;

  // queue
  logic [LevelW-1:0] queue_level;
  logic [LevelW-1:0] queue_level_next;
  logic queue_full;
  logic queue_busy;

  // busy
  logic accept_next_queued;
  logic [LevelW-1:0] queue_level_ahead;
  logic queue_busy_next;
  logic [FlightW-1:0] accepts_in_flight;
  logic [Links-1:0] link_active;
  logic busy_q;

  // configuration pipeline

  // Accepts and strobes act on the configuration from before their own cycle. The registers
  // show a write in the cycle that answers it, so two stages are needed here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gctrl_q <= '0;
      gctrl_qq <= '0;
      swap_arm_q <= 1'b0;
    end else begin
      gctrl_q <= gctrl_i;
      gctrl_qq <= gctrl_q;
      swap_arm_q <= swap_arm_i;
    end
  end

  // crossing timebase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xing_tick_o <= 1'b0;
      xing_o <= '0;
      xing_bcid_o <= '0;
      announced_evid <= '0;
    end else begin
      xing_tick_o <= strobe_i;
      if (strobe_i) begin
        xing_o <= xing_o + 1'b1;
        xing_bcid_o <= strobe_bcid_i;
        announced_evid <= strobe_evid_i;
      end
    end
  end

  // strobe regularity
  assign next_bcid = (last_bcid == gctrl_qq.orbit - 1'b1) ? '0 : last_bcid + 1'b1;
  assign strobe_irregular = xing_tick_o && strobe_seen &&
                            (strobe_gap != StrobePeriod || xing_bcid_o != next_bcid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_seen <= 1'b0;
      strobe_gap  <= '0;
      last_bcid   <= '0;
    end else if (xing_tick_o) begin
      strobe_seen <= 1'b1;
      strobe_gap  <= GapW'(1);
      last_bcid   <= xing_bcid_o;
    end else if (strobe_gap != '1) begin
      strobe_gap <= strobe_gap + 1'b1;
    end
  end

  // guard after an irregular strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_active <= 1'b0;
      guard_age <= '0;
      guard_xing <= '0;
    end else if (strobe_irregular) begin
      guard_active <= 1'b1;
      guard_age <= '0;
      guard_xing <= xing_o;
    end else if (xing_tick_o && guard_active) begin
      guard_age <= guard_age + 1'b1;
      if (guard_age == '1) begin
        guard_active <= 1'b0;
      end
    end
  end

  // stage 1, accept taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept_i;
    end
  end

  always_ff @(posedge clk_i) begin
    accept_bcid_q <= accept_bcid_i;
    accept_evid_q <= accept_evid_i;
  end

  assign accept_taken = accept_q && gctrl_qq.enable;
  assign accept_queued = accept_taken && !queue_full;
  assign accept_dropped = accept_taken && queue_full;

  // An accept before the first strobe has no crossing to be found in and no announced event ID to
  // be compared with, so it is queued window-lost. A strobe in the accept's own cycle opens one.
  assign crossing_open = strobe_seen || xing_tick_o;
  assign evid_jump = crossing_open && accept_evid_q != announced_evid;

  // swap at the named event, modulo 2^24
  assign swap_distance = accept_evid_q - gctrl_qq.swap_evid;
  assign swap_now = accept_queued && swap_armed && !swap_distance[SCH_EVID_W-1];

  // crossings back to the accepted one, modulo the orbit
  assign bcid_back = {1'b0, xing_bcid_o} - {1'b0, accept_bcid_q};
  assign bcid_wrapped = bcid_back[SCH_BCID_W-1:0] + gctrl_qq.orbit;
  assign distance = bcid_back[SCH_BCID_W] ? bcid_wrapped : bcid_back[SCH_BCID_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_armed   <= 1'b0;
      active_bank  <= 1'b0;
      lost_pending <= 1'b0;
    end else begin
      swap_armed <= (swap_armed && !swap_now) || swap_arm_q;
      if (swap_now) begin
        active_bank <= !active_bank;
      end
      lost_pending <= accept_dropped || (lost_pending && !accept_queued);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_valid <= 1'b0;
    end else begin
      locate_valid <= accept_queued;
    end
  end

  // accept sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_seq <= '0;
    end else if (locate_valid) begin
      locate_seq <= locate_seq + 1'b1;
    end
  end

  // The link state is sampled a cycle after the accept, which with the ingress's own register
  // gives the state from before the accept's cycle.
  always_ff @(posedge clk_i) begin
    locate_evid <= accept_evid_q;
    locate_bcid <= accept_bcid_q;
    locate_bank <= active_bank ^ swap_now;
    locate_evid_jump <= evid_jump;
    locate_accepts_lost <= lost_pending;
    locate_window_lost <= !crossing_open;
    locate_xing <= xing_o;
    locate_distance <= distance;
    locate_state <= link_state_i;
  end

  // stage 2, window start
  assign locate_bank_ctrl = gctrl_qq.bank[locate_bank];
  assign locate_offset = {
    {(SCH_XING_W - SCH_OFFSET_W) {locate_bank_ctrl.offset[SCH_OFFSET_W-1]}}, locate_bank_ctrl.offset
  };
  assign locate_start = locate_xing - SCH_XING_W'(locate_distance) + locate_offset;

  always_comb begin
    locate_entry = '0;
    locate_entry.evid = locate_evid;
    locate_entry.bcid = locate_bcid;
    locate_entry.start = locate_start;
    locate_entry.window = locate_bank_ctrl.window;
    locate_entry.bank = locate_bank;
    locate_entry.seq = locate_seq;
    locate_entry.evid_jump = locate_evid_jump;
    locate_entry.accepts_lost = locate_accepts_lost;
    locate_entry.window_lost = locate_window_lost;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_valid <= 1'b0;
    end else begin
      admit_valid <= locate_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    admit_entry <= locate_entry;
    admit_state <= locate_state;
    admit_guard <= guard_active;
    admit_guard_xing <= guard_xing;
  end

  // stage 3, live mask

  // an event without a window start skips the joining check
  always_comb begin
    for (int l = 0; l < Links; l++) begin
      since_delta[l] = admit_entry.start - admit_state[l].clean_since;
      admit_live[l] = admit_state[l].active &&
                      (admit_entry.window_lost || !admit_state[l].joining ||
                       !since_delta[l][SCH_XING_W-1]);
    end
  end

  assign guard_delta = admit_entry.start - admit_guard_xing;

  always_comb begin
    push_entry = admit_entry;
    push_entry.live = SCH_MAX_LINKS'(admit_live);
    push_entry.strobe_error = admit_guard && guard_delta[SCH_XING_W-1];
  end

  // accept queue

  // The queue marks entries queued before an irregular strobe, including accepts that are still
  // in stages 2 and 3 when it comes.
  sch_accept_queue #(
      .CFG(CFG),
      .accept_t(accept_t)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reserve_i    (accept_queued),
      .push_i       (admit_valid),
      .push_entry_i (push_entry),
      .xing_i       (xing_o),
      .strike_i     (strobe_irregular),
      .strike_xing_i(xing_o),
      .builder_ptr_i(builder_ptr_i),
      .entry_o      (queue_entry_o),
      .expired_o    (queue_expired_o),
      .split_o      (queue_split_o),
      .head_o       (queue_wr_ptr_o),
      .level_o      (queue_level),
      .level_next_o (queue_level_next),
      .full_o       (queue_full)
  );

  // stages 4 and 5, link events a bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_valid  <= 1'b0;
      charge_valid <= 1'b0;
    end else begin
      tally_valid  <= admit_valid;
      charge_valid <= tally_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    tally_bank   <= admit_entry.bank;
    tally_live   <= admit_live;
    charge_bank  <= tally_bank;
    charge_links <= popcount(SCH_MAX_LINKS'(tally_live));
  end

  always_comb begin
    bank_commits = '0;
    for (int p = 0; p < Pipes; p++) begin
      if (commit_valid_i[p]) begin
        bank_commits[commit_bank_i[p]] = bank_commits[commit_bank_i[p]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_count <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        bank_count[b] <= bank_count[b] +
            ((charge_valid && charge_bank == b[0]) ? SCH_BANK_COUNT_W'(charge_links) : '0) -
            SCH_BANK_COUNT_W'(bank_commits[b]);
      end
    end
  end

  // bank idle

  // Enable and arm are taken from every stage that could still carry them, because a store
  // checked against a stale idle bit would land in a bank that an accept has just taken.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_in_flight[b] = (locate_valid && locate_bank == b[0]) ||
                          (admit_valid && admit_entry.bank == b[0]) ||
                          (tally_valid && tally_bank == b[0]) ||
                          (charge_valid && charge_bank == b[0]);
    end
  end

  assign enable_seen = gctrl_i.enable || gctrl_q.enable || gctrl_qq.enable;
  assign arm_seen = swap_arm_i || swap_arm_q || swap_armed;
  assign drained = !enable_seen && bank_count == '0 && bank_in_flight == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_idle <= '1;
    end else begin
      for (int b = 0; b < 2; b++) begin
        bank_idle[b] <= drained || (active_bank != b[0] && !arm_seen && bank_count[b] == '0 &&
                                    !bank_in_flight[b]);
      end
    end
  end

  // busy
  always_comb begin
    for (int l = 0; l < Links; l++) begin
      link_active[l] = link_state_i[l].active;
    end
  end

  assign queue_busy = queue_level >= gctrl_qq.queue_busy_level;

  // Busy is registered from the next queue level and the accept on accept_i, so an accept raises
  // it in the next cycle. An accept is queued in the cycle after it arrives unless the queue is
  // full by then.
  assign accept_next_queued = accept_i && gctrl_q.enable && (queue_level_next != QueueDepth);
  assign queue_level_ahead = queue_level_next + LevelW'(accept_next_queued);
  assign queue_busy_next = queue_level_ahead >= gctrl_q.queue_busy_level;

  // Builders count queue entries only, so the accepts taken and not yet written to the queue
  // lower the link busy level that they compare with.
  assign accepts_in_flight = FlightW'(accept_next_queued) + FlightW'(accept_queued) +
                             FlightW'(locate_valid) + FlightW'(admit_valid);
  assign link_busy_level_o = (4'(accepts_in_flight) >= gctrl_i.link_busy_level) ? '0 :
                             gctrl_i.link_busy_level - 4'(accepts_in_flight);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
    end else begin
      busy_q <= !gctrl_qq.enable || queue_busy_next || |(link_active & link_busy_next_i);
    end
  end

  assign busy_o = busy_q;

  // status and counter pulses
  always_comb begin
    status_o = '0;
    status_o.active_bank = active_bank;
    status_o.swap_armed = swap_armed;
    status_o.bank_idle = bank_idle;
    status_o.bank_count = bank_count;
    status_o.queue_level = queue_level;
    status_o.queue_busy = queue_busy;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else begin
      count_o.accept <= accept_queued;
      count_o.accept_lost <= accept_dropped;
      count_o.evid_mismatch <= accept_queued && evid_jump;
      count_o.timing_error <= strobe_irregular;
    end
  end

  // amplitude minimum is used elsewhere, and the link busy level is taken from gctrl_i
  logic unused_gctrl;
  assign unused_gctrl = ^{gctrl_qq.amp_min, gctrl_qq.link_busy_level};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(queue_level) >= 32'(locate_valid) + 32'(admit_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   admit_valid |-> admit_entry.window >= SCH_WIN_W'(MinWindow) &&
                                   admit_entry.window <= SCH_WIN_W'(CFG.max_window));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gctrl_qq.enable |=> busy_o);

  // a bank never completes more link events than it was charged with
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(bank_commits[b]) <= 32'(bank_count[b]) +
                     ((charge_valid && charge_bank == b[0]) ? 32'(charge_links) : 0));
  end

  // an accept never takes an idle bank
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_queued |-> !bank_idle[active_bank ^ swap_now]);

  // a joining link is never live for a window that starts before its clean-since crossing
  for (genvar l = 0; l < Links; l++) begin : g_join_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     admit_valid && !admit_entry.window_lost && admit_state[l].joining &&
                     since_delta[l][SCH_XING_W-1] |-> !push_entry.live[l]);
  end

  // an accept before the first strobe is queued window-lost, with no event ID jump or strobe error
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_queued && !crossing_open |=> locate_valid && locate_window_lost);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   locate_valid && locate_window_lost |-> !strobe_seen);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   admit_valid && admit_entry.window_lost |->
                   !push_entry.evid_jump && !push_entry.strobe_error);

  // busy in the cycle after the accept that brings the queue to its busy level
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_next_queued |=> accept_queued);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept_next_queued |=> !accept_queued);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_queued && 32'(queue_level) + 1 >= 32'(gctrl_qq.queue_busy_level) |->
                   busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !busy_o |->
                   32'(queue_level) + 32'(accept_queued) < 32'(gctrl_qq.queue_busy_level));

  // an active link's busy reaches combined busy in the cycle that it rises
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |(link_active & link_busy_next_i) |=> busy_o);

  // an accept lowers the link busy level in its own cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_next_queued && gctrl_i.link_busy_level != '0 |->
                   link_busy_level_o < gctrl_i.link_busy_level);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(link_busy_level_o) + 32'(accepts_in_flight) >=
                   32'(gctrl_i.link_busy_level));

endmodule
