module sch_link_ingress
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type link_ctrl_t = sch_link_ctrl_t,
    parameter type link_state_t = sch_link_state_t,
    parameter type link_health_t = sch_link_health_t,
    parameter type ring_req_t = sch_ring_req_t,
    parameter type row_status_t = sch_row_status_t,
    localparam int unsigned SamplesW = sch_samples_w(CFG),
    localparam int unsigned FrameW = sch_frame_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    // front-end link
    input logic frame_valid_i,
    input logic [FrameW-1:0] frame_data_i,
    input logic frame_error_i,

    // crossing timebase and control
    input logic xing_tick_i,
    input logic [SCH_XING_W-1:0] xing_i,
    input logic [SCH_BCID_W-1:0] xing_bcid_i,
    input logic [SCH_BCID_W-1:0] orbit_i,
    input link_ctrl_t ctrl_i,
    input logic delay_commit_i,
    input logic delay_write_i,

    // health
    output link_state_t state_o,
    output link_health_t health_o,
    output logic errored_o,
    output logic [SCH_XING_W-1:0] written_xing_o,

    // ring read port
    input ring_req_t ring_req_i,
    output logic ring_gnt_o,
    output logic [SamplesW-1:0] ring_rdata_o,
    output row_status_t ring_rstatus_o
);

  localparam int unsigned StatusW = $bits(row_status_t);
  localparam int unsigned RowW = SamplesW + StatusW;
  localparam int unsigned CountW = 16;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [SCH_XING_W-1:0] JoinSpan = SCH_XING_W'(SCH_JOIN_SPAN);
  localparam int unsigned HealthW = 8 + 2 * CountW;

  function automatic logic [CountW-1:0] saturating_increment(logic [CountW-1:0] value);
    return (value == CountMax) ? value : value + 1'b1;
  endfunction

  // registered inputs
  logic frame_valid_q;
  logic [FrameW-1:0] frame_data_q;
  logic frame_error_q;
  link_ctrl_t ctrl_q;
  logic delay_write_q;
  logic [SCH_BCID_BYTE_W-1:0] orbit_byte_q;

  // health fields one stage later
  logic [7:0] error_weight_q;
  logic [15:0] error_limit_q;
  logic [15:0] stuck_limit_q;
  logic [15:0] rejoin_count_q;
  logic force_quarantine_q;
  logic auto_rejoin_q;

  // open interval
  logic interval_open;
  logic held_valid;
  logic held_extra;
  logic held_error;
  logic [FrameW-1:0] held_data;
  logic [SCH_XING_W-1:0] open_xing;
  logic [SCH_BCID_BYTE_W-1:0] open_bcid_byte;
  logic bcid_borrow;
  logic [SCH_BCID_BYTE_W-1:0] open_bcid_next;

  // closing row
  row_status_t row_status;
  logic [SamplesW-1:0] row_samples;
  logic row_errored;
  logic ring_write;
  logic [RowW-1:0] ram_rdata;
  logic [SCH_XING_W-1:0] written_xing;

  // health state
  logic enabled;
  logic quarantined;
  logic cause_forced;
  logic cause_stuck;
  logic cause_score;
  logic [CountW-1:0] score;
  logic [CountW-1:0] clean_run;
  logic [CountW-1:0] missing_run;
  logic [SCH_XING_W-1:0] run_start;
  logic [SCH_XING_W-1:0] clean_since;
  logic joining;
  logic errored_q;

  // health update
  logic enable_rise;
  logic close;
  logic [CountW:0] score_raised;
  logic [CountW-1:0] score_lowered;
  logic [CountW-1:0] score_up;
  logic [CountW-1:0] score_down;
  logic score_hit_up;
  logic score_hit_down;
  logic [CountW-1:0] missing_raised;
  logic stuck_hit;
  logic [CountW-1:0] clean_raised;
  logic [CountW-1:0] rejoin_target;
  logic [CountW-1:0] clean_next;
  logic clean_reaches;
  logic [SCH_XING_W-1:0] run_start_next;
  logic set_forced;
  logic set_stuck;
  logic set_score;
  logic rejoin;
  logic [SCH_XING_W-1:0] join_age;
  logic join_expired;

  // registered inputs

  // Frames take one register, like the strobe on its way to the tick, so a frame in the strobe's
  // own cycle lands in the new interval. The registers show a write in the cycle that answers it,
  // and one stage of control is enough for accepts. A row is closed in the tick, one cycle after
  // its strobe, so the fields used at a close (delay, orbit and the health fields) take a second
  // stage, and a write in the strobe's own cycle reaches only rows closed by later strobes. The
  // rejoin test at a close takes its force and auto-rejoin bits from that stage as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
      ctrl_q <= '0;
      delay_write_q <= 1'b0;
      orbit_byte_q <= '0;
      error_weight_q <= '0;
      error_limit_q <= '0;
      stuck_limit_q <= '0;
      rejoin_count_q <= '0;
      force_quarantine_q <= 1'b0;
      auto_rejoin_q <= 1'b0;
    end else begin
      frame_valid_q <= frame_valid_i;
      ctrl_q <= ctrl_i;
      delay_write_q <= delay_write_i;
      orbit_byte_q <= orbit_i[SCH_BCID_BYTE_W-1:0];
      error_weight_q <= ctrl_q.error_weight;
      error_limit_q <= ctrl_q.error_limit;
      stuck_limit_q <= ctrl_q.stuck_limit;
      rejoin_count_q <= ctrl_q.rejoin_count;
      force_quarantine_q <= ctrl_q.force_quarantine;
      auto_rejoin_q <= ctrl_q.auto_rejoin;
    end
  end

  always_ff @(posedge clk_i) begin
    frame_data_q  <= frame_data_i;
    frame_error_q <= frame_error_i;
  end

  // open interval

  // The first tick after reset closes no interval, because frames before the first strobe belong to
  // no crossing. It writes no row and scores nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_open <= 1'b0;
    end else if (xing_tick_i) begin
      interval_open <= 1'b1;
    end
  end

  // The first frame of the interval is held until the next tick writes it, so the row, its
  // status and the slot are all taken at one point with one arrival delay.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid <= 1'b0;
      held_extra <= 1'b0;
    end else if (xing_tick_i) begin
      held_valid <= frame_valid_q;
      held_extra <= 1'b0;
    end else if (frame_valid_q) begin
      held_valid <= 1'b1;
      held_extra <= held_extra || held_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_valid_q && (xing_tick_i || !held_valid)) begin
      held_data  <= frame_data_q;
      held_error <= frame_error_q;
    end
  end

  // crossing and bcid byte of the open interval

  // These lag xing_i by one cycle, so in the tick cycle they still describe the interval that the
  // tick closes.
  assign bcid_borrow = xing_bcid_i < SCH_BCID_W'(ctrl_q.delay);
  assign open_bcid_next = xing_bcid_i[SCH_BCID_BYTE_W-1:0] - SCH_BCID_BYTE_W'(ctrl_q.delay) +
                          (bcid_borrow ? orbit_byte_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_xing <= '0;
      open_bcid_byte <= '0;
    end else begin
      open_xing <= xing_i - SCH_XING_W'(ctrl_q.delay);
      open_bcid_byte <= open_bcid_next;
    end
  end

  // closing row
  always_comb begin
    row_status = '0;
    row_status.missing = !held_valid;
    row_status.frame_error = held_valid && held_error;
    row_status.bcid_mismatch = held_valid &&
        (held_data[SamplesW+:SCH_BCID_BYTE_W] != open_bcid_byte);
  end

  assign row_samples = held_valid ? held_data[SamplesW-1:0] : '0;
  assign row_errored = row_status.missing || row_status.frame_error ||
                       row_status.bcid_mismatch || held_extra;

  // ring
  assign ring_write = xing_tick_i && interval_open;

  sch_ram_1p #(
      .DEPTH(SCH_RING_DEPTH),
      .WIDTH(RowW)
  ) u_ring (
      .clk_i  (clk_i),
      .en_i   (ring_write || ring_req_i.valid),
      .we_i   (ring_write),
      .addr_i (ring_write ? open_xing[SCH_RING_AW-1:0] : ring_req_i.addr),
      .wdata_i({row_status, row_samples}),
      .rdata_o(ram_rdata)
  );

  assign ring_gnt_o = ring_req_i.valid && !ring_write;
  assign ring_rdata_o = ram_rdata[SamplesW-1:0];
  assign ring_rstatus_o = row_status_t'(ram_rdata[SamplesW+:StatusW]);

  // Reset to crossing -1, so no window from crossing 0 on looks written before its row is. The first
  // tick moves it to crossing -D although it writes no row, because a value held at -1 would show
  // rows -D + 1 to -1 as written before their strobes. No live window reaches row -D.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_xing <= '1;
    end else if (xing_tick_i) begin
      written_xing <= open_xing;
    end
  end

  assign written_xing_o = written_xing;

  // crossings scored while enabled
  assign enable_rise = ctrl_q.enable && !enabled;
  assign close = xing_tick_i && interval_open && enabled;

  // score candidates
  assign score_raised = {1'b0, score} + (CountW + 1)'(error_weight_q);
  assign score_lowered = (score == '0) ? '0 : score - 1'b1;
  assign score_up = (score_raised >= {1'b0, error_limit_q}) ? error_limit_q :
                                                               score_raised[CountW-1:0];
  assign score_down = (score_lowered >= error_limit_q) ? error_limit_q : score_lowered;
  assign score_hit_up = (error_limit_q != '0) && (score_raised >= {1'b0, error_limit_q});
  assign score_hit_down = (error_limit_q != '0) && (score_lowered >= error_limit_q);

  // stuck run
  assign missing_raised = saturating_increment(missing_run);
  assign stuck_hit = (stuck_limit_q != '0) && (missing_raised >= stuck_limit_q);

  // clean run
  assign clean_raised = saturating_increment(clean_run);
  assign rejoin_target = (rejoin_count_q == '0) ? CountW'(1) : rejoin_count_q;

  always_comb begin
    clean_next = clean_run;
    clean_reaches = 1'b0;
    if (close) begin
      clean_next = row_errored ? '0 : clean_raised;
      clean_reaches = !row_errored && (clean_raised >= rejoin_target);
    end
    if (delay_write_q) begin
      clean_next = '0;
      clean_reaches = 1'b0;
    end
  end

  assign run_start_next = (close && !row_errored && clean_run == '0) ? open_xing : run_start;

  // quarantine and rejoin
  assign set_forced = ctrl_q.force_quarantine;
  assign set_stuck = close && row_status.missing && stuck_hit;
  assign set_score = close && (row_errored ? score_hit_up : score_hit_down);

  // A rejoin is tested only at a close, so a lowered rejoin count or a released force waits for the
  // next strobe. It is held off from the cycle in which a delay write is taken until delay_write_q
  // clears the clean run, because that run was counted under the old delay.
  assign rejoin = quarantined && !force_quarantine_q && auto_rejoin_q && clean_reaches &&
                  !set_stuck && !set_score && !delay_commit_i && !delay_write_i;

  assign join_age = xing_i - clean_since;
  assign join_expired = !join_age[SCH_XING_W-1] && (join_age >= JoinSpan);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled <= 1'b0;
      quarantined <= 1'b0;
      cause_forced <= 1'b0;
      cause_stuck <= 1'b0;
      cause_score <= 1'b0;
      score <= '0;
      clean_run <= '0;
      missing_run <= '0;
      run_start <= '0;
      clean_since <= '0;
      joining <= 1'b0;
    end else begin
      enabled <= ctrl_q.enable;
      if (!ctrl_q.enable) begin
        quarantined <= 1'b0;
        cause_forced <= 1'b0;
        cause_stuck <= 1'b0;
        cause_score <= 1'b0;
        score <= '0;
        clean_run <= '0;
        missing_run <= '0;
        joining <= 1'b0;
      end else begin
        clean_run <= clean_next;
        run_start <= run_start_next;
        if (close) begin
          score <= row_errored ? score_up : score_down;
          missing_run <= row_status.missing ? missing_raised : '0;
        end

        // A force written in the strobe's own cycle acts after the rejoin, so the link goes
        // straight back to a forced quarantine rather than showing active for a cycle.
        if (rejoin) begin
          quarantined <= set_forced;
          cause_forced <= set_forced;
          cause_stuck <= 1'b0;
          cause_score <= 1'b0;
          score <= '0;
        end else begin
          quarantined  <= quarantined || set_forced || set_stuck || set_score;
          cause_forced <= cause_forced || set_forced;
          cause_stuck  <= cause_stuck || set_stuck;
          cause_score  <= cause_score || set_score;
        end

        // Joining is kept until S_l is 1,024 crossings old, well past the ring's reach, because an
        // accept after the first one can still name a window that starts before S_l. A rejoin
        // after 1,024 or more clean crossings skips joining, and a run past 32,768 would defeat
        // the signed age test.
        if (enable_rise) begin
          joining <= 1'b1;
          clean_since <= xing_i + 1'b1 - SCH_XING_W'(ctrl_q.delay);
        end else if (rejoin) begin
          joining <= clean_next < JoinSpan;
          clean_since <= run_start_next;
        end else if (join_expired) begin
          joining <= 1'b0;
        end
      end
    end
  end

  // errored crossing pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q <= 1'b0;
    end else begin
      errored_q <= close && row_errored;
    end
  end

  assign errored_o = errored_q;

  // state and health
  always_comb begin
    state_o = '0;
    state_o.active = enabled && !quarantined;
    state_o.joining = joining;
    state_o.clean_since = clean_since;

    health_o = '0;
    health_o.quarantined = quarantined;
    health_o.cause_forced = cause_forced;
    health_o.cause_stuck = cause_stuck;
    health_o.cause_score = cause_score;
    health_o.score = score;
    health_o.clean_run = clean_run;
  end

  // only the low byte of the bcid is compared, and other units read the remaining fields
  logic unused_inputs;
  assign unused_inputs = ^{orbit_i[SCH_BCID_W-1:SCH_BCID_BYTE_W], ctrl_q.weight, ctrl_q.raw_rate,
                           ctrl_q.raw_burst};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   quarantined == (cause_forced || cause_stuck || cause_score));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !enabled |-> !quarantined && !joining && score == '0 && clean_run == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_extra |-> held_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rejoin |-> clean_next != '0 && !force_quarantine_q);

  // the first tick after reset writes no row and scores nothing
  assert property (@(posedge clk_i) disable iff (!rst_ni) !interval_open |-> !ring_write && !close);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !interval_open |=> !errored_q);

  // a force taken with a rejoin keeps the link quarantined on the forced cause alone
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rejoin && set_forced && ctrl_q.enable |=>
                   quarantined && cause_forced && !cause_stuck && !cause_score && score == '0);

  // a quarantined link rejoins only at a close
  assert property (@(posedge clk_i) disable iff (!rst_ni) rejoin |-> close);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   quarantined && ctrl_q.enable && !xing_tick_i |=> quarantined);

  // the delay moves only with its write pulse, which restarts the clean run
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(ctrl_i.delay) |-> delay_write_i);

  // a close scores with the health fields from before its strobe's cycle
  logic [HealthW-1:0] health_ctrl;
  logic [HealthW-1:0] health_used;
  assign health_ctrl = {ctrl_i.error_weight, ctrl_i.error_limit, ctrl_i.stuck_limit};
  assign health_used = {error_weight_q, error_limit_q, stuck_limit_q};
  assert property (@(posedge clk_i) disable iff (!rst_ni) close |-> health_used == $past(
      health_ctrl, 2
  ));

  // the rejoin test at a close uses the fields from before its strobe's cycle as well
  logic [17:0] rejoin_ctrl;
  logic [17:0] rejoin_used;
  assign rejoin_ctrl = {ctrl_i.force_quarantine, ctrl_i.auto_rejoin, ctrl_i.rejoin_count};
  assign rejoin_used = {force_quarantine_q, auto_rejoin_q, rejoin_count_q};
  assert property (@(posedge clk_i) disable iff (!rst_ni) close |-> rejoin_used == $past(
      rejoin_ctrl, 2
  ));

  // joining ends only by age, once no window before S_l can be read
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   joining && ctrl_q.enable && !join_expired && !rejoin |=> joining);

endmodule
