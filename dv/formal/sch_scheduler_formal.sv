module sch_scheduler_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned Links = SCH_FORMAL_CFG.links,
    localparam int unsigned Pipes = SCH_FORMAL_CFG.pipelines,
    localparam int unsigned PipeW = (Pipes > 1) ? $clog2(Pipes) : 1,
    localparam int unsigned LinkIdxW = $clog2(Links),
    localparam int unsigned CreditW = SCH_WEIGHT_W + 1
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
  localparam int unsigned HeldW = 2;
  localparam int unsigned UsedW = SCH_REC_AW + 1;
  localparam logic [UsedW-1:0] RecDepth = UsedW'(SCH_FORMAL_CFG.record_fifo_depth);
  localparam logic [UsedW-1:0] FragWords = UsedW'(sch_fragment_rec_words(SCH_FORMAL_CFG));

  function automatic int unsigned effective_weight(logic [SCH_WEIGHT_W-1:0] weight);
    return (weight == '0) ? 1 : int'(weight);
  endfunction

  // environment state
  logic [Links-1:0] event_q;
  logic [Links-1:0] consumed_q;
  logic [Links-1:0][UsedW-1:0] used_q;
  logic [Links-1:0][SCH_WEIGHT_W-1:0] weight_q;
  logic [Pipes-1:0] ready_q;
  logic [Pipes-1:0][HeldW-1:0] held_count_q;
  logic [Pipes-1:0][FeederDepth-1:0][LinkIdxW-1:0] held_link_q;
  logic [Links-1:0] owned_q;

  // scheduler ports
  sch_link_state_t [Links-1:0] link_state;
  sch_link_ctrl_t [Links-1:0] link_ctrl;
  logic [Links-1:0][SCH_REC_AW:0] rec_free;
  logic reserve_valid;
  logic [SCH_LINK_W-1:0] reserve_link;
  logic [Pipes-1:0] grant_valid;
  sch_grant_t [Pipes-1:0] grant;
  logic [Pipes-1:0] done;
  logic [Pipes-1:0][SCH_LINK_W-1:0] done_link;
  logic [Links-1:0] candidate;
  logic [Links-1:0] in_feeder;
  logic [Links-1:0][CreditW-1:0] credit;
  logic pick_valid;
  logic [SCH_LINK_W-1:0] pick_link;
  logic [PipeW-1:0] pick_pipe;

  // grants decoded by link
  logic [Pipes-1:0][LinkIdxW-1:0] grant_link;
  logic [Links-1:0] granted;
  logic [Links-1:0] finished;

  always_comb begin
    granted  = '0;
    finished = '0;
    for (int p = 0; p < Pipes; p++) begin
      grant_link[p] = grant[p].link[LinkIdxW-1:0];
      if (grant_valid[p]) begin
        granted[grant_link[p]] = 1'b1;
      end
      if (done[p]) begin
        finished[done_link[p][LinkIdxW-1:0]] = 1'b1;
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

  // A complete event stays ready until its link is granted, and the feeder pops it before it
  // reports the link done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      consumed_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        if (consumed_q[l] && pop_i[l]) begin
          event_q[l] <= 1'b0;
          consumed_q[l] <= 1'b0;
        end else if (granted[l]) begin
          consumed_q[l] <= 1'b1;
        end else if (event_i[l]) begin
          event_q[l] <= 1'b1;
        end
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

  // Each feeder holds up to three events (pending, loading and sending), finishes them in order,
  // and keeps ready high until it is granted.
  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      done[p] = done_i[p] && held_count_q[p] != '0 && !consumed_q[held_link_q[p][0]];
      done_link[p] = SCH_LINK_W'(held_link_q[p][0]);
    end
  end

  logic [Pipes-1:0][HeldW-1:0] held_count;
  logic [Pipes-1:0][FeederDepth-1:0][LinkIdxW-1:0] held_link;

  always_comb begin
    held_count = held_count_q;
    held_link  = held_link_q;
    for (int p = 0; p < Pipes; p++) begin
      if (done[p]) begin
        held_count[p] = held_count[p] - 1'b1;
        held_link[p]  = {LinkIdxW'(0), held_link[p][FeederDepth-1:1]};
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
      held_link_q <= '0;
    end else begin
      held_count_q <= held_count;
      held_link_q  <= held_link;
      for (int p = 0; p < Pipes; p++) begin
        ready_q[p] <= !grant_valid[p] &&
            (ready_q[p] || (ready_i[p] && 32'(held_count[p]) < FeederDepth));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~finished) | granted;
    end
  end

  sch_scheduler_dut_formal u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .event_ready_i     (event_q),
      .event_desc_i      ('0),
      .link_state_i      (link_state),
      .link_ctrl_i       (link_ctrl),
      .rec_free_i        (rec_free),
      .rec_alloc_ptr_i   ('0),
      .reserve_valid_o   (reserve_valid),
      .reserve_link_o    (reserve_link),
      .feeder_ready_i    (ready_q),
      .grant_valid_o     (grant_valid),
      .grant_o           (grant),
      .feeder_done_i     (done),
      .feeder_done_link_i(done_link),
      .candidate_o       (candidate),
      .in_feeder_o       (in_feeder),
      .credit_o          (credit),
      .pick_valid_o      (pick_valid),
      .pick_link_o       (pick_link),
      .pick_pipe_o       (pick_pipe)
  );

  // one grant a cycle, to a ready feeder, for an event that is ready and has room
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_valid & (grant_valid - 1'b1)) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_valid == |grant_valid);

  for (genvar p = 0; p < Pipes; p++) begin : g_grant_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_valid[p] || ready_q[p]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !grant_valid[p] || (32'(grant[p].link) < Links &&
                                         reserve_link == grant[p].link));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !grant_valid[p] || (event_q[grant_link[p]] && !consumed_q[grant_link[p]] &&
                                         rec_free[grant_link[p]] >= (SCH_REC_AW + 1)'(FragWords)));

    // exclusive ownership
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !grant_valid[p] || !owned_q[grant_link[p]]);
  end

  // links with an event that has room and is not yet granted
  logic [Links-1:0] waiting;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      waiting[l] = event_q[l] && !consumed_q[l] && rec_free[l] >= (SCH_REC_AW + 1)'(FragWords);
    end
  end

  // Deficit round robin lets an eligible link wait while every other link spends its credit,
  // twice at most if its own credit is spent, plus two grants already on their way.
  localparam int unsigned CountW = 10;

  logic [Links-1:0] eligible;
  logic [Links-1:0][CountW-1:0] round_span;
  logic [Links-1:0][CountW-1:0] others_bound;
  logic [Links-1:0][CountW-1:0] others_q;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      eligible[l]   = waiting[l] && !owned_q[l];
      round_span[l] = '0;
      for (int m = 0; m < Links; m++) begin
        if (m != l) begin
          round_span[l] = round_span[l] + CountW'(2 * effective_weight(weight_q[m]));
        end
      end
      others_bound[l] = CountW'(2) + 2 * round_span[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        if (!eligible[l] || granted[l]) begin
          others_q[l] <= '0;
        end else if (granted != '0) begin
          others_q[l] <= others_q[l] + 1'b1;
        end
      end
    end
  end

  // A pick leaves its pipe busy for two more cycles until the grant, so every cycle with a ready
  // feeder is a pick or lies in the shadow of one. The link's own pick and the cycle before its
  // candidate bit rises add three.
  localparam int unsigned WaitSlack = 3;

  logic [Links-1:0][CountW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        if (!eligible[l] || granted[l]) begin
          wait_q[l] <= '0;
        end else if (ready_q != '0) begin
          wait_q[l] <= wait_q[l] + 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_progress_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) others_q[l] <= others_bound[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(wait_q[l]) <= 3 * 32'(others_bound[l]) + WaitSlack);
  end

  // internal lemmas that make the proof inductive
  logic [Links-1:0] claimed;

  always_comb begin
    claimed = owned_q | granted;
    if (pick_valid) begin
      claimed[pick_link[LinkIdxW-1:0]] = 1'b1;
    end
  end

  logic [Links-1:0][3:0] copies;

  always_comb begin
    copies = '0;
    for (int p = 0; p < Pipes; p++) begin
      for (int i = 0; i < FeederDepth; i++) begin
        if (i < 32'(held_count_q[p])) begin
          copies[held_link_q[p][i]] = copies[held_link_q[p][i]] + 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_link_lemma
    assert property (@(posedge clk_i) disable iff (!rst_ni) copies[l] == 4'(owned_q[l]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !candidate[l] || in_feeder[l] || waiting[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) used_q[l] <= RecDepth);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pick_valid || waiting[pick_link[LinkIdxW-1:0]]);

  for (genvar p = 0; p < Pipes; p++) begin : g_pipe_lemma
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_count_q[p]) <= FeederDepth);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !ready_q[p] || 32'(held_count_q[p]) < FeederDepth);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (consumed_q & ~owned_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_feeder == claimed);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !pick_valid || (ready_q[pick_pipe] && !grant_valid[pick_pipe]));

  // the ranking behind the progress bound
  logic [Links-1:0][CountW-1:0] in_flight;
  logic [Links-1:0][CountW-1:0] spare;
  logic [Links-1:0][CountW-1:0] slack;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      in_flight[l] = CountW'((granted & ~(Links'(1) << l)) != '0) +
          CountW'(pick_valid && pick_link != SCH_LINK_W'(l));
      spare[l] = '0;
      for (int m = 0; m < Links; m++) begin
        if (m != l) begin
          spare[l] = spare[l] + CountW'(credit[m]);
        end
      end
      slack[l] = (candidate[l] && credit[l] != '0) ? '0 : round_span[l];
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_rank_lemma
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit[l]) <= 2 * effective_weight(
        weight_q[l]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !eligible[l] || granted[l] ||
                     others_q[l] + in_flight[l] <= others_bound[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !eligible[l] || in_feeder[l] ||
                     others_q[l] + in_flight[l] + spare[l] + slack[l] <= others_bound[l]);
  end

  for (genvar l = 0; l < Links; l++) begin : g_wait_lemma
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !eligible[l] || granted[l] ||
                     32'(wait_q[l]) <= 3 * 32'(others_q[l] + in_flight[l]) + 1 +
                                       (in_feeder[l] ? 2 : 0));
  end

  // reachability
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  grant_valid[1] && held_count_q[0] == HeldW'(FeederDepth));
  cover property (@(posedge clk_i) disable iff (!rst_ni) granted[0] && others_q[0] >= CountW'(6));

endmodule
