module sch_scheduler_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned Links = SCH_FORMAL_CFG.links,
    localparam int unsigned Pipes = SCH_FORMAL_CFG.pipelines,
    localparam int unsigned PipeW = (Pipes > 1) ? $clog2(Pipes) : 1,
    localparam int unsigned LinkIdxW = $clog2(Links),
    localparam int unsigned CreditW = SCH_WEIGHT_W + 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Links-1:0] event_i,
    input logic [Links-1:0] pop_i,
    input logic [Links-1:0] active_i,
    input logic [Links-1:0][SCH_WEIGHT_W-1:0] weight_i,
    input logic [Links-1:0] read_i,
    input logic [Pipes-1:0] ready_i,
    input logic [Pipes-1:0] done_i
);

  localparam int unsigned FeederDepth = 3;
  localparam int unsigned StockW = 2;
  localparam logic [StockW-1:0] StockLimit = StockW'(3);
  localparam logic [1:0] UnreadLimit = 2'd2;
  localparam int unsigned HeldW = 2;
  localparam int unsigned DrainDepth = 4;
  localparam int unsigned DrainW = 3;
  localparam int unsigned UsedW = SCH_REC_AW + 1;
  localparam logic [UsedW-1:0] RecDepth = UsedW'(SCH_FORMAL_CFG.record_fifo_depth);
  localparam logic [UsedW-1:0] FragWords = UsedW'(sch_fragment_rec_words(SCH_FORMAL_CFG));

  function automatic int unsigned effective_weight(logic [SCH_WEIGHT_W-1:0] weight);
    return (weight == '0) ? 1 : 32'(weight);
  endfunction

  // the feeder read and the pipeline exit are requested per pipe on the pop inputs
  if (Links < 2 * Pipes) begin : g_stimulus_check
    $error("the harness needs two pop inputs a pipe");
  end

  // environment state
  logic [Links-1:0][StockW-1:0] stock_q;
  logic [Links-1:0][StockW-1:0] taken_q;
  logic [Links-1:0] shown_q;
  logic [Links-1:0][UsedW-1:0] used_q;
  logic [Links-1:0][SCH_WEIGHT_W-1:0] weight_q;
  logic [Pipes-1:0] ready_q;
  logic [Pipes-1:0][HeldW-1:0] held_count_q;
  logic [Pipes-1:0][HeldW-1:0] read_count_q;
  logic [Pipes-1:0][FeederDepth-1:0][LinkIdxW-1:0] held_link_q;
  logic [Pipes-1:0][DrainW-1:0] drain_count_q;
  logic [Pipes-1:0][DrainDepth-1:0][LinkIdxW-1:0] drain_link_q;

  // scheduler ports
  sch_link_state_t [Links-1:0] link_state;
  sch_link_ctrl_t [Links-1:0] link_ctrl;
  logic [Links-1:0][SCH_REC_AW:0] rec_free;
  logic [Links-1:0] take;
  logic reserve_valid;
  logic [SCH_LINK_W-1:0] reserve_link;
  logic [Pipes-1:0] grant_valid;
  sch_grant_t [Pipes-1:0] grant;
  logic [Pipes-1:0] feeder_read;
  logic [Pipes-1:0][SCH_LINK_W-1:0] feeder_read_link;
  logic [Pipes-1:0] done;
  logic [Pipes-1:0][SCH_LINK_W-1:0] done_link;
  logic [Pipes-1:0] result_done;
  logic [Pipes-1:0][SCH_LINK_W-1:0] result_link;
  logic [Links-1:0][1:0] unread;
  logic [Links-1:0] room;
  logic [Links-1:0][1:0] count;
  logic [Links-1:0][3:0] draining;
  logic [Links-1:0][PipeW-1:0] bound;
  logic [Links-1:0][CreditW-1:0] credit;
  logic pick_valid;
  logic [SCH_LINK_W-1:0] pick_link;
  logic [PipeW-1:0] pick_pipe;

  // grants and pipe events decoded by link
  logic [Pipes-1:0][LinkIdxW-1:0] grant_link;
  logic [Links-1:0] granted;
  logic [Links-1:0] popped;

  always_comb begin
    granted = '0;
    popped  = '0;
    for (int p = 0; p < Pipes; p++) begin
      grant_link[p] = grant[p].link[LinkIdxW-1:0];
      if (grant_valid[p]) begin
        granted[grant_link[p]] = 1'b1;
      end
      if (feeder_read[p]) begin
        popped[feeder_read_link[p][LinkIdxW-1:0]] = 1'b1;
      end
    end
  end

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // weights are held from reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      weight_q <= weight_i;
    end
  end

  always_comb begin
    link_state = '0;
    link_ctrl  = '0;
    for (int l = 0; l < Links; l++) begin
      link_state[l].active = active_i[l];
      link_ctrl[l].weight  = weight_q[l];
    end
  end

  // The derandomizer holds up to three complete events and shows the oldest one not yet taken, a
  // cycle after the take or the event's arrival. Its feeder reads taken events in order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stock_q <= '0;
      taken_q <= '0;
      shown_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        stock_q[l] <= stock_q[l] + StockW'(event_i[l] && stock_q[l] != StockLimit)
            - StockW'(popped[l]);
        taken_q[l] <= taken_q[l] + StockW'(take[l]) - StockW'(popped[l]);
        shown_q[l] <= stock_q[l] - taken_q[l] - StockW'(take[l]) != '0;
      end
    end
  end

  // record words, reserved by the grant and freed as the arbiter reads them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        used_q[l] <= used_q[l] + ((reserve_valid && reserve_link == SCH_LINK_W'(l)) ? FragWords : '0)
            - UsedW'(read_i[l] && used_q[l] != '0);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      rec_free[l] = RecDepth - used_q[l];
    end
  end

  // Each feeder holds up to three events (pending, loading and sending), reads their rows and
  // sends them in order, and keeps ready high until it is granted. A sent event stays in the
  // filter pipeline until its last result leaves.
  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      feeder_read[p] = pop_i[p] && read_count_q[p] < held_count_q[p];
      feeder_read_link[p] = SCH_LINK_W'(held_link_q[p][read_count_q[p]]);
      done[p] = done_i[p] && read_count_q[p] != '0 && 32'(drain_count_q[p]) < DrainDepth;
      done_link[p] = SCH_LINK_W'(held_link_q[p][0]);
      result_done[p] = pop_i[Pipes+p] && drain_count_q[p] != '0;
      result_link[p] = SCH_LINK_W'(drain_link_q[p][0]);
    end
  end

  logic [Pipes-1:0][HeldW-1:0] held_count;
  logic [Pipes-1:0][HeldW-1:0] read_count;
  logic [Pipes-1:0][FeederDepth-1:0][LinkIdxW-1:0] held_link;
  logic [Pipes-1:0][DrainW-1:0] drain_count;
  logic [Pipes-1:0][DrainDepth-1:0][LinkIdxW-1:0] drain_link;

  always_comb begin
    held_count  = held_count_q;
    read_count  = read_count_q;
    held_link   = held_link_q;
    drain_count = drain_count_q;
    drain_link  = drain_link_q;
    for (int p = 0; p < Pipes; p++) begin
      if (result_done[p]) begin
        drain_count[p] = drain_count[p] - 1'b1;
        drain_link[p]  = {LinkIdxW'(0), drain_link[p][DrainDepth-1:1]};
      end
      if (feeder_read[p]) begin
        read_count[p] = read_count[p] + 1'b1;
      end
      if (done[p]) begin
        drain_link[p][drain_count[p]] = held_link_q[p][0];
        drain_count[p] = drain_count[p] + 1'b1;
        held_count[p] = held_count[p] - 1'b1;
        read_count[p] = read_count[p] - 1'b1;
        held_link[p] = {LinkIdxW'(0), held_link[p][FeederDepth-1:1]};
      end
      if (grant_valid[p]) begin
        held_link[p][held_count[p]] = grant_link[p];
        held_count[p] = held_count[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      held_count_q <= '0;
      read_count_q <= '0;
      held_link_q <= '0;
      drain_count_q <= '0;
      drain_link_q <= '0;
    end else begin
      held_count_q  <= held_count;
      read_count_q  <= read_count;
      held_link_q   <= held_link;
      drain_count_q <= drain_count;
      drain_link_q  <= drain_link;
      for (int p = 0; p < Pipes; p++) begin
        ready_q[p] <= !grant_valid[p] &&
            (ready_q[p] || (ready_i[p] && 32'(held_count[p]) < FeederDepth));
      end
    end
  end

  sch_scheduler_dut_formal u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .event_ready_i     (shown_q),
      .event_desc_i      ('0),
      .event_take_o      (take),
      .link_state_i      (link_state),
      .link_ctrl_i       (link_ctrl),
      .rec_free_i        (rec_free),
      .rec_alloc_ptr_i   ('0),
      .reserve_valid_o   (reserve_valid),
      .reserve_link_o    (reserve_link),
      .feeder_ready_i    (ready_q),
      .grant_valid_o     (grant_valid),
      .grant_o           (grant),
      .feeder_read_i     (feeder_read),
      .feeder_read_link_i(feeder_read_link),
      .feeder_done_i     (done),
      .feeder_done_link_i(done_link),
      .result_done_i     (result_done),
      .result_done_link_i(result_link),
      .unread_o          (unread),
      .room_o            (room),
      .count_o           (count),
      .draining_o        (draining),
      .bound_o           (bound),
      .credit_o          (credit),
      .pick_valid_o      (pick_valid),
      .pick_link_o       (pick_link),
      .pick_pipe_o       (pick_pipe)
  );

  // events of each link in each pipe, from the grant to the last result
  logic [Links-1:0][Pipes-1:0][3:0] present;
  logic [Links-1:0][3:0] held_events;
  logic [Links-1:0][3:0] drain_events;
  logic [Links-1:0][3:0] unread_events;

  always_comb begin
    present = '0;
    held_events = '0;
    drain_events = '0;
    unread_events = '0;
    for (int p = 0; p < Pipes; p++) begin
      for (int i = 0; i < FeederDepth; i++) begin
        if (i < 32'(held_count_q[p])) begin
          present[held_link_q[p][i]][p]  = present[held_link_q[p][i]][p] + 1'b1;
          held_events[held_link_q[p][i]] = held_events[held_link_q[p][i]] + 1'b1;
          if (i >= 32'(read_count_q[p])) begin
            unread_events[held_link_q[p][i]] = unread_events[held_link_q[p][i]] + 1'b1;
          end
        end
      end
      for (int i = 0; i < DrainDepth; i++) begin
        if (i < 32'(drain_count_q[p])) begin
          present[drain_link_q[p][i]][p]   = present[drain_link_q[p][i]][p] + 1'b1;
          drain_events[drain_link_q[p][i]] = drain_events[drain_link_q[p][i]] + 1'b1;
        end
      end
    end
  end

  // one grant a cycle, to a ready feeder, for an event that is ready, not yet granted and has room
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_valid & (grant_valid - 1'b1)) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_valid == |grant_valid);

  for (genvar p = 0; p < Pipes; p++) begin : g_grant_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_valid[p] || ready_q[p]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !grant_valid[p] || (32'(grant[p].link) < Links &&
                                         reserve_link == grant[p].link));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !grant_valid[p] || rec_free[grant_link[p]] >= (SCH_REC_AW + 1)'(FragWords));

    // a link with events in one pipe, feeder or filter, is granted to no other
    for (genvar q = 0; q < Pipes; q++) begin : g_other
      if (q != p) begin : g_differs
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         !grant_valid[p] || present[grant_link[p]][q] == '0);
      end
    end
  end

  // only a shown event is taken, at most two unread events a link, and never a link in two pipes
  for (genvar l = 0; l < Links; l++) begin : g_owner_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !take[l] || shown_q[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) unread_events[l] <= 4'(UnreadLimit));
    if (Pipes > 1) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       present[l][0] == '0 || present[l][1] == '0);
    end
  end

  // A link waits from the cycle in which it shows an event that it may take, with record room,
  // until the cycle of its take. The other links spend what is left of their credit in this round,
  // and all of their credit of the next one if the waiting link has none left. A pipe that the
  // waiting link cannot use stays idle once the others are out of credit, so the bound holds
  // whatever the feeders do.
  localparam int unsigned GrantsW = 10;

  logic [Links-1:0] waiting;
  logic [Links-1:0][GrantsW-1:0] others_weight;
  logic [Links-1:0][GrantsW-1:0] grant_bound;
  logic [Links-1:0][GrantsW-1:0] others_q;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      waiting[l] = shown_q[l] && !take[l] && unread[l] != UnreadLimit && room[l];
      others_weight[l] = '0;
      for (int m = 0; m < Links; m++) begin
        if (m != l) begin
          others_weight[l] = others_weight[l] + GrantsW'(effective_weight(weight_q[m]));
        end
      end
      grant_bound[l] = GrantsW'(4) * others_weight[l] + GrantsW'(2);
    end
  end

  // grants to other links while a link waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        if (!waiting[l]) begin
          others_q[l] <= '0;
        end else if (take != '0) begin
          others_q[l] <= others_q[l] + 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_wait_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) others_q[l] <= grant_bound[l]);
  end

  // internal lemmas that make the proof inductive
  logic [Links-1:0][3:0] in_flight;
  logic [Links-1:0] in_flight_pipe_ok;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      in_flight[l] = 4'(granted[l]) + 4'(pick_valid && pick_link == SCH_LINK_W'(l));
      in_flight_pipe_ok[l] = 1'b1;
      for (int p = 0; p < Pipes; p++) begin
        if (grant_valid[p] && grant_link[p] == LinkIdxW'(l) && bound[l] != PipeW'(p)) begin
          in_flight_pipe_ok[l] = 1'b0;
        end
      end
      if (pick_valid && pick_link == SCH_LINK_W'(l) && bound[l] != pick_pipe) begin
        in_flight_pipe_ok[l] = 1'b0;
      end
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_link_lemma
    assert property (@(posedge clk_i) disable iff (!rst_ni) 4'(count[l]) == held_events[l] + in_flight[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) draining[l] == drain_events[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     4'(unread[l]) == 4'(taken_q[l]) + 4'(take[l]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     unread_events[l] + in_flight[l] == 4'(unread[l]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q[l] <= stock_q[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) unread[l] <= UnreadLimit);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !shown_q[l] || stock_q[l] - taken_q[l] != '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !take[l] || pick_valid &&
                     pick_link == SCH_LINK_W'(l));
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_pipe_ok[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) used_q[l] <= RecDepth);
    for (genvar p = 0; p < Pipes; p++) begin : g_bound
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       present[l][p] == '0 || bound[l] == PipeW'(p));
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pick_valid || take[pick_link[LinkIdxW-1:0]]);

  for (genvar p = 0; p < Pipes; p++) begin : g_pipe_lemma
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_count_q[p]) <= FeederDepth);
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_count_q[p] <= held_count_q[p]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(drain_count_q[p]) <= DrainDepth);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !ready_q[p] || 32'(held_count_q[p]) < FeederDepth);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(held_count_q[p]) + 32'(grant_valid[p]) +
                     32'(pick_valid && pick_pipe == PipeW'(p)) <= FeederDepth);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pick_valid || (ready_q[pick_pipe] && !grant_valid[pick_pipe]));

  // the ranking behind the wait bound: what the others may still take, in grants
  logic [Links-1:0][GrantsW-1:0] others_left;
  logic [Links-1:0][GrantsW-1:0] rounds_left;
  logic [Links-1:0] other_taken;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      others_left[l] = '0;
      for (int m = 0; m < Links; m++) begin
        if (m != l) begin
          others_left[l] = others_left[l] + GrantsW'(credit[m]);
        end
      end
      rounds_left[l] = (credit[l] != '0) ? '0 : GrantsW'(2) * others_weight[l];
      other_taken[l] = (take & ~(Links'(1) << l)) != '0;
    end
  end

  // record room seen by the scheduler, with the reservation of a pick still on its way
  logic [Links-1:0] reserving;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      reserving[l] = reserve_valid && reserve_link == SCH_LINK_W'(l);
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_room_lemma
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !room[l] || rec_free[l] >= (SCH_REC_AW + 1)'(FragWords) *
                                               (reserving[l] ? 2 : 1));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !take[l] || (rec_free[l] >= (SCH_REC_AW + 1)'(FragWords) && !reserving[l]));
  end

  for (genvar l = 0; l < Links; l++) begin : g_rank_lemma
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !credit[l][CreditW-1] &&
                     credit[l] <= CreditW'(2 * effective_weight(weight_q[l])));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !waiting[l] || others_q[l] + GrantsW'(other_taken[l]) + others_left[l] +
                                    rounds_left[l] <= grant_bound[l]);
  end

  // reachability
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  grant_valid[1] && held_count_q[1] == HeldW'(2) && held_link_q[1][1] == grant_link[1] &&
                  held_link_q[1][0] == grant_link[1]);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  grant_valid[0] && present[grant_link[0]][0] != '0 && read_count_q[0] == held_count_q[0]);
  cover property (@(posedge clk_i) disable iff (!rst_ni) take[0] && others_q[0] >= GrantsW'(6));
  cover property (@(posedge clk_i) disable iff (!rst_ni) unread[0] == UnreadLimit && grant_valid[0]);

endmodule
