module sch_out_arbiter
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type link_ctrl_t = sch_link_ctrl_t,
    parameter type rec_wr_t = sch_rec_wr_t,
    parameter type raw_wr_t = sch_raw_wr_t,
    parameter type raw_debit_t = sch_raw_debit_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned Pipes = CFG.pipelines
) (
    input logic clk_i,
    input logic rst_ni,
    input logic xing_tick_i,

    // raw credit fields only
    // verilator lint_off UNUSEDSIGNAL
    input link_ctrl_t [Links-1:0] link_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL

    // reservations
    input logic reserve_valid_i,
    input logic [SCH_LINK_W-1:0] reserve_link_i,
    input logic [SCH_SEQ_W-1:0] reserve_seq_i,
    output logic [Links-1:0][SCH_REC_AW:0] rec_free_o,
    output logic [Links-1:0][SCH_REC_AW-1:0] rec_alloc_ptr_o,

    // packer writes
    input rec_wr_t [Pipes-1:0] rec_wr_i,
    input raw_wr_t [Pipes-1:0] raw_wr_i,
    input raw_debit_t [Pipes-1:0] raw_debit_i,
    output logic [Links-1:0][SCH_RAW_BITS_W-1:0] raw_credit_o,
    output logic [Links-1:0][SCH_RAW_AW:0] raw_free_o,
    output logic [Pipes-1:0] commit_valid_o,
    output logic [Pipes-1:0][SCH_LINK_W-1:0] commit_link_o,
    output logic [Pipes-1:0] commit_bank_o,

    // daq stream
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [SCH_AXI_W-1:0] m_axis_tdata_o,
    output logic m_axis_tlast_o
);

  localparam int unsigned RecAW = $clog2(CFG.record_fifo_depth);
  localparam int unsigned FragWords = sch_fragment_rec_words(CFG);
  localparam int unsigned RawMaxWords = sch_raw_max_words(CFG);
  localparam int unsigned RecLeftW = $clog2(FragWords + 1);
  localparam int unsigned MaxChanBits = CFG.max_window * CFG.sample_width;
  localparam int unsigned ChanBitsW = $clog2(MaxChanBits + 1);
  localparam int unsigned LinkIdxW = (Links > 1) ? $clog2(Links) : 1;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned BeatW = SCH_RAW_WORDS_W + 1;
  localparam logic [SCH_SEQ_W-1:0] HalfRange = SCH_SEQ_W'(1 << (SCH_SEQ_W - 1));

  typedef struct packed {
    logic last;
    logic [SCH_AXI_W-1:0] data;
  } out_word_t;

  // the pick needs three cycles after a fragment starts, and the raw count must be back before
  // the last record word is read, so a packet must last at least four cycles
  if (FragWords < 4) begin : g_frag_check
    $error("fragments need at least three record words");
  end

  // older when b - a is 1 to 63 modulo 128
  function automatic logic older(logic [SCH_SEQ_W-1:0] a, logic [SCH_SEQ_W-1:0] b);
    logic [SCH_SEQ_W-1:0] distance;
    distance = b - a;
    return distance != '0 && !distance[SCH_SEQ_W-1];
  endfunction

  // commits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_o <= '0;
      commit_link_o  <= '0;
      commit_bank_o  <= '0;
    end else begin
      for (int p = 0; p < Pipes; p++) begin
        commit_valid_o[p] <= rec_wr_i[p].valid && rec_wr_i[p].commit;
        commit_link_o[p]  <= rec_wr_i[p].link;
        commit_bank_o[p]  <= rec_wr_i[p].bank;
      end
    end
  end

  // link buffers and credits
  logic [Links-1:0] ready;
  logic [Links-1:0][SCH_SEQ_W-1:0] head_seq;
  logic [Links-1:0] rec_re;
  logic [Links-1:0] start;
  logic [Links-1:0] raw_re;
  logic [Links-1:0][SCH_AXI_W-1:0] rec_rdata;
  logic [Links-1:0][SCH_AXI_W-1:0] raw_rdata;

  for (genvar l = 0; l < Links; l++) begin : g_link
    logic rec_we;
    logic commit;
    logic [RecAW-1:0] rec_waddr;
    logic [SCH_AXI_W-1:0] rec_wdata;
    logic raw_we;
    logic [SCH_AXI_W-1:0] raw_wdata;
    logic [Pipes-1:0][ChanBitsW-1:0] debit;
    logic [Pipes-1:0] rec_hits;
    logic [Pipes-1:0] raw_hits;

    always_comb begin
      rec_we = 1'b0;
      commit = 1'b0;
      rec_waddr = '0;
      rec_wdata = '0;
      raw_we = 1'b0;
      raw_wdata = '0;
      for (int p = 0; p < Pipes; p++) begin
        rec_hits[p] = rec_wr_i[p].valid && rec_wr_i[p].link == SCH_LINK_W'(l);
        raw_hits[p] = raw_wr_i[p].valid && raw_wr_i[p].link == SCH_LINK_W'(l);
        if (rec_hits[p]) begin
          rec_we = 1'b1;
          commit = rec_wr_i[p].commit;
          rec_waddr = rec_wr_i[p].addr[RecAW-1:0];
          rec_wdata = rec_wr_i[p].data;
        end
        if (raw_hits[p]) begin
          raw_we = 1'b1;
          raw_wdata = raw_wr_i[p].data;
        end
        if (raw_debit_i[p].valid && raw_debit_i[p].link == SCH_LINK_W'(l)) begin
          debit[p] = raw_debit_i[p].bits[ChanBitsW-1:0];
        end else begin
          debit[p] = '0;
        end
      end
    end

    sch_out_buffer #(
        .CFG(CFG)
    ) u_buffer (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .reserve_i      (reserve_valid_i && reserve_link_i == SCH_LINK_W'(l)),
        .reserve_seq_i  (reserve_seq_i),
        .rec_free_o     (rec_free_o[l]),
        .rec_alloc_ptr_o(rec_alloc_ptr_o[l]),
        .rec_we_i       (rec_we),
        .rec_waddr_i    (rec_waddr),
        .rec_wdata_i    (rec_wdata),
        .commit_i       (commit),
        .raw_we_i       (raw_we),
        .raw_wdata_i    (raw_wdata),
        .raw_free_o     (raw_free_o[l]),
        .ready_o        (ready[l]),
        .head_seq_o     (head_seq[l]),
        .rec_re_i       (rec_re[l]),
        .start_i        (start[l]),
        .rec_rdata_o    (rec_rdata[l]),
        .raw_re_i       (raw_re[l]),
        .raw_rdata_o    (raw_rdata[l])
    );

    sch_raw_credit #(
        .CFG(CFG)
    ) u_credit (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .tick_i  (xing_tick_i),
        .rate_i  (link_ctrl_i[l].raw_rate),
        .burst_i (link_ctrl_i[l].raw_burst),
        .debit_i (debit),
        .credit_o(raw_credit_o[l])
    );

    // one writer a cycle, because a link's next event reaches the other pipeline only after its
    // last channel has left the feeder
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_hits));
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(raw_hits));
  end

  // reader state
  logic active;
  logic [SCH_LINK_W-1:0] cur_link;
  logic [RecLeftW-1:0] rec_left;
  logic [SCH_RAW_WORDS_W-1:0] raw_left;

  // reads in flight
  logic read_valid;
  logic [SCH_LINK_W-1:0] read_link;
  logic read_raw;
  logic read_header;
  logic read_last;
  logic [SCH_AXI_W-1:0] read_data;

  // fields for the assertions
  // verilator lint_off UNUSEDSIGNAL
  sch_header_t read_hdr;
  // verilator lint_on UNUSEDSIGNAL

  // output queue
  out_word_t out_head;
  logic out_full;
  logic out_empty;
  logic [OutCountW-1:0] out_count;

  // pick stage 1, pairwise order
  // the older head wins, and equal heads go round robin from the link after cur_link. the modular
  // compare holds because waiting fragments span fewer than 64 accepts (16 queued, 8 in a
  // derandomizer, two in the feeders and at most 16 in a record fifo)
  logic [Links-1:0] after_cur;
  logic [Links-1:0][Links-1:0] beats;
  logic [Links-1:0][Links-1:0] beats_q;
  logic [Links-1:0] seen_q;

  always_comb begin
    for (int i = 0; i < Links; i++) begin
      after_cur[i] = SCH_LINK_W'(i) > cur_link;
    end
  end

  always_comb begin
    beats = '0;
    for (int i = 0; i < Links; i++) begin
      for (int j = i + 1; j < Links; j++) begin
        if (head_seq[i] == head_seq[j]) begin
          beats[i][j] = after_cur[i] || !after_cur[j];
        end else begin
          beats[i][j] = older(head_seq[i], head_seq[j]);
        end
        beats[j][i] = !beats[i][j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
      seen_q  <= '0;
    end else begin
      beats_q <= beats;
      seen_q  <= ready;
    end
  end

  // pick stage 2, one winner
  logic [Links-1:0] winner;
  logic [SCH_LINK_W-1:0] winner_link;
  logic pick_valid_q;
  logic [SCH_LINK_W-1:0] pick_link_q;

  always_comb begin
    winner = seen_q;
    winner_link = '0;
    for (int i = 0; i < Links; i++) begin
      for (int j = 0; j < Links; j++) begin
        if (i != j && seen_q[j] && !beats_q[i][j]) begin
          winner[i] = 1'b0;
        end
      end
      if (winner[i]) begin
        winner_link = winner_link | SCH_LINK_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_link_q  <= '0;
    end else begin
      pick_valid_q <= winner != '0;
      pick_link_q  <= winner_link;
    end
  end

  // issue
  logic [OutCountW:0] out_used;
  logic space;
  logic issue;
  logic issue_rec;
  logic issue_raw;
  logic issue_header;
  logic issue_last;
  logic advance;

  assign out_used = (OutCountW + 1)'(out_count) + (OutCountW + 1)'(read_valid);
  assign space = out_used < (OutCountW + 1)'(OutDepth);
  assign issue = active && space;
  assign issue_rec = issue && rec_left != '0;
  assign issue_raw = issue && rec_left == '0;
  assign issue_header = issue && rec_left == RecLeftW'(FragWords);
  assign issue_last = issue && ((rec_left == RecLeftW'(1) && raw_left == '0) ||
                                (rec_left == '0 && raw_left == SCH_RAW_WORDS_W'(1)));

  for (genvar l = 0; l < Links; l++) begin : g_read
    assign rec_re[l] = issue_rec && cur_link == SCH_LINK_W'(l);
    assign start[l]  = issue_header && cur_link == SCH_LINK_W'(l);
    assign raw_re[l] = issue_raw && cur_link == SCH_LINK_W'(l);
  end

  // a packet boundary takes the registered pick. it has seen the current link's head change,
  // because a packet takes at least four cycles, and only the current link can have lost readiness
  assign advance = issue_last || !active;

  // round robin starts at link 0 after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active   <= 1'b0;
      cur_link <= SCH_LINK_W'(Links - 1);
      rec_left <= '0;
      raw_left <= '0;
    end else if (advance) begin
      raw_left <= '0;
      if (pick_valid_q) begin
        active   <= 1'b1;
        cur_link <= pick_link_q;
        rec_left <= RecLeftW'(FragWords);
      end else begin
        active   <= 1'b0;
        rec_left <= '0;
      end
    end else if (read_valid && read_header) begin
      raw_left <= read_hdr.raw_words;
      if (issue_rec) begin
        rec_left <= rec_left - 1'b1;
      end
    end else if (issue_rec) begin
      rec_left <= rec_left - 1'b1;
    end else if (issue_raw) begin
      raw_left <= raw_left - 1'b1;
    end
  end

  // read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid  <= 1'b0;
      read_link   <= '0;
      read_raw    <= 1'b0;
      read_header <= 1'b0;
      read_last   <= 1'b0;
    end else begin
      read_valid  <= issue;
      read_link   <= cur_link;
      read_raw    <= issue_raw;
      read_header <= issue_header;
      read_last   <= issue_last;
    end
  end

  assign read_data = read_raw ? raw_rdata[read_link[LinkIdxW-1:0]] :
      rec_rdata[read_link[LinkIdxW-1:0]];
  assign read_hdr = read_data;

  // deep enough for back-to-back words
  sch_fifo #(
      .data_t(out_word_t),
      .DEPTH (OutDepth)
  ) u_out_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_valid),
      .data_i ({read_last, read_data}),
      .full_o (out_full),
      .pop_i  (m_axis_tvalid_o && m_axis_tready_i),
      .data_o (out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign m_axis_tvalid_o = !out_empty;
  assign m_axis_tdata_o  = out_head.data;
  // the queue storage has no reset, so tlast is forced low while the queue is empty
  assign m_axis_tlast_o  = !out_empty && out_head.last;

  // packet monitor
  logic handshake;
  logic out_hold;
  // verilator lint_off UNUSEDSIGNAL
  sch_header_t out_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic [BeatW-1:0] out_beat;
  logic [BeatW-1:0] out_length;
  logic [BeatW-1:0] expected_length;

  assign handshake = m_axis_tvalid_o && m_axis_tready_i;
  assign out_hold = m_axis_tvalid_o && !m_axis_tready_i;
  assign out_hdr = m_axis_tdata_o;
  assign expected_length = (out_beat == '0) ? BeatW'(FragWords) + BeatW'(out_hdr.raw_words) :
      out_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_beat   <= '0;
      out_length <= '0;
    end else if (handshake) begin
      out_beat   <= m_axis_tlast_o ? '0 : out_beat + 1'b1;
      out_length <= expected_length;
    end
  end

  // read stage word count
  logic [BeatW-1:0] words_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_left <= '0;
    end else if (read_valid) begin
      words_left <= read_header ? BeatW'(FragWords - 1) + BeatW'(read_hdr.raw_words) :
          words_left - 1'b1;
    end
  end

  // heads seen by the pick
  logic [Links-1:0][SCH_SEQ_W-1:0] seen_seq_q;
  logic [SCH_LINK_W-1:0] seen_cur_q;
  int unsigned seen_cur;
  logic heads_in_range;
  logic winner_oldest;

  always_ff @(posedge clk_i) begin
    seen_seq_q <= head_seq;
    seen_cur_q <= cur_link;
  end

  assign seen_cur = 32'(seen_cur_q);

  function automatic int unsigned turn(int unsigned link, int unsigned previous);
    return (link > previous) ? link - previous - 1 : link + Links - previous - 1;
  endfunction

  // all ready heads within 64 sequence numbers, because pairwise distances alone allow a cycle in
  // the older-than relation
  logic [Links-1:0] heads_after;

  always_comb begin
    heads_after   = ready;
    winner_oldest = 1'b1;
    for (int i = 0; i < Links; i++) begin
      for (int j = 0; j < Links; j++) begin
        if (ready[j] && head_seq[j] - head_seq[i] >= HalfRange) begin
          heads_after[i] = 1'b0;
        end
        if (winner[i] && seen_q[j] && i != j) begin
          if (older(seen_seq_q[j], seen_seq_q[i])) begin
            winner_oldest = 1'b0;
          end
          if (seen_seq_q[j] == seen_seq_q[i] && turn(j, seen_cur) < turn(i, seen_cur)) begin
            winner_oldest = 1'b0;
          end
        end
      end
    end
  end

  assign heads_in_range = ready == '0 || heads_after != '0;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_hold |=> m_axis_tvalid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_hold |=> $stable(out_head));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake |-> m_axis_tlast_o == (out_beat + 1'b1 == expected_length));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake && out_beat == '0 |-> out_hdr.marker == SCH_HEADER_MARKER);
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid |-> !out_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid && read_header |->
      read_hdr.marker == SCH_HEADER_MARKER && 32'(read_hdr.raw_words) <= RawMaxWords &&
      read_hdr.link == read_link);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid && read_header |-> !advance && !issue_raw);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_valid_i |-> 32'(reserve_link_i) < Links);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active |-> rec_left == '0);

  // whole packets in turn
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid |-> read_header == (words_left == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid && !read_header |-> read_link == $past(
      read_link
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid |-> read_last == (!read_header && words_left == BeatW'(1)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start));

  // the pick
  assert property (@(posedge clk_i) disable iff (!rst_ni) heads_in_range);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(winner));
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q != '0 |-> winner != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) winner_oldest);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q |-> 32'(pick_link_q) < Links);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && pick_valid_q |-> ready[pick_link_q[LinkIdxW-1:0]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_header |-> ready[cur_link[LinkIdxW-1:0]]);

  for (genvar p = 0; p < Pipes; p++) begin : g_pipe_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_wr_i[p].valid |-> 32'(rec_wr_i[p].link) < Links &&
        32'(rec_wr_i[p].addr) < CFG.record_fifo_depth);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        raw_wr_i[p].valid |-> 32'(raw_wr_i[p].link) < Links);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        raw_debit_i[p].valid |-> 32'(raw_debit_i[p].link) < Links);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        raw_debit_i[p].valid |-> 32'(raw_debit_i[p].bits) <= MaxChanBits);
  end

endmodule
