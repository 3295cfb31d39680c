module sch_jtp_link_ingress
  import sch_jtp_pkg::*;
#(
    parameter int unsigned LINK = 0,
    parameter type link_ctrl_t = sch_jtp_link_ctrl_t,
    parameter type link_state_t = sch_jtp_link_state_t,
    parameter type link_events_t = sch_jtp_link_events_t,
    parameter type row_t = sch_jtp_row_t,
    parameter type row_status_t = sch_jtp_row_status_t,
    parameter type sched_t = sch_jtp_sched_t,
    parameter type ring_req_t = sch_jtp_ring_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // tower link
    input logic frame_valid_i,
    input logic [JTP_AXI_W-1:0] frame_data_i,
    input logic frame_error_i,

    // control
    input link_ctrl_t ctrl_i,
    input logic delay_write_i,
    input logic [JTP_BCID_W-1:0] orbit_i,
    input logic [JTP_ALIGN_W-1:0] align_i,

    // crossing timebase and schedule
    input logic strobe_i,
    input logic [JTP_XING_W-1:0] crossing_i,
    input logic [JTP_BCID_W-1:0] crossing_bcid_i,
    input sched_t sched_i,
    output row_t proc_row_o,

    // readout reads
    input ring_req_t ring_req_i,
    output logic ring_grant_o,
    output row_t ring_row_o,

    // health
    output link_state_t  state_o,
    output link_events_t events_o
);

  localparam int unsigned RowW = $bits(row_t);
  localparam int unsigned CountW = JTP_COUNT_W;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [JTP_PAIR_W-1:0] LinkPair = JTP_PAIR_W'(LINK / 2);
  localparam int unsigned JoinW = 6;
  localparam logic signed [JoinW-1:0] JoinMax = JoinW'(16);

  function automatic logic [CountW-1:0] saturating_increment(logic [CountW-1:0] value);
    return (value == CountMax) ? value : value + 1'b1;
  endfunction

  // registered frame
  logic frame_valid_q;
  logic frame_error_q;
  jtp_column_t frame_towers_q;
  logic [JTP_BCID_BYTE_W-1:0] frame_bcid_q;

  // open interval
  logic interval_open;
  logic held_valid;
  logic held_extra;
  logic held_error;
  jtp_column_t held_towers;
  logic [JTP_BCID_BYTE_W-1:0] held_bcid;

  // closing row
  logic [JTP_DELAY_W-1:0] delay;
  logic close;
  logic [JTP_XING_W-1:0] row_crossing;
  logic bcid_borrow;
  logic [JTP_BCID_BYTE_W-1:0] expected_bcid;
  row_status_t row_status;
  row_t row;
  logic row_errored;

  // write register and ring port
  logic pending;
  row_t pending_row;
  logic [JTP_RING_AW-1:0] pending_slot;
  logic proc_read;
  logic [JTP_RING_AW-1:0] proc_slot;
  logic proc_hit;
  logic proc_hit_q;
  logic write_now;
  logic ring_refused;
  logic ram_en;
  logic [JTP_RING_AW-1:0] ram_addr;
  row_t ram_rdata;

  // health state
  logic enabled;
  logic quarantined;
  logic joining;
  logic cause_forced;
  logic cause_stuck;
  logic cause_score;
  logic [CountW-1:0] score;
  logic [CountW-1:0] clean_run;
  logic [CountW-1:0] missing_run;
  logic [JTP_XING_W-1:0] run_start;
  logic [JTP_XING_W-1:0] first_crossing;
  logic signed [JoinW-1:0] join_distance;

  // health update
  logic enable_rise;
  logic scored;
  logic counted;
  logic [CountW:0] score_raised;
  logic [CountW-1:0] score_lowered;
  logic [CountW-1:0] score_up;
  logic [CountW-1:0] score_down;
  logic score_hit_up;
  logic score_hit_down;
  logic [CountW-1:0] missing_raised;
  logic stuck_hit;
  logic [CountW-1:0] rejoin_target;
  logic [CountW-1:0] clean_next;
  logic clean_reaches;
  logic run_fresh;
  logic [JTP_XING_W-1:0] run_start_next;
  logic set_forced;
  logic set_stuck;
  logic set_score;
  logic rejoin;
  logic entering;
  logic signed [JoinW-1:0] align;
  logic signed [JoinW-1:0] enable_distance;
  logic signed [JoinW-1:0] rejoin_distance;
  logic signed [JoinW-1:0] strobe_distance;
  logic signed [JoinW-1:0] run_capped;
  logic signed [JoinW-1:0] run_distance;

  link_events_t events_q;

  // registered frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
    end else begin
      frame_valid_q <= frame_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    frame_error_q  <= frame_error_i;
    frame_towers_q <= frame_data_i[JTP_TOWERS_W-1:0];
    frame_bcid_q   <= frame_data_i[JTP_AXI_W-1-:JTP_BCID_BYTE_W];
  end

  // open interval

  // the frame register matches the strobe register of the timing unit, so a frame in the port
  // cycle of a strobe joins the interval that the strobe opens
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_open <= 1'b0;
      held_valid <= 1'b0;
      held_extra <= 1'b0;
    end else if (strobe_i) begin
      interval_open <= 1'b1;
      held_valid <= frame_valid_q;
      held_extra <= 1'b0;
    end else if (frame_valid_q) begin
      held_valid <= 1'b1;
      held_extra <= held_extra || held_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_valid_q && (strobe_i || !held_valid)) begin
      held_error  <= frame_error_q;
      held_towers <= frame_towers_q;
      held_bcid   <= frame_bcid_q;
    end
  end

  // closing row
  assign delay = ctrl_i.delay;
  assign close = strobe_i && interval_open;
  assign row_crossing = crossing_i - JTP_XING_W'(delay);

  // low byte of (B - d) mod orbit
  assign bcid_borrow = crossing_bcid_i < JTP_BCID_W'(delay);
  assign expected_bcid = crossing_bcid_i[JTP_BCID_BYTE_W-1:0] - JTP_BCID_BYTE_W'(delay) +
                         (bcid_borrow ? orbit_i[JTP_BCID_BYTE_W-1:0] : '0);

  always_comb begin
    row_status = '0;
    row_status.missing = !held_valid;
    row_status.frame_error = held_valid && held_error;
    row_status.bcid_mismatch = held_valid && held_bcid != expected_bcid;
    row_status.second_frame = held_extra;

    row = '0;
    row.status = row_status;
    row.towers = held_valid ? held_towers : '0;
  end

  assign row_errored = |row_status;

  // ring port: processing read, then the row write, then readout reads
  assign proc_read = sched_i.valid && sched_i.pair == LinkPair;
  assign proc_slot = sched_i.crossing[JTP_RING_AW-1:0];
  assign proc_hit = proc_read && pending && pending_slot == proc_slot;
  assign write_now = pending && !proc_read;
  assign ring_grant_o = ring_req_i.valid && !proc_read && !write_now;
  assign ring_refused = ring_req_i.valid && !ring_grant_o;

  assign ram_en = proc_read || pending || ring_req_i.valid;

  always_comb begin
    if (proc_read) begin
      ram_addr = proc_slot;
    end else if (write_now) begin
      ram_addr = pending_slot;
    end else begin
      ram_addr = ring_req_i.slot;
    end
  end

  sch_ram_1p #(
      .DEPTH(JTP_RING_DEPTH),
      .WIDTH(RowW)
  ) u_ring (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (write_now),
      .addr_i (ram_addr),
      .wdata_i(pending_row),
      .rdata_o(ram_rdata)
  );

  // one register is enough, because closes are at least two cycles apart and a write waits at
  // most one cycle for the processing read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending <= 1'b0;
      proc_hit_q <= 1'b0;
    end else begin
      pending <= close || (pending && !write_now);
      proc_hit_q <= proc_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close) begin
      pending_row  <= row;
      pending_slot <= row_crossing[JTP_RING_AW-1:0];
    end
  end

  // the bypassed row is still in the write register in the cycle after the read, because no
  // close can come in the cycle of a hit
  assign proc_row_o = proc_hit_q ? pending_row : ram_rdata;
  assign ring_row_o = ram_rdata;

  // health update
  assign enable_rise = ctrl_i.enable && !enabled;
  assign scored = close && ctrl_i.enable;
  assign counted = scored && !delay_write_i;

  // score
  assign score_raised = {1'b0, score} + (CountW + 1)'(ctrl_i.error_weight);
  assign score_lowered = (score == '0) ? '0 : score - 1'b1;
  assign score_hit_up = score_raised >= {1'b0, ctrl_i.error_limit};
  assign score_hit_down = score_lowered >= ctrl_i.error_limit;
  assign score_up = score_hit_up ? ctrl_i.error_limit : score_raised[CountW-1:0];
  assign score_down = score_hit_down ? ctrl_i.error_limit : score_lowered;

  // stuck run
  assign missing_raised = saturating_increment(missing_run);
  assign stuck_hit = (ctrl_i.stuck_limit != '0) && (missing_raised >= ctrl_i.stuck_limit);

  // clean run
  assign rejoin_target = (ctrl_i.rejoin_count == '0) ? CountW'(1) : ctrl_i.rejoin_count;

  always_comb begin
    clean_next = clean_run;
    if (counted) begin
      clean_next = row_errored ? '0 : saturating_increment(clean_run);
    end
    if (delay_write_i) begin
      clean_next = '0;
    end
  end

  assign clean_reaches = clean_next >= rejoin_target;
  assign run_fresh = counted && !row_errored && clean_run == '0;
  assign run_start_next = run_fresh ? row_crossing : run_start;

  // quarantine and rejoin
  assign set_forced = ctrl_i.enable && ctrl_i.force_quarantine;
  assign set_stuck = scored && row_status.missing && stuck_hit;
  assign set_score = scored && (ctrl_i.error_limit != '0) &&
                     (row_errored ? score_hit_up : score_hit_down);
  // a score cause raised by a limit written under the score never holds off the rejoin, even
  // at the strobe that raises it
  assign rejoin = counted && (quarantined || set_score) && !ctrl_i.force_quarantine &&
                  ctrl_i.auto_rejoin && clean_reaches;
  assign entering = !quarantined && (set_forced || set_stuck || set_score);

  // join distance K - S, stopped at 16
  assign align = JoinW'(align_i);
  assign enable_distance = JoinW'(delay) - JoinW'(1);
  assign strobe_distance = (join_distance < JoinMax) ? join_distance + JoinW'(1) : JoinMax;

  // a rejoin always counts a clean row, so its run R is clean_run + 1. R + d is formed from
  // clean_run capped first, which keeps it clear of the incrementer and of any wrap
  assign run_capped = (clean_run >= CountW'(JoinMax)) ? JoinMax : JoinW'(clean_run);
  assign run_distance = run_capped + JoinW'(delay) + JoinW'(1);
  assign rejoin_distance = (run_distance > JoinMax) ? JoinMax : run_distance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled <= 1'b0;
      quarantined <= 1'b0;
      joining <= 1'b0;
      cause_forced <= 1'b0;
      cause_stuck <= 1'b0;
      cause_score <= 1'b0;
      score <= '0;
      clean_run <= '0;
      missing_run <= '0;
      run_start <= '0;
      first_crossing <= '0;
      join_distance <= '0;
    end else begin
      enabled <= ctrl_i.enable;
      if (!ctrl_i.enable) begin
        quarantined <= 1'b0;
        joining <= 1'b0;
        cause_forced <= 1'b0;
        cause_stuck <= 1'b0;
        cause_score <= 1'b0;
        score <= '0;
        clean_run <= '0;
        missing_run <= '0;
      end else begin
        clean_run <= clean_next;
        run_start <= run_start_next;
        if (scored) begin
          score <= row_errored ? score_up : score_down;
          missing_run <= row_status.missing ? missing_raised : '0;
        end

        if (rejoin) begin
          quarantined <= 1'b0;
          cause_forced <= 1'b0;
          cause_stuck <= 1'b0;
          cause_score <= 1'b0;
          score <= '0;
        end else begin
          quarantined  <= quarantined || set_forced || set_stuck || set_score;
          cause_forced <= cause_forced || set_forced;
          cause_stuck  <= cause_stuck || set_stuck;
          cause_score  <= cause_score || set_score;
        end

        // joining is recomputed at every strobe, not only cleared, because ALIGN can be raised
        // while the global enable is clear. an enable counts a strobe in its own cycle, and its
        // G = d - 1 is always below A
        if (enable_rise) begin
          joining <= 1'b1;
          join_distance <= enable_distance;
          first_crossing <= crossing_i + JTP_XING_W'(strobe_i) + 1'b1 - JTP_XING_W'(delay);
        end else if (rejoin) begin
          joining <= rejoin_distance < align;
          join_distance <= rejoin_distance;
          first_crossing <= run_start_next;
        end else if (strobe_i) begin
          joining <= strobe_distance < align;
          join_distance <= strobe_distance;
        end
      end
    end
  end

  // state
  always_comb begin
    state_o = '0;
    state_o.enabled = enabled;
    state_o.quarantined = quarantined;
    state_o.joining = joining;
    state_o.cause_forced = cause_forced;
    state_o.cause_stuck = cause_stuck;
    state_o.cause_score = cause_score;
    state_o.score = score;
    state_o.clean_run = clean_run;
    state_o.first_crossing = first_crossing;
  end

  // counter events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.frame <= frame_valid_q;
      events_q.errored <= scored && row_errored;
      events_q.quarantine <= entering;
    end
  end

  assign events_o = events_q;

  // only the low byte of the orbit takes part in the bcid check, and the prep reads the rest of
  // the schedule
  logic unused_inputs;
  assign unused_inputs = ^{orbit_i[JTP_BCID_W-1:JTP_BCID_BYTE_W], sched_i.first, sched_i.last,
                           sched_i.bank};

  // assertions
  initial begin
    assert (LINK < JTP_MAX_LINKS);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   quarantined == (cause_forced || cause_stuck || cause_score));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !enabled |-> !quarantined && !joining && score == '0 && clean_run == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_extra |-> held_valid);

  // the one write register relies on closes and processing reads never in consecutive cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni) close |=> !close);
  assert property (@(posedge clk_i) disable iff (!rst_ni) proc_read |=> !proc_read);

  // one row write a close, never lost to the next close
  assert property (@(posedge clk_i) disable iff (!rst_ni) close |-> !pending || write_now);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending && proc_read |=> write_now);

  // a refused readout read is held with its slot, or withdrawn when its entry expires
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_refused |=> $stable(
      ring_req_i
  ) || !ring_req_i.valid);

  // the bypass holds its row for the cycle after the read, and a close never names the slot read
  assert property (@(posedge clk_i) disable iff (!rst_ni) proc_hit |-> !close);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   proc_read && close |-> row_crossing[JTP_RING_AW-1:0] != proc_slot);

  // join distance within -1 to 16, equal to K - S until it stops, and no joining past it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   join_distance >= -1 && join_distance <= JoinMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enabled && join_distance < JoinMax |->
                   crossing_i - first_crossing == JTP_XING_W'(join_distance));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   strobe_i && ctrl_i.enable |=> joining == (join_distance < $past(
      align
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_distance == JoinMax |-> !joining);

  // only an enable or a rejoin moves G back, so a rewrite that keeps the enable set leaves it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enabled && !rejoin |=> join_distance >= $past(
      join_distance
  ));

  // the clean run stops at its largest value instead of wrapping
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clean_run == CountMax && counted && !row_errored |=> clean_run == CountMax);

  // the delay moves only with its write pulse
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(delay) |-> $past(delay_write_i));

endmodule
