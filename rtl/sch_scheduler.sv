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
    input logic [Pipes-1:0] feeder_done_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] feeder_done_link_i
);

  localparam int unsigned PipeW = (Pipes > 1) ? $clog2(Pipes) : 1;
  localparam int unsigned LinkIdxW = (Links > 1) ? $clog2(Links) : 1;
  localparam int unsigned CreditW = SCH_WEIGHT_W + 1;
  localparam int unsigned TreeSize = 1 << LinkIdxW;
  localparam int unsigned FragWords = sch_fragment_rec_words(CFG);
  localparam logic [SCH_REC_AW:0] FragRoom = (SCH_REC_AW + 1)'(FragWords);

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

  function automatic logic [CreditW-1:0] largest_credit(logic [Links-1:0][CreditW-1:0] credit,
                                                        logic [Links-1:0] valid);
    logic [TreeSize-1:0][CreditW-1:0] level;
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

  logic [Links-1:0] candidate_q;
  logic [Links-1:0] in_feeder_q;
  logic [Links-1:0][CreditW-1:0] credit_q;
  logic [CreditW-1:0] top_credit_q;
  logic [Links-1:0] upper_mask_q;
  logic [PipeW-1:0] last_pipe_q;

  logic pick_valid_q;
  logic [SCH_LINK_W-1:0] pick_link_q;
  logic [PipeW-1:0] pick_pipe_q;

  logic [Links-1:0] open_links;
  logic [Links-1:0] credited;
  logic [Links-1:0] richest;
  logic [Links-1:0] request;
  logic [Links-1:0] upper_request;
  logic [Links-1:0] pick_onehot;
  logic [SCH_LINK_W-1:0] pick_link;
  logic [Pipes-1:0] pipe_free;
  logic [PipeW-1:0] pick_pipe;
  logic pipe_found;
  logic pick_valid;
  logic new_round;
  logic [Links-1:0] done_mask;
  logic [Links-1:0][CreditW-1:0] weight;
  logic [Links-1:0][CreditW-1:0] refill;

  // eligibility
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        candidate_q[l] <= event_ready_i[l] && (rec_free_i[l] >= FragRoom);
      end
    end
  end

  // A link picked in the last two cycles can still look eligible in
  // candidate_q and rec_free_i, so the current in_feeder_q masks it.
  always_comb begin
    open_links = candidate_q & ~in_feeder_q;
    for (int l = 0; l < Links; l++) begin
      credited[l] = open_links[l] && (credit_q[l] != '0);
      richest[l]  = credited[l] && (credit_q[l] >= top_credit_q);
    end
  end

  // Within a round the open link with the most credit goes first, so a link
  // that was held by its feeder still spends its weight before the round
  // ends. The largest credit is a cycle old, and an empty match falls back to
  // every credited link.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_credit_q <= '0;
    end else begin
      top_credit_q <= largest_credit(credit_q, open_links);
    end
  end

  // free pipes, with grants still in flight
  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      pipe_free[p] = feeder_ready_i[p] && !grant_valid_o[p]
          && !(pick_valid_q && pick_pipe_q == PipeW'(p));
    end
  end

  // pipes taken in turn
  always_comb begin
    pipe_found = 1'b0;
    pick_pipe  = '0;
    for (int step = 1; step <= Pipes; step++) begin
      int unsigned p;
      p = int'(last_pipe_q) + step;
      if (p >= Pipes) begin
        p = p - Pipes;
      end
      if (!pipe_found && pipe_free[p]) begin
        pipe_found = 1'b1;
        pick_pipe  = PipeW'(p);
      end
    end
  end

  // Credits count events, because every link event costs the same C channel
  // cycles. A round ends when no open link has credit left.
  assign new_round = pipe_found && (open_links != '0) && (credited == '0);
  assign request = new_round ? open_links : ((richest != '0) ? richest : credited);
  assign pick_valid = pipe_found && (request != '0);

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
      weight[l] = (link_ctrl_i[l].weight == '0) ? CreditW'(1) : CreditW'(link_ctrl_i[l].weight);
      refill[l] = weight[l];
      if (event_ready_i[l] && link_state_i[l].active) begin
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
          credit_q[l] <= refill[l] - CreditW'(pick_onehot[l]);
        end else if (pick_onehot[l]) begin
          credit_q[l] <= credit_q[l] - 1'b1;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_feeder_q <= '0;
    end else begin
      in_feeder_q <= (in_feeder_q & ~done_mask) | pick_onehot;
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
      new_round |-> credited == '0 && open_links != '0);

  // no link in two feeders
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick_onehot & in_feeder_q) == '0);

  for (genvar p = 1; p < Pipes; p++) begin : g_pair_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        feeder_done_i[p] && feeder_done_i[0] |-> feeder_done_link_i[p] != feeder_done_link_i[0]);
  end

  for (genvar l = 0; l < Links; l++) begin : g_link_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pick_onehot[l] |-> candidate_q[l] && (new_round || credit_q[l] != '0));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_q[l] <= CreditW'(2 * ((1 << SCH_WEIGHT_W) - 1)));
  end

  for (genvar p = 0; p < Pipes; p++) begin : g_pipe_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o[p] |-> feeder_ready_i[p]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_valid_o[p] |-> reserve_link_o == grant_o[p].link
            && in_feeder_q[LinkIdxW'(grant_o[p].link)]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_valid_o[p] |-> event_ready_i[LinkIdxW'(grant_o[p].link)]
            && rec_free_i[grant_o[p].link] >= FragRoom
            && grant_o[p].rec_base == rec_alloc_ptr_i[grant_o[p].link]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        feeder_done_i[p] |-> 32'(feeder_done_link_i[p]) < Links
            && in_feeder_q[LinkIdxW'(feeder_done_link_i[p])]);
  end

endmodule
