module sch_out_arbiter_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned Links = SCH_FORMAL_CFG.links,
    localparam int unsigned Pipes = SCH_FORMAL_CFG.pipelines,
    localparam int unsigned Depth = SCH_FORMAL_CFG.record_fifo_depth,
    localparam int unsigned RecAW = $clog2(Depth),
    localparam int unsigned FragWords = sch_fragment_rec_words(SCH_FORMAL_CFG),
    localparam int unsigned LeftW = $clog2(FragWords + 1),
    localparam int unsigned LinkIdxW = $clog2(Links)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_i,
    input logic [LinkIdxW-1:0] reserve_link_i,
    input logic next_accept_i,
    input logic commit_i,
    input logic [LinkIdxW-1:0] commit_link_i,
    input logic tready_i
);

  localparam logic [SCH_SEQ_W-1:0] HalfRange = SCH_SEQ_W'(1 << (SCH_SEQ_W - 1));

  // arbiter ports and state
  logic reserve;
  logic [Links-1:0][SCH_REC_AW:0] rec_free;
  sch_rec_wr_t [Pipes-1:0] rec_wr;
  sch_header_t header;
  logic tvalid;
  logic [Links-1:0][RecAW:0] alloc_ptr;
  logic [Links-1:0][RecAW:0] commit_ptr;
  logic [Links-1:0][RecAW:0] start_ptr;
  logic [Links-1:0][RecAW:0] rec_rd_ptr;
  logic [Links-1:0] ready;
  logic [Links-1:0][SCH_SEQ_W-1:0] head_seq;
  logic active;
  logic [SCH_LINK_W-1:0] cur_link;
  logic [LeftW-1:0] rec_left;
  logic advance;
  logic pick_valid;
  logic [SCH_LINK_W-1:0] pick_link;
  logic [SCH_SEQ_W-1:0] seq_q;

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // The scheduler reserves while a link has room, and consecutive reservations belong to the
  // same accept or the next. One packer commits the oldest open fragment of a link with its
  // header. Record words are left out because the pick never looks at them, and fragments carry
  // no raw words, so every packet has the shortest length.
  assign reserve = reserve_i && rec_free[reserve_link_i] >= (SCH_REC_AW + 1)'(FragWords);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (reserve && next_accept_i) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  always_comb begin
    header = '0;
    header.marker = SCH_HEADER_MARKER;
    header.link = SCH_LINK_W'(commit_link_i);
    rec_wr = '0;
    rec_wr[0].valid = commit_i && alloc_ptr[commit_link_i] != commit_ptr[commit_link_i];
    rec_wr[0].link = SCH_LINK_W'(commit_link_i);
    rec_wr[0].addr = SCH_REC_AW'(commit_ptr[commit_link_i][RecAW-1:0]);
    rec_wr[0].commit = 1'b1;
    rec_wr[0].data = header;
  end

  sch_out_arbiter_dut_formal u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_valid_i(reserve),
      .reserve_link_i (SCH_LINK_W'(reserve_link_i)),
      .reserve_seq_i  (seq_q),
      .rec_free_o     (rec_free),
      .rec_wr_i       (rec_wr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready_i),
      .alloc_ptr_o    (alloc_ptr),
      .commit_ptr_o   (commit_ptr),
      .start_ptr_o    (start_ptr),
      .rec_rd_ptr_o   (rec_rd_ptr),
      .ready_o        (ready),
      .head_seq_o     (head_seq),
      .active_o       (active),
      .cur_link_o     (cur_link),
      .rec_left_o     (rec_left),
      .advance_o      (advance),
      .pick_valid_o   (pick_valid),
      .pick_link_o    (pick_link)
  );

  // Waiting fragments span at most Links * Depth / FragWords accepts here, fewer than 64, and the
  // ready heads are assumed to stay within 64 numbers of the newest from any state the induction
  // starts in.
  logic heads_in_range;

  always_comb begin
    heads_in_range = 1'b1;
    for (int l = 0; l < Links; l++) begin
      if (ready[l] && seq_q - head_seq[l] >= HalfRange) begin
        heads_in_range = 1'b0;
      end
    end
  end

  assume property (@(posedge clk_i) disable iff (!rst_ni) heads_in_range);

  // heads, readiness and the previous link, two cycles back
  logic [1:0][Links-1:0] ready_d;
  logic [1:0][Links-1:0][SCH_SEQ_W-1:0] seq_d;
  logic [1:0][SCH_LINK_W-1:0] cur_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_d <= '0;
      seq_d   <= '0;
      cur_d   <= '0;
    end else begin
      ready_d <= {ready_d[0], ready};
      seq_d   <= {seq_d[0], head_seq};
      cur_d   <= {cur_d[0], cur_link};
    end
  end

  function automatic logic older(logic [SCH_SEQ_W-1:0] a, logic [SCH_SEQ_W-1:0] b);
    logic [SCH_SEQ_W-1:0] distance;
    distance = b - a;
    return distance != '0 && distance < HalfRange;
  endfunction

  function automatic int unsigned turn(int unsigned link, int unsigned previous);
    return (link + Links - previous - 1) % Links;
  endfunction

  // the pick is the oldest head ready two cycles before, ties going round robin
  logic pick_oldest;

  always_comb begin
    pick_oldest = pick_valid == (ready_d[1] != '0);
    if (pick_valid) begin
      if (32'(pick_link) >= Links || !ready_d[1][pick_link[LinkIdxW-1:0]]) begin
        pick_oldest = 1'b0;
      end
      for (int j = 0; j < Links; j++) begin
        if (ready_d[1][j] && 32'(pick_link) != j) begin
          if (older(seq_d[1][j], seq_d[1][pick_link[LinkIdxW-1:0]])) begin
            pick_oldest = 1'b0;
          end
          if (seq_d[1][j] == seq_d[1][pick_link[LinkIdxW-1:0]] && turn(
                  j, 32'(cur_d[1])
              ) < turn(
                  32'(pick_link), 32'(cur_d[1])
              )) begin
            pick_oldest = 1'b0;
          end
        end
      end
    end
  end

  // buffer pointers and the reader agree
  logic pointers_agree;
  logic [LeftW-1:0] lead;
  logic [RecAW:0] queued;
  logic [RecAW:0] waiting;
  logic [RecAW:0] closed;

  always_comb begin
    pointers_agree = (active || rec_left == '0) && 32'(rec_left) <= FragWords &&
        32'(cur_link) < Links;
    for (int l = 0; l < Links; l++) begin
      lead = (active && 32'(cur_link) == l && 32'(rec_left) != FragWords) ? rec_left : '0;
      queued = alloc_ptr[l] - rec_rd_ptr[l];
      waiting = alloc_ptr[l] - start_ptr[l];
      closed = commit_ptr[l] - start_ptr[l];
      if (start_ptr[l] - rec_rd_ptr[l] != (RecAW + 1)'(lead) || closed > waiting ||
          32'(queued) > Depth || 32'(waiting) % FragWords != 0 || 32'(closed) % FragWords != 0) begin
        pointers_agree = 1'b0;
      end
      if (active && 32'(cur_link) == l && 32'(rec_left) == FragWords && !ready[l]) begin
        pointers_agree = 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(advance && pick_valid) || ready[pick_link[LinkIdxW-1:0]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_oldest);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pointers_agree);

  // reachability
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  advance && pick_valid && pick_link != cur_link && tvalid && ready != '0 &&
                  head_seq[0] == head_seq[1] && ready[0] && ready[1]);

endmodule
