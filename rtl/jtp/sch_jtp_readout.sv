module sch_jtp_readout
  import sch_jtp_pkg::*;
#(
    parameter sch_jtp_cfg_t CFG = JTP_CFG_DEFAULT,
    parameter type accept_t = sch_jtp_accept_t,
    parameter type written_t = sch_jtp_written_t,
    parameter type ring_req_t = sch_jtp_ring_req_t,
    parameter type row_t = sch_jtp_row_t,
    parameter type events_t = sch_jtp_events_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned Depth = CFG.out_fifo_depth,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // crossing timebase
    input logic strobe_i,
    input logic [JTP_XING_W-1:0] crossing_i,

    // accept queue head
    input logic head_valid_i,
    input accept_t head_i,
    output logic head_pop_o,

    // record ring
    input written_t written_i,
    output ring_req_t record_req_o,
    input logic record_grant_i,
    input logic [JTP_RECORD_W-1:0] record_data_i,

    // tower rings
    output ring_req_t [Links-1:0] ring_req_o,
    input logic [Links-1:0] ring_grant_i,
    input row_t [Links-1:0] ring_row_i,

    // daq stream
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [JTP_AXI_W-1:0] m_axis_tdata_o,
    output logic m_axis_tlast_o,

    output events_t events_o
);

  localparam int unsigned LinkW = $clog2(Links);
  localparam int unsigned RecordOnlyWords = 1 + JTP_RECORD_WORDS;
  localparam int unsigned TowerWords = RecordOnlyWords + Links;
  localparam int unsigned SkidDepth = 3;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam logic [AddrW:0] DepthWords = (AddrW + 1)'(Depth);
  localparam logic [LinkW-1:0] LastLink = LinkW'(Links - 1);
  localparam int unsigned WordIndexW = $clog2(JTP_RECORD_WORDS);
  localparam logic [WordIndexW-1:0] LastRecordWord = WordIndexW'(JTP_RECORD_WORDS - 1);

  localparam logic [JTP_XING_W-1:0] ExpireAge = JTP_XING_W'(JTP_EXPIRE_AGE);
  localparam logic [JTP_XING_W-1:0] ExpireAgeBefore = JTP_XING_W'(JTP_EXPIRE_AGE - 1);

  if (Depth != (1 << AddrW) || Depth < 2 * TowerWords) begin : g_depth_check
    $error("output FIFO depth must be a power of two holding two whole fragments");
  end

  typedef enum logic [2:0] {
    BuildIdle,
    BuildHeader,
    BuildRecord,
    BuildWords,
    BuildTowers
  } build_state_e;

  typedef struct packed {
    logic last;
    logic [JTP_AXI_W-1:0] data;
  } out_word_t;

  // fragment pointers carry one wrap bit above the address
  logic [AddrW:0] alloc_ptr;
  logic [AddrW:0] wr_ptr;
  logic [AddrW:0] commit_ptr;
  logic [AddrW:0] rd_ptr;
  logic [AddrW:0] used;

  // take the head entry
  logic [JTP_WORDS_W-1:0] head_words;
  logic [JTP_XING_W-1:0] head_lag;
  logic head_ready;
  logic room;
  logic take;
  build_state_e state;

  assign head_words = head_i.expired ? JTP_WORDS_W'(1) :
      head_i.towers ? JTP_WORDS_W'(TowerWords) : JTP_WORDS_W'(RecordOnlyWords);
  assign head_lag = written_i.crossing - head_i.crossing;
  assign head_ready = head_i.expired || (written_i.valid && !head_lag[JTP_XING_W-1]);
  assign used = alloc_ptr - rd_ptr;
  assign room = 32'(DepthWords - used) >= 32'(head_words);
  assign take = (state == BuildIdle) && head_valid_i && head_ready && room;
  assign head_pop_o = take;

  // fragment builder
  accept_t frag;
  logic [JTP_WORDS_W-1:0] frag_words;
  logic [AddrW:0] frag_start;
  logic [WordIndexW-1:0] word_index;
  logic [LinkW-1:0] link;
  logic link_granted;
  logic record_wanted;

  // expiry of the entry under way
  logic [JTP_XING_W-1:0] head_age;
  logic [JTP_XING_W-1:0] frag_age;
  logic head_aged_q;
  logic frag_aged_q;
  logic take_q;
  logic aged;
  logic reading;
  logic abort;

  // The age is registered for the crossing open in the next cycle, so a strobe's expiry is seen
  // in the cycle its crossing takes effect, and the head's age covers the cycle after the take.
  assign head_age = crossing_i - head_i.crossing;
  assign frag_age = crossing_i - frag.crossing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_aged_q <= 1'b0;
      frag_aged_q <= 1'b0;
      take_q <= 1'b0;
    end else begin
      head_aged_q <= head_age >= ExpireAge || (strobe_i && head_age >= ExpireAgeBefore);
      frag_aged_q <= frag_age >= ExpireAge || (strobe_i && frag_age >= ExpireAgeBefore);
      take_q <= take;
    end
  end

  // An entry that expires while ring reads of its fragment remain gives up the reads, because
  // strobes closer than eight cycles can bring a newer crossing into its slots before they end.
  assign aged = take_q ? head_aged_q : frag_aged_q;
  assign reading = (state == BuildHeader && !frag.expired) || (state == BuildRecord) ||
      (state == BuildWords && frag.towers) || (state == BuildTowers);
  assign abort = aged && reading;

  assign link_granted = ring_grant_i[link];
  assign record_wanted = (state == BuildRecord) || (state == BuildHeader && !frag.expired);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= BuildIdle;
      frag <= '0;
      frag_words <= '0;
      frag_start <= '0;
      word_index <= '0;
      link <= '0;
    end else if (abort) begin
      frag.expired <= 1'b1;
      frag.towers <= 1'b0;
      frag_words <= JTP_WORDS_W'(1);
      state <= BuildHeader;
    end else begin
      unique case (state)
        BuildIdle: begin
          if (take) begin
            frag <= head_i;
            frag.towers <= head_i.towers && !head_i.expired;
            frag_words <= head_words;
            frag_start <= alloc_ptr;
            state <= BuildHeader;
          end
        end
        BuildHeader, BuildRecord: begin
          word_index <= '0;
          if (state == BuildHeader && frag.expired) begin
            state <= BuildIdle;
          end else if (record_grant_i) begin
            state <= BuildWords;
          end else begin
            state <= BuildRecord;
          end
        end
        BuildWords: begin
          word_index <= word_index + 1'b1;
          link <= '0;
          if (word_index == LastRecordWord) begin
            state <= frag.towers ? BuildTowers : BuildIdle;
          end
        end
        BuildTowers: begin
          if (link_granted) begin
            link  <= link + 1'b1;
            state <= (link == LastLink) ? BuildIdle : BuildTowers;
          end
        end
        default: state <= BuildIdle;
      endcase
    end
  end

  // ring requests, held until granted or given up
  assign record_req_o = '{valid: record_wanted && !aged, slot: frag.crossing[JTP_RING_AW-1:0]};

  for (genvar l = 0; l < Links; l++) begin : g_ring_req
    assign ring_req_o[l] = '{
            valid: (state == BuildTowers) && (link == LinkW'(l)) && !aged,
            slot: frag.crossing[JTP_RING_AW-1:0]
        };
  end

  // record word 0 arrives in the cycle after the grant, the other three are kept for later cycles
  sch_jtp_summary_t summary;
  logic [JTP_RECORD_WORDS-2:0][JTP_AXI_W-1:0] record_q;
  logic record_valid_q;
  logic [Links-1:0] inactive_q;
  logic record_arrives;

  assign summary = sch_jtp_summary_t'(record_data_i[JTP_AXI_W-1:0]);
  assign record_arrives = (state == BuildWords) && (word_index == '0);

  always_ff @(posedge clk_i) begin
    if (record_arrives) begin
      record_q <= record_data_i[JTP_RECORD_W-1:JTP_AXI_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      inactive_q <= '0;
    end else if (record_arrives) begin
      record_valid_q <= summary.valid;
      inactive_q <= summary.inactive_links[Links-1:0];
    end
  end

  // tower rows arrive in the cycle after their grant
  logic tower_arrives;
  logic [LinkW-1:0] arrive_link;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tower_arrives <= 1'b0;
      arrive_link   <= '0;
    end else begin
      tower_arrives <= (state == BuildTowers) && link_granted;
      arrive_link   <= link;
    end
  end

  // words in fragment order
  sch_jtp_header_t header;
  sch_jtp_tower_word_t tower_word;
  row_t arrive_row;
  logic tower_zero;
  logic load;
  logic load_last;
  logic [JTP_AXI_W-1:0] load_data;

  always_comb begin
    header = '0;
    header.marker = JTP_MARKER;
    header.evid = frag.evid;
    header.bcid = frag.bcid;
    header.flags.expired = frag.expired;
    header.flags.accepts_lost = frag.accepts_lost;
    header.flags.evid_jump = frag.evid_jump;
    header.flags.towers = frag.towers;
    header.words = frag_words;
    header.top_k = 4'(CFG.top_k);
    header.links = 8'(Links);
  end

  assign arrive_row = ring_row_i[arrive_link];
  assign tower_zero = !record_valid_q || inactive_q[arrive_link];
  assign tower_word = '{
          link: JTP_LINK_W'(arrive_link),
          status: tower_zero ? '0 : arrive_row.status,
          towers: tower_zero ? '0 : arrive_row.towers
      };

  always_comb begin
    load = 1'b0;
    load_last = 1'b0;
    load_data = header;
    if (state == BuildHeader) begin
      load = 1'b1;
      load_last = frag.expired;
    end else if (state == BuildWords) begin
      load = 1'b1;
      load_last = (word_index == LastRecordWord) && !frag.towers;
      load_data = (word_index == '0) ? record_data_i[JTP_AXI_W-1:0] : record_q[word_index-1'b1];
    end else if (tower_arrives) begin
      load = 1'b1;
      load_last = (arrive_link == LastLink);
      load_data = tower_word;
    end
    if (abort) begin
      load = 1'b0;
    end
  end

  // write stage
  logic wr_valid;
  logic wr_last;
  logic [JTP_AXI_W-1:0] wr_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid <= 1'b0;
      wr_last  <= 1'b0;
    end else begin
      wr_valid <= load;
      wr_last  <= load_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      wr_data <= load_data;
    end
  end

  // Output fifo, read only once a whole fragment is written. A fragment that gives up its reads
  // is rewound to its first word, which then takes the expired header.
  logic issue;
  logic read_valid;
  logic [JTP_AXI_W-1:0] read_data;
  logic skid_full;
  logic skid_empty;
  logic [SkidCountW-1:0] skid_count;
  out_word_t skid_head;

  // The skid holds the words in flight from the macro, so words leave back to back and the read
  // never waits on TREADY in the same cycle.
  assign issue = (commit_ptr != rd_ptr) && (32'(skid_count) + 32'(read_valid) < SkidDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr <= '0;
      wr_ptr <= '0;
      commit_ptr <= '0;
      rd_ptr <= '0;
      read_valid <= 1'b0;
    end else begin
      if (take) begin
        alloc_ptr <= alloc_ptr + (AddrW + 1)'(head_words);
      end else if (abort) begin
        alloc_ptr <= frag_start + 1'b1;
      end
      if (abort) begin
        wr_ptr <= frag_start;
      end else if (wr_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (wr_valid && wr_last) begin
        commit_ptr <= wr_ptr + 1'b1;
      end
      if (issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      read_valid <= issue;
    end
  end

  sch_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(JTP_AXI_W)
  ) u_fifo_ram (
      .clk_i  (clk_i),
      .we_i   (wr_valid),
      .waddr_i(wr_ptr[AddrW-1:0]),
      .wdata_i(wr_data),
      .re_i   (issue),
      .raddr_i(rd_ptr[AddrW-1:0]),
      .rdata_o(read_data)
  );

  // packet boundaries from the header word count
  sch_jtp_header_t read_header;
  logic [JTP_WORDS_W-1:0] words_left;
  logic read_first;
  logic read_last;

  assign read_header = read_data;
  assign read_first = (words_left == '0);
  assign read_last = read_first ? (read_header.words == JTP_WORDS_W'(1)) :
      (words_left == JTP_WORDS_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_left <= '0;
    end else if (read_valid) begin
      words_left <= read_first ? read_header.words - 1'b1 : words_left - 1'b1;
    end
  end

  sch_fifo #(
      .data_t(out_word_t),
      .DEPTH (SkidDepth)
  ) u_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_valid),
      .data_i ({read_last, read_data}),
      .full_o (skid_full),
      .pop_i  (m_axis_tvalid_o && m_axis_tready_i),
      .data_o (skid_head),
      .empty_o(skid_empty),
      .count_o(skid_count)
  );

  assign m_axis_tvalid_o = !skid_empty;
  assign m_axis_tdata_o  = skid_head.data;
  // the skid storage has no reset, so TLAST is held low while it is empty
  assign m_axis_tlast_o  = !skid_empty && skid_head.last;

  // counter events
  always_comb begin
    events_o = '0;
    events_o.fragment = m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o;
    events_o.expired = (take && head_i.expired) || abort;
  end

  // assertions
  logic handshake;
  logic out_hold;
  logic [Links-1:0] ring_valid;
  sch_jtp_header_t out_header;
  logic [JTP_WORDS_W-1:0] out_beat;
  logic [JTP_WORDS_W-1:0] out_length;
  logic [JTP_WORDS_W-1:0] expected_length;
  logic [Links-1:0] ring_read;
  logic any_read;

  assign handshake = m_axis_tvalid_o && m_axis_tready_i;
  assign out_hold = m_axis_tvalid_o && !m_axis_tready_i;
  assign out_header = m_axis_tdata_o;
  assign expected_length = (out_beat == '0) ? out_header.words : out_length;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      ring_valid[l] = ring_req_o[l].valid;
    end
  end

  assign ring_read = ring_grant_i & ring_valid;
  assign any_read  = ring_read != '0 || record_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_beat   <= '0;
      out_length <= '0;
    end else if (handshake) begin
      out_beat   <= m_axis_tlast_o ? '0 : out_beat + 1'b1;
      out_length <= expected_length;
    end
  end

  // event ID and BCID of every fragment taken and not yet sent, to check the output order
  typedef struct packed {
    logic [JTP_EVID_W-1:0] evid;
    logic [JTP_BCID_W-1:0] bcid;
  } order_t;

  localparam int unsigned OrderDepth = Depth + SkidDepth + 1;

  order_t order_head;
  logic order_full;
  logic order_empty;
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  logic header_out;

  assign header_out = handshake && (out_beat == '0);

  sch_fifo #(
      .data_t(order_t),
      .DEPTH (OrderDepth)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (take),
      .data_i ('{evid: head_i.evid, bcid: head_i.bcid}),
      .full_o (order_full),
      .pop_i  (header_out),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  // output stream
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_hold |=> m_axis_tvalid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_hold |=> $stable(m_axis_tdata_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_hold |=> $stable(m_axis_tlast_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake |-> m_axis_tlast_o == (out_beat + 1'b1 == expected_length));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_out |-> out_header.marker == JTP_MARKER && out_header.words != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_out |-> !order_empty && out_header.evid == order_head.evid &&
      out_header.bcid == order_head.bcid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !order_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(order_count) <= 32'(used) + 32'(skid_count) + 32'(read_valid));

  // fifo bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> 32'(used) + 32'(head_words) <= Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used) <= Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> wr_ptr != alloc_ptr);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> commit_ptr != rd_ptr);
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid |-> !skid_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(commit_ptr - rd_ptr) <= 32'(wr_ptr - rd_ptr));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid && read_first |-> read_header.marker == JTP_MARKER &&
      (32'(read_header.words) == 1 || 32'(read_header.words) == RecordOnlyWords ||
       32'(read_header.words) == TowerWords));

  // a fragment is written whole before the next one starts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> alloc_ptr == wr_ptr + (AddrW + 1)'(wr_valid) + (AddrW + 1)'(tower_arrives));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tower_arrives |-> state != BuildHeader && state != BuildWords);

  // ring requests
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ring_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ring_grant_i & ~ring_valid) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_grant_i |-> record_req_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_req_o.valid && !record_grant_i |=> abort || (record_req_o.valid && $stable(
      record_req_o.slot
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state == BuildTowers) && !link_granted && !abort |=> (state == BuildTowers) && $stable(
      link
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state == BuildTowers) |-> $stable(
      frag.crossing
  ));

  // every ring read is made before its entry's expiry, and an entry taken whole was not expired
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      any_read |-> 32'(frag_age) < JTP_EXPIRE_AGE && !frag.expired);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && !head_i.expired |-> 32'(head_age) < JTP_EXPIRE_AGE);

  // a fragment that gives up its reads has none of its words committed, and leaves one word
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort |-> !(wr_valid && wr_last) || wr_ptr + 1'b1 == frag_start);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort |-> 32'(commit_ptr - rd_ptr) <= 32'(frag_start - rd_ptr));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort |=> state == BuildHeader && frag.expired && alloc_ptr == frag_start + 1'b1);

  // The take treats a written crossing at or after the head's as proof that the head's record is
  // in the ring, which holds only while records are written in crossing order. The order is
  // checked between records fewer than 31 strobes apart, so a long disable cannot wrap the test.
  localparam int unsigned WrittenGapW = 5;

  logic [WrittenGapW-1:0] written_gap;
  logic [JTP_XING_W-1:0] written_last;
  logic [JTP_XING_W-1:0] written_step;
  logic written_moved;

  assign written_step  = written_i.crossing - written_last;
  assign written_moved = written_i.valid && written_step != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_gap  <= '1;
      written_last <= '0;
    end else if (written_moved) begin
      written_gap  <= '0;
      written_last <= written_i.crossing;
    end else if (strobe_i && written_gap != '1) begin
      written_gap <= written_gap + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_moved && written_gap != '1 |-> !written_step[JTP_XING_W-1]);

endmodule
