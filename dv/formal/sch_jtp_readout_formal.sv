module sch_jtp_readout_formal
  import sch_jtp_pkg::*;
  import sch_jtp_formal_pkg::*;
#(
    parameter bit ORDER_CHECKS = 1'b1,
    parameter bit LEMMAS = 1'b1,
    localparam sch_jtp_cfg_t Cfg = JTP_FORMAL_READOUT_CFG,
    localparam int unsigned Links = Cfg.links,
    localparam int unsigned Depth = Cfg.out_fifo_depth,
    localparam int unsigned PtrW = $clog2(Depth) + 1,
    localparam int unsigned LinkW = $clog2(Links),
    localparam int unsigned AgeW = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input logic strobe_i,
    input logic load_i,
    input sch_jtp_accept_t entry_i,
    input logic [AgeW-1:0] age_i,
    input logic expire_i,
    input logic write_step_i,
    input logic record_grant_i,
    input logic [JTP_RECORD_W-1:0] record_data_i,
    input logic [Links-1:0] ring_grant_i,
    input sch_jtp_row_t [Links-1:0] ring_row_i,
    input logic tready_i,
    input logic track_take_i,
    input logic track_word_i
);

  localparam int unsigned RecordOnlyWords = 1 + JTP_RECORD_WORDS;
  localparam int unsigned TowerWords = RecordOnlyWords + Links;
  localparam int unsigned SkidDepth = 3;
  localparam int unsigned CountW = 6;
  localparam logic [JTP_XING_W-1:0] ExpireAge = JTP_XING_W'(JTP_EXPIRE_AGE);
  localparam logic [PtrW-1:0] DepthWords = PtrW'(Depth);
  localparam int unsigned PayloadW = 4;

  // Words between the write pointer and the stream: the FIFO, the skid and its read stage.
  localparam logic [PtrW-1:0] Span = PtrW'(Depth + SkidDepth + 1);

  logic [JTP_RECORD_W-1:0] record_data;
  sch_jtp_row_t [Links-1:0] ring_row;
  sch_jtp_summary_t summary_mask;
  logic head_pop;
  sch_jtp_ring_req_t record_req;
  sch_jtp_ring_req_t [Links-1:0] ring_req;
  logic record_grant;
  logic [Links-1:0] ring_grant;
  logic tvalid;
  logic [JTP_AXI_W-1:0] tdata;
  logic tlast;
  logic wr_valid;
  logic wr_last;
  logic [JTP_AXI_W-1:0] wr_data;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] alloc_ptr;
  logic [PtrW-1:0] commit_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] frag_start;
  logic abort;
  logic read_valid;
  logic skid_full;
  logic [2:0] state;
  logic [JTP_WORDS_W-1:0] frag_words;
  logic frag_expired;
  logic frag_towers;
  logic [1:0] word_index;
  logic [LinkW-1:0] link;
  logic tower_arrives;
  logic [LinkW-1:0] arrive_link;
  logic [1:0] skid_count;
  logic [1:0] skid_wr_ptr;
  logic [1:0] skid_rd_ptr;
  logic [2:0] skid_last;
  logic [2:0][JTP_AXI_W-1:0] skid_data;
  logic [Depth-1:0][JTP_AXI_W-1:0] mem;
  logic [JTP_AXI_W-1:0] read_data;
  logic [JTP_WORDS_W-1:0] words_left;

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // crossing timebase and the last record written, which follows it in crossing order
  logic [JTP_XING_W-1:0] crossing;
  sch_jtp_written_t written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing <= '0;
      written  <= '0;
    end else begin
      crossing <= crossing + JTP_XING_W'(strobe_i);
      if (write_step_i) begin
        written.valid <= 1'b1;
        written.crossing <= written.crossing + JTP_XING_W'(written.crossing != crossing);
      end
    end
  end

  // The readout carries record and tower words without looking at them, apart from the summary's
  // valid flag and inactive links. Payloads are cut to a few bits to keep the unrolled proof small.
  always_comb begin
    summary_mask = '0;
    summary_mask.valid = 1'b1;
    summary_mask.inactive_links = '1;
    record_data = '0;
    for (int w = 0; w < JTP_RECORD_WORDS; w++) begin
      record_data[w*JTP_AXI_W+:PayloadW] = record_data_i[w*JTP_AXI_W+:PayloadW];
    end
    record_data[JTP_AXI_W-1:0] |= record_data_i[JTP_AXI_W-1:0] & summary_mask;
    for (int l = 0; l < Links; l++) begin
      ring_row[l] = '0;
      ring_row[l].status = ring_row_i[l].status;
      ring_row[l].towers[0][PayloadW-1:0] = ring_row_i[l].towers[0][PayloadW-1:0];
    end
  end

  // Accept queue head, held until taken. It is loaded expired when it is too old to read, and
  // expires at a strobe as in the queue, so an entry taken unexpired is always within reach.
  logic head_valid;
  sch_jtp_accept_t head;
  sch_jtp_accept_t loaded;
  logic [JTP_XING_W-1:0] opened_age;

  always_comb begin
    loaded = entry_i;
    loaded.evid = JTP_EVID_W'(entry_i.evid[PayloadW-1:0]);
    loaded.bcid = JTP_BCID_W'(entry_i.bcid[PayloadW-1:0]);
    loaded.crossing = crossing - JTP_XING_W'(age_i);
    loaded.expired = entry_i.expired || JTP_XING_W'(age_i) >= ExpireAge - 1'b1;
  end

  assign opened_age = crossing + 1'b1 - head.crossing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid <= 1'b0;
      head <= '0;
    end else if (!head_valid || head_pop) begin
      head_valid <= load_i;
      head <= loaded;
    end else begin
      head.expired <= head.expired || expire_i || (strobe_i && opened_age >= ExpireAge);
    end
  end

  // ring grants only answer requests
  assign record_grant = record_grant_i && record_req.valid;

  for (genvar l = 0; l < Links; l++) begin : g_grant
    assign ring_grant[l] = ring_grant_i[l] && ring_req[l].valid;
  end

  sch_jtp_readout_dut_formal u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .strobe_i       (strobe_i),
      .crossing_i     (crossing),
      .head_valid_i   (head_valid),
      .head_i         (head),
      .head_pop_o     (head_pop),
      .written_i      (written),
      .record_req_o   (record_req),
      .record_grant_i (record_grant),
      .record_data_i  (record_data),
      .ring_req_o     (ring_req),
      .ring_grant_i   (ring_grant),
      .ring_row_i     (ring_row),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .wr_valid_o     (wr_valid),
      .wr_last_o      (wr_last),
      .wr_data_o      (wr_data),
      .wr_ptr_o       (wr_ptr),
      .alloc_ptr_o    (alloc_ptr),
      .commit_ptr_o   (commit_ptr),
      .rd_ptr_o       (rd_ptr),
      .frag_start_o   (frag_start),
      .abort_o        (abort),
      .read_valid_o   (read_valid),
      .skid_full_o    (skid_full),
      .state_o        (state),
      .frag_words_o   (frag_words),
      .frag_expired_o (frag_expired),
      .frag_towers_o  (frag_towers),
      .word_index_o   (word_index),
      .link_o         (link),
      .tower_arrives_o(tower_arrives),
      .arrive_link_o  (arrive_link),
      .skid_count_o   (skid_count),
      .skid_wr_ptr_o  (skid_wr_ptr),
      .skid_rd_ptr_o  (skid_rd_ptr),
      .skid_last_o    (skid_last),
      .skid_data_o    (skid_data),
      .mem_o          (mem),
      .read_data_o    (read_data),
      .words_left_o   (words_left)
  );

  // stream beats, packets and takes
  sch_jtp_header_t out_header;
  logic handshake;
  logic header_out;
  logic hold_q;
  logic last_q;
  logic [JTP_AXI_W-1:0] data_q;
  logic [JTP_WORDS_W-1:0] out_beat;
  logic [JTP_WORDS_W-1:0] out_length;
  logic [JTP_WORDS_W-1:0] expected_length;
  logic [PtrW-1:0] sent;
  logic [CountW-1:0] takes;
  logic [CountW-1:0] packets;

  assign out_header = tdata;
  assign handshake = tvalid && tready_i;
  assign header_out = handshake && out_beat == '0;
  assign expected_length = (out_beat == '0) ? out_header.words : out_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      last_q <= 1'b0;
      data_q <= '0;
      out_beat <= '0;
      out_length <= '0;
      sent <= '0;
      takes <= '0;
      packets <= '0;
    end else begin
      hold_q <= tvalid && !tready_i;
      last_q <= tlast;
      data_q <= tdata;
      if (handshake) begin
        out_beat   <= tlast ? '0 : out_beat + 1'b1;
        out_length <= expected_length;
      end
      sent <= sent + PtrW'(handshake);
      takes <= takes + CountW'(head_pop);
      packets <= packets + CountW'(header_out);
    end
  end

  // One taken entry is followed to its packet, which must be the packet of the same rank.
  logic take_tracking;
  logic [CountW-1:0] tracked_take;
  sch_jtp_accept_t tracked_entry;
  logic tracked_header;

  assign tracked_header = take_tracking && header_out && packets == tracked_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_tracking <= 1'b0;
      tracked_take  <= '0;
      tracked_entry <= '0;
    end else if (!take_tracking && head_pop && track_take_i) begin
      take_tracking <= 1'b1;
      tracked_take  <= takes;
      tracked_entry <= head;
    end else if (tracked_header) begin
      take_tracking <= 1'b0;
    end
  end

  // One word written to the FIFO is followed to the stream, unless its fragment gives up its
  // reads first. The stream sends words in FIFO address order, so it must leave as beat number
  // wr_ptr, counted from reset with the pointer wrap.
  logic word_tracking;
  logic [PtrW-1:0] tracked_addr;
  logic [JTP_AXI_W-1:0] tracked_data;
  logic tracked_last;
  logic tracked_sent;
  logic write_dropped;
  logic tracked_dropped;

  assign write_dropped = abort && wr_ptr - frag_start < DepthWords;
  assign tracked_dropped = abort && tracked_addr - frag_start < DepthWords;
  assign tracked_sent = word_tracking && handshake && sent == tracked_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_tracking <= 1'b0;
      tracked_addr  <= '0;
      tracked_data  <= '0;
      tracked_last  <= 1'b0;
    end else if (!word_tracking && wr_valid && !write_dropped && track_word_i) begin
      word_tracking <= 1'b1;
      tracked_addr  <= wr_ptr;
      tracked_data  <= wr_data;
      tracked_last  <= wr_last;
    end else if (tracked_sent || tracked_dropped) begin
      word_tracking <= 1'b0;
    end
  end

  // AXI stream rules
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !hold_q || (tvalid && tdata == data_q && tlast == last_q));

  // the FIFO and the skid never overrun
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ptr - rd_ptr <= DepthWords);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_valid || wr_ptr - rd_ptr < DepthWords);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_valid || !skid_full);

  // packets whole, with TLAST on the last word only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !header_out || (out_header.marker == JTP_MARKER &&
                   (32'(out_header.words) == 1 || 32'(out_header.words) == RecordOnlyWords ||
                   32'(out_header.words) == TowerWords)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !handshake || tlast == (out_beat + 1'b1 == expected_length));

  // each word sent once and in order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_valid || write_dropped || wr_ptr - sent < Span);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !word_tracking || tracked_addr - sent < Span);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracked_sent || (tdata == tracked_data && tlast == tracked_last));

  if (ORDER_CHECKS) begin : g_order_checks
    // packets in take order, one for every take
    assert property (@(posedge clk_i) disable iff (!rst_ni) !header_out || packets != takes);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !take_tracking || tracked_take - packets < takes - packets);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !tracked_header || (out_header.evid == tracked_entry.evid &&
                     out_header.bcid == tracked_entry.bcid &&
                     out_header.flags.accepts_lost == tracked_entry.accepts_lost &&
                     out_header.flags.evid_jump == tracked_entry.evid_jump));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !tracked_header || (out_header.flags.expired ?
                     32'(out_header.words) == 1 && !out_header.flags.towers :
                     !tracked_entry.expired && out_header.flags.towers == tracked_entry.towers &&
                     32'(out_header.words) == (tracked_entry.towers ? TowerWords : RecordOnlyWords)));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !tracked_header || !tracked_entry.expired || out_header.flags.expired);
  end

  // Internal lemmas that make the checks above inductive. The words still to be loaded for the
  // fragment under way follow from the builder state.
  if (LEMMAS) begin : g_lemmas
    localparam logic [2:0] Idle = 3'd0;
    localparam logic [2:0] Header = 3'd1;
    localparam logic [2:0] Record = 3'd2;
    localparam logic [2:0] Words = 3'd3;
    localparam logic [2:0] Towers = 3'd4;

    logic [PtrW-1:0] pending_loads;
    logic [JTP_WORDS_W-1:0] frag_length;

    always_comb begin
      unique case (state)
        Header:  pending_loads = PtrW'(frag_words);
        Record:  pending_loads = PtrW'(frag_words) - 1'b1;
        Words:   pending_loads = PtrW'(frag_words) - 1'b1 - PtrW'(word_index);
        Towers:  pending_loads = PtrW'(Links) - PtrW'(link) + PtrW'(tower_arrives);
        default: pending_loads = PtrW'(tower_arrives);
      endcase
    end

    assign frag_length = frag_expired ? JTP_WORDS_W'(1) :
        frag_towers ? JTP_WORDS_W'(TowerWords) : JTP_WORDS_W'(RecordOnlyWords);

    // builder
    assert property (@(posedge clk_i) disable iff (!rst_ni) state <= Towers);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state == Idle || frag_words == frag_length);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     frag_words == '0 || frag_words == frag_length);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !frag_expired || state == Idle || state == Header);
    assert property (@(posedge clk_i) disable iff (!rst_ni) state != Towers || frag_towers);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !tower_arrives || state == Idle || (state == Towers && link != '0));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !tower_arrives || 32'(frag_words) == TowerWords);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !tower_arrives || (state == Idle ? arrive_link == LinkW'(Links - 1) :
                     arrive_link + 1'b1 == link));

    // pointers
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     alloc_ptr - wr_ptr == PtrW'(wr_valid) + pending_loads);
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_ptr - rd_ptr <= alloc_ptr - rd_ptr);
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_ptr - rd_ptr <= wr_ptr - rd_ptr);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state == Idle || alloc_ptr - frag_start == PtrW'(frag_words));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state == Idle || commit_ptr - rd_ptr <= frag_start - rd_ptr);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state != Idle || commit_ptr == frag_start ||
                     (commit_ptr == alloc_ptr && wr_ptr == alloc_ptr && !wr_valid));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state == Idle || frag_start - rd_ptr <= alloc_ptr - rd_ptr);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state == Idle || !(wr_valid && wr_last) || wr_ptr + 1'b1 == frag_start);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state == Idle || frag_start - rd_ptr <= wr_ptr - rd_ptr ||
                     (wr_valid && wr_last && wr_ptr + 1'b1 == frag_start));

    // skid
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(skid_count) + 32'(read_valid) <= SkidDepth);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(skid_wr_ptr) < SkidDepth && 32'(skid_rd_ptr) < SkidDepth);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     4'(skid_wr_ptr) == 4'(skid_rd_ptr) + 4'(skid_count) ||
                     4'(skid_wr_ptr) + 4'(SkidDepth) == 4'(skid_rd_ptr) + 4'(skid_count));

    // Every written word is given the number of words from it to the end of its fragment, and
    // a mark when it is the header. The words from the read pointer to the write pointer must
    // then form whole fragments up to the commit pointer.
    localparam int unsigned AddrW = PtrW - 1;
    localparam int unsigned LeftW = 3;

    logic [Depth-1:0][LeftW-1:0] left_q;
    logic [Depth-1:0] first_q;
    logic [PtrW-1:0] write_end;
    logic [PtrW-1:0] write_left;
    sch_jtp_header_t write_header;

    assign write_end = (wr_ptr - frag_start < DepthWords) ? alloc_ptr : frag_start;
    assign write_left = write_end - wr_ptr;
    assign write_header = wr_data;

    always_ff @(posedge clk_i) begin
      if (wr_valid) begin
        left_q[wr_ptr[AddrW-1:0]]  <= LeftW'(write_left);
        first_q[wr_ptr[AddrW-1:0]] <= wr_ptr == frag_start;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ptr - frag_start == PtrW'(frag_words));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wr_ptr - frag_start <= PtrW'(frag_words) ||
                     (wr_valid && wr_last && wr_ptr + 1'b1 == frag_start));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !wr_valid || (write_left != '0 && write_left <= PtrW'(TowerWords) &&
                     wr_last == (write_left == PtrW'(1))));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !wr_valid || wr_ptr != frag_start || (write_header.marker == JTP_MARKER &&
                     write_header.words == JTP_WORDS_W'(write_left) && (32'(write_left) == 1 ||
                     32'(write_left) == RecordOnlyWords || 32'(write_left) == TowerWords)));

    for (genvar o = 0; o < Depth; o++) begin : g_word
      logic [PtrW-1:0] addr;
      logic [PtrW-1:0] next;
      logic written;
      logic next_written;
      logic committed;
      sch_jtp_header_t header;

      assign addr = rd_ptr + PtrW'(o);
      assign next = addr + 1'b1;
      assign written = PtrW'(o) < wr_ptr - rd_ptr;
      assign next_written = PtrW'(o + 1) < wr_ptr - rd_ptr;
      assign committed = PtrW'(o) < commit_ptr - rd_ptr;
      assign header = mem[addr[AddrW-1:0]];

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !written || left_q[addr[AddrW-1:0]] != '0);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !written || !first_q[addr[AddrW-1:0]] ||
                       32'(left_q[addr[AddrW-1:0]]) == 1 ||
                       32'(left_q[addr[AddrW-1:0]]) == RecordOnlyWords ||
                       32'(left_q[addr[AddrW-1:0]]) == TowerWords);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !written || !first_q[addr[AddrW-1:0]] || (header.marker == JTP_MARKER &&
                       header.words == JTP_WORDS_W'(left_q[addr[AddrW-1:0]])));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !next_written || (left_q[addr[AddrW-1:0]] == LeftW'(1) ?
                       first_q[next[AddrW-1:0]] : (!first_q[next[AddrW-1:0]] &&
                       left_q[next[AddrW-1:0]] == left_q[addr[AddrW-1:0]] - 1'b1)));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !committed || PtrW'(o) + PtrW'(left_q[addr[AddrW-1:0]]) <=
                       commit_ptr - rd_ptr);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !written || committed ||
                       PtrW'(left_q[addr[AddrW-1:0]]) > wr_ptr - addr);
    end

    // the word after the last one written
    logic [PtrW-1:0] last_written;

    assign last_written = wr_ptr - 1'b1;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wr_ptr == rd_ptr || (left_q[last_written[AddrW-1:0]] == LeftW'(1) ?
                     (wr_ptr == frag_start || wr_ptr == alloc_ptr) : (wr_ptr != frag_start &&
                     PtrW'(left_q[last_written[AddrW-1:0]]) - 1'b1 == write_left)));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     commit_ptr == rd_ptr || left_q[commit_ptr[AddrW-1:0]-1'b1] == LeftW'(1));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     commit_ptr == wr_ptr || first_q[commit_ptr[AddrW-1:0]]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     commit_ptr != wr_ptr || wr_ptr == frag_start || wr_ptr == alloc_ptr);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wr_ptr == frag_start || wr_ptr - frag_start > DepthWords ||
                     first_q[frag_start[AddrW-1:0]]);

    // read stage and stream
    logic [PtrW-1:0] read_addr;
    sch_jtp_header_t read_header;
    logic [JTP_WORDS_W-1:0] next_left;

    assign read_addr = rd_ptr - 1'b1;
    assign read_header = read_data;
    assign next_left = !read_valid ? words_left : (words_left == '0) ?
        read_header.words - 1'b1 : words_left - 1'b1;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sent + PtrW'(skid_count) + PtrW'(read_valid) == rd_ptr);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !read_valid || read_data == mem[read_addr[AddrW-1:0]]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !read_valid || (words_left == '0 ? (first_q[read_addr[AddrW-1:0]] &&
                     read_header.marker == JTP_MARKER && (32'(read_header.words) == 1 ||
                     32'(read_header.words) == RecordOnlyWords ||
                     32'(read_header.words) == TowerWords) &&
                     read_header.words == JTP_WORDS_W'(left_q[read_addr[AddrW-1:0]])) :
                     (!first_q[read_addr[AddrW-1:0]] &&
                     words_left == JTP_WORDS_W'(left_q[read_addr[AddrW-1:0]]))));
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_ptr != commit_ptr || next_left == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rd_ptr == wr_ptr ? next_left == '0 : (next_left == '0 ?
                     first_q[rd_ptr[AddrW-1:0]] : (!first_q[rd_ptr[AddrW-1:0]] &&
                     next_left == JTP_WORDS_W'(left_q[rd_ptr[AddrW-1:0]]))));

    // skid words, each with the words left in its packet, then the read side after them
    logic [JTP_WORDS_W-1:0] after_skid;
    logic [  SkidDepth-1:0] skid_ok;

    always_comb begin
      logic [JTP_WORDS_W-1:0] carry;
      carry = (out_beat == '0) ? '0 : out_length - out_beat;
      for (int j = 0; j < SkidDepth; j++) begin
        sch_jtp_header_t entry_header;
        logic [JTP_WORDS_W-1:0] entry_left;
        logic [1:0] index;
        index = skid_rd_ptr + 2'(j);
        if (index >= 2'(SkidDepth) || index < skid_rd_ptr) begin
          index = index - 2'(SkidDepth);
        end
        entry_header = skid_data[index];
        entry_left = (carry == '0) ? entry_header.words : carry;
        skid_ok[j] = 32'(j) >= 32'(skid_count) || (entry_left != '0 &&
            skid_last[index] == (entry_left == JTP_WORDS_W'(1)) &&
            (carry != '0 || (entry_header.marker == JTP_MARKER &&
            (32'(entry_header.words) == 1 || 32'(entry_header.words) == RecordOnlyWords ||
            32'(entry_header.words) == TowerWords))));
        if (32'(j) < 32'(skid_count)) begin
          carry = entry_left - 1'b1;
        end
      end
      after_skid = carry;
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) &skid_ok);

    // the followed word, in the FIFO, the read stage or the skid
    logic [PtrW-1:0] tracked_ahead;
    logic tracked_stored;
    logic tracked_reading;
    logic read_last;

    assign tracked_ahead = tracked_addr - sent;
    assign tracked_stored = tracked_addr - rd_ptr < wr_ptr - rd_ptr;
    assign tracked_reading = read_valid && tracked_addr == read_addr;
    assign read_last = (words_left == '0) ? read_header.words == JTP_WORDS_W'(1) :
        words_left == JTP_WORDS_W'(1);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !word_tracking || tracked_stored ||
                     tracked_ahead < PtrW'(skid_count) + PtrW'(read_valid));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !word_tracking || !tracked_stored ||
                     (mem[tracked_addr[AddrW-1:0]] == tracked_data &&
                     (left_q[tracked_addr[AddrW-1:0]] == LeftW'(1)) == tracked_last));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !word_tracking || !tracked_reading ||
                     (read_data == tracked_data && read_last == tracked_last));

    for (genvar j = 0; j < SkidDepth; j++) begin : g_skid_word
      logic [1:0] index;

      always_comb begin
        index = skid_rd_ptr + 2'(j);
        if (index >= 2'(SkidDepth) || index < skid_rd_ptr) begin
          index = index - 2'(SkidDepth);
        end
      end

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !word_tracking || tracked_ahead != PtrW'(j) ||
                       32'(j) >= 32'(skid_count) ||
                       (skid_data[index] == tracked_data && skid_last[index] == tracked_last));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) after_skid == words_left);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_beat == '0 || (out_beat < out_length && 32'(out_length) <= TowerWords));
  end

  // reachability: an aborted fragment leaves as its expired header, a tower fragment is
  // committed, and a record fragment's tracked last word leaves
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tracked_header && out_header.flags.expired && !tracked_entry.expired);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  wr_valid && wr_last && 32'(PtrW'(wr_ptr + 1'b1 - frag_start)) == TowerWords);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tracked_sent && tlast && 32'(out_length) == RecordOnlyWords);

endmodule
