module sch_scheduler
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type desc_t = sch_desc_t,
    parameter type grant_t = sch_grant_t,
    parameter type link_state_t = sch_link_state_t,
    parameter type link_ctrl_t = sch_link_ctrl_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned Pipes = CFG.pipelines
) (
    input logic clk_i,
    input logic rst_ni,

    // derandomizers
    input logic  [Links-1:0] event_ready_i,
    input desc_t [Links-1:0] event_desc_i,
    output logic [Links-1:0] event_take_o,

    // link state and weights
    input link_state_t [Links-1:0] link_state_i,
    input link_ctrl_t  [Links-1:0] link_ctrl_i,

    // record space
    input logic [Links-1:0][SCH_REC_AW:0] rec_free_i,
    input logic [Links-1:0][SCH_REC_AW-1:0] rec_alloc_ptr_i,
    output logic reserve_valid_o,
    output logic [SCH_LINK_W-1:0] reserve_link_o,
    output logic [SCH_SEQ_W-1:0] reserve_seq_o,

    // feeders
    input logic [Pipes-1:0] feeder_ready_i,
    output logic [Pipes-1:0] grant_valid_o,
    output grant_t [Pipes-1:0] grant_o,
    input logic [Pipes-1:0] feeder_read_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] feeder_read_link_i,
    input logic [Pipes-1:0] feeder_done_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] feeder_done_link_i,

    // last result of a link event at the packer
    input logic [Pipes-1:0] result_done_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] result_done_link_i
);

  localparam int unsigned PipeW = (Pipes > 1) ? $clog2(Pipes) : 1;
  localparam int unsigned LinkIdxW = (Links > 1) ? $clog2(Links) : 1;
  localparam int unsigned CreditW = SCH_WEIGHT_W + 2;
  localparam int unsigned CountW = 2;
  localparam int unsigned FeederEvents = 3;
  localparam int unsigned UnreadW = 2;
  localparam logic [UnreadW-1:0] UnreadLimit = UnreadW'(2);
  localparam int unsigned DrainW = 4;

  localparam int unsigned TreeSize = 1 << LinkIdxW;
  localparam int unsigned FragWords = sch_fragment_rec_words(CFG);
  localparam logic [SCH_REC_AW:0] FragRoom = (SCH_REC_AW + 1)'(FragWords);
  localparam logic [SCH_REC_AW:0] TwoFragRoom = (SCH_REC_AW + 1)'(2 * FragWords);

  function automatic logic [Links-1:0] prefix_or(logic [Links-1:0] value);
    logic [Links-1:0] result;
    result = value;
    for (int shift = 1; shift < Links; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic logic [Links-1:0] lowest_set(logic [Links-1:0] value);
    return value & ~(prefix_or(value) << 1);
  endfunction

  typedef logic signed [CreditW-1:0] credit_t;

  function automatic credit_t largest_credit(credit_t [Links-1:0] credit, logic [Links-1:0] valid);
    credit_t [TreeSize-1:0] level;
    level = '0;
    for (int l = 0; l < Links; l++) begin
      if (valid[l]) begin
        level[l] = credit[l];
      end
    end
    for (int width = TreeSize >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        level[i] = (level[2*i] > level[2*i+1]) ? level[2*i] : level[2*i+1];
      end
    end
    return level[0];
  endfunction

  logic [Links-1:0] room_q;
  logic [Links-1:0][UnreadW-1:0] unread_q;
  logic [Links-1:0] taken_q;
  logic [Links-1:0][CountW-1:0] count_q;
  logic [Links-1:0][PipeW-1:0] bound_q;
  logic [Links-1:0][DrainW-1:0] draining_q;
  credit_t [Links-1:0] credit_q;
  credit_t top_credit_q;
  logic [Links-1:0] upper_mask_q;
  logic [PipeW-1:0] last_pipe_q;

  logic pick_valid_q;
  logic [SCH_LINK_W-1:0] pick_link_q;
  logic [PipeW-1:0] pick_pipe_q;

  logic [Links-1:0] reserving;
  logic [Links-1:0] holding;
  logic [Links-1:0] open_links;
  logic [Pipes-1:0][Links-1:0] usable;
  logic [Links-1:0] pipe_links;
  logic [Links-1:0] members;
  logic [Links-1:0] has_credit;
  logic round_open;
  logic [Links-1:0] credited;
  logic [Links-1:0] richest;
  logic [Links-1:0] request;
  logic [Links-1:0] upper_request;
  logic [Links-1:0] pick_onehot;
  logic [SCH_LINK_W-1:0] pick_link;
  logic [Pipes-1:0] pipe_free;
  logic [Pipes-1:0] servable;
  logic [PipeW-1:0] pick_pipe;
  logic pipe_found;
  logic pick_valid;
  logic new_round;
  logic [Links-1:0] read_mask;
  logic [Links-1:0] done_mask;
  logic [Links-1:0] result_mask;
  credit_t [Links-1:0] weight;
  credit_t [Links-1:0] refill;

  // Record room is registered, so it lags rec_free_i by a cycle and the reservation of a pick by
  // three. A link picked again within that time needs room for the fragment still on its way.
  always_comb begin
    reserving = taken_q;
    if (reserve_valid_o) begin
      reserving[LinkIdxW'(reserve_link_o)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        room_q[l] <= rec_free_i[l] >= (reserving[l] ? TwoFragRoom : FragRoom);
      end
    end
  end

  // The derandomizer shows a link's next complete event from the cycle after the take, so a
  // picked link sits out one cycle. Two granted events of a link may wait to be read.
  always_comb begin
    for (int l = 0; l < Links; l++) begin
      open_links[l] = event_ready_i[l] && room_q[l] && !taken_q[l] && unread_q[l] != UnreadLimit;
      holding[l] = event_ready_i[l] || taken_q[l] || unread_q[l] != '0;
    end
  end

  // links that take part in the round, including those whose slot is being read
  always_comb begin
    members = holding & room_q;
    for (int l = 0; l < Links; l++) begin
      has_credit[l] = credit_q[l] > credit_t'(0);
    end
    round_open = (members & has_credit) != '0;
  end

  // A link with events in a feeder may only go back to that feeder. The filter pipeline is
  // longer than a new grant takes to reach the other pipeline, so the link also stays with its
  // feeder until its last result has reached the packer.
  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      for (int l = 0; l < Links; l++) begin
        usable[p][l] = open_links[l] && ((count_q[l] == '0 && draining_q[l] == '0)
            || bound_q[l] == PipeW'(p));
      end
    end
  end

  // Within a round the open link with the most credit goes first. The largest credit is a cycle
  // old, so an empty match falls back to every credited link. Links being read count, and a new
  // round takes the largest refill.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_credit_q <= '0;
    end else begin
      top_credit_q <= new_round ? largest_credit(refill, members) :
          largest_credit(credit_q, members);
    end
  end

  // free pipes, with grants still in flight
  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      pipe_free[p] = feeder_ready_i[p] && !grant_valid_o[p]
          && !(pick_valid_q && pick_pipe_q == PipeW'(p));
    end
  end

  // A round stays open while any link in it has credit, even one that waits for its own feeder,
  // and a pipe is served only by links with credit until the round is over. A link keeps its pipe
  // while it is backlogged, so serving the idle pipe from the next round would cut the credit of
  // the links bound to the busier one.
  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      servable[p] = (usable[p] & (round_open ? has_credit : '1)) != '0;
    end
  end

  // pipes taken in turn, skipping a pipe that cannot be served
  always_comb begin
    pipe_found = 1'b0;
    pick_pipe  = '0;
    for (int step = 1; step <= Pipes; step++) begin
      int unsigned p;
      p = int'(last_pipe_q) + step;
      if (p >= Pipes) begin
        p = p - Pipes;
      end
      if (!pipe_found && pipe_free[p] && servable[p]) begin
        pipe_found = 1'b1;
        pick_pipe  = PipeW'(p);
      end
    end
  end

  always_comb begin
    pipe_links = usable[pick_pipe];
    for (int l = 0; l < Links; l++) begin
      credited[l] = pipe_links[l] && has_credit[l];
      richest[l]  = credited[l] && (credit_q[l] >= top_credit_q);
    end
  end

  assign new_round = pipe_found && (credited == '0);
  always_comb begin
    if (new_round) begin
      request = pipe_links;
    end else begin
      request = (richest != '0) ? richest : credited;
    end
  end
  assign pick_valid = pipe_found;

  // round robin from the link after the last pick
  always_comb begin
    upper_request = request & upper_mask_q;
    pick_onehot   = (upper_request != '0) ? lowest_set(upper_request) : lowest_set(request);
    if (!pick_valid) begin
      pick_onehot = '0;
    end
    pick_link = '0;
    for (int l = 0; l < Links; l++) begin
      if (pick_onehot[l]) begin
        pick_link = pick_link | SCH_LINK_W'(l);
      end
    end
  end

  // A link keeps at most one round of credit into the next round, and only
  // while it has a complete event and is active.
  always_comb begin
    for (int l = 0; l < Links; l++) begin
      weight[l] = (link_ctrl_i[l].weight == '0) ? credit_t'(1) : credit_t'(link_ctrl_i[l].weight);
      refill[l] = weight[l];
      if (holding[l] && link_state_i[l].active) begin
        refill[l] = weight[l] + ((credit_q[l] < weight[l]) ? credit_q[l] : weight[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        if (new_round) begin
          credit_q[l] <= refill[l] - credit_t'(pick_onehot[l]);
        end else if (pick_onehot[l]) begin
          credit_q[l] <= credit_q[l] - credit_t'(1);
        end
      end
    end
  end

  // links held by a feeder
  always_comb begin
    done_mask = '0;
    for (int p = 0; p < Pipes; p++) begin
      if (feeder_done_i[p]) begin
        done_mask[LinkIdxW'(feeder_done_link_i[p])] = 1'b1;
      end
    end
  end

  // slots read, and events whose last result has left the pipeline
  always_comb begin
    read_mask   = '0;
    result_mask = '0;
    for (int p = 0; p < Pipes; p++) begin
      if (feeder_read_i[p]) begin
        read_mask[LinkIdxW'(feeder_read_link_i[p])] = 1'b1;
      end
      if (result_done_i[p]) begin
        result_mask[LinkIdxW'(result_done_link_i[p])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
      taken_q <= '0;
      count_q <= '0;
      bound_q <= '0;
      draining_q <= '0;
    end else begin
      taken_q <= pick_onehot;
      for (int l = 0; l < Links; l++) begin
        unread_q[l] <= unread_q[l] + UnreadW'(pick_onehot[l]) - UnreadW'(read_mask[l]);
        count_q[l] <= count_q[l] + CountW'(pick_onehot[l]) - CountW'(done_mask[l]);
        draining_q[l] <= draining_q[l] + DrainW'(done_mask[l]) - DrainW'(result_mask[l]);
        if (pick_onehot[l]) begin
          bound_q[l] <= pick_pipe;
        end
      end
    end
  end

  // pick register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_link_q  <= '0;
      pick_pipe_q  <= '0;
      upper_mask_q <= '1;
      last_pipe_q  <= PipeW'(Pipes - 1);
    end else begin
      pick_valid_q <= pick_valid;
      if (pick_valid) begin
        pick_link_q  <= pick_link;
        pick_pipe_q  <= pick_pipe;
        upper_mask_q <= prefix_or(pick_onehot) << 1;
        last_pipe_q  <= pick_pipe;
      end
    end
  end

  assign event_take_o = taken_q;

  // grant and reservation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_o   <= '0;
      reserve_valid_o <= 1'b0;
      reserve_link_o  <= '0;
      reserve_seq_o   <= '0;
    end else begin
      for (int p = 0; p < Pipes; p++) begin
        grant_valid_o[p] <= pick_valid_q && (pick_pipe_q == PipeW'(p));
      end
      reserve_valid_o <= pick_valid_q;
      if (pick_valid_q) begin
        reserve_link_o <= pick_link_q;
        reserve_seq_o  <= event_desc_i[pick_link_q].seq;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Pipes; p++) begin
      if (pick_valid_q && (pick_pipe_q == PipeW'(p))) begin
        grant_o[p].link <= pick_link_q;
        grant_o[p].rec_base <= rec_alloc_ptr_i[pick_link_q];
        grant_o[p].desc <= event_desc_i[pick_link_q];
      end
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_valid_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_onehot));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q |-> 32'(pick_link_q) < Links);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_valid_o == (grant_valid_o != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      new_round |-> credited == '0 && pipe_links != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_round |-> !round_open);

  // one event taken once
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick_onehot & taken_q) == '0);

  for (genvar p = 1; p < Pipes; p++) begin : g_pair_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        feeder_done_i[p] && feeder_done_i[0] |-> feeder_done_link_i[p] != feeder_done_link_i[0]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        feeder_read_i[p] && feeder_read_i[0] |-> feeder_read_link_i[p] != feeder_read_link_i[0]);
  end

  for (genvar l = 0; l < Links; l++) begin : g_link_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_onehot[l] |-> event_ready_i[l] && room_q[l]
            && (new_round || has_credit[l]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_q[l] <= credit_t'(2 * ((1 << SCH_WEIGHT_W) - 1))
            && credit_q[l] >= credit_t'(0));

    // bound feeder and event count
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_onehot[l] && count_q[l] != '0 |-> pick_pipe == bound_q[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_onehot[l] && !done_mask[l] |-> 32'(count_q[l]) < FeederEvents);
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_mask[l] |-> count_q[l] != '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q[l]) <= FeederEvents);
    assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q[l] |-> event_ready_i[l]);

    // granted events not yet read
    assert property (@(posedge clk_i) disable iff (!rst_ni) unread_q[l] <= UnreadLimit);
    assert property (@(posedge clk_i) disable iff (!rst_ni) unread_q[l] <= count_q[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_mask[l] |-> unread_q[l] != '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_mask[l] |-> draining_q[l] != '0 || done_mask[l]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) draining_q[l] != '1);
  end

  for (genvar p = 0; p < Pipes; p++) begin : g_pipe_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o[p] |-> feeder_ready_i[p]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_valid_o[p] |-> reserve_link_o == grant_o[p].link
            && unread_q[LinkIdxW'(grant_o[p].link)] != '0
            && bound_q[LinkIdxW'(grant_o[p].link)] == PipeW'(p));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_valid_o[p] |-> rec_free_i[grant_o[p].link] >= FragRoom
            && grant_o[p].rec_base == rec_alloc_ptr_i[grant_o[p].link]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        feeder_read_i[p] |-> 32'(feeder_read_link_i[p]) < Links
            && unread_q[LinkIdxW'(feeder_read_link_i[p])] != '0
            && bound_q[LinkIdxW'(feeder_read_link_i[p])] == PipeW'(p));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        feeder_done_i[p] |-> 32'(feeder_done_link_i[p]) < Links
            && bound_q[LinkIdxW'(feeder_done_link_i[p])] == PipeW'(p));
  end

endmodule
