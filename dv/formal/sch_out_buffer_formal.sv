module sch_out_buffer_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam sch_cfg_t Cfg = SCH_FORMAL_BUFFER_CFG,
    localparam int unsigned RecDepth = Cfg.record_fifo_depth,
    localparam int unsigned RawDepth = Cfg.raw_fifo_depth,
    localparam int unsigned RecAW = $clog2(RecDepth),
    localparam int unsigned RawAW = $clog2(RawDepth),
    localparam int unsigned DataW = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_i,
    input logic write_i,
    input logic [RecAW-1:0] offset_i,
    input logic commit_i,
    input logic [DataW-1:0] data_i,
    input logic read_i,
    input logic raw_write_i,
    input logic [DataW-1:0] raw_data_i,
    input logic raw_read_i,
    input logic track_i,
    input logic raw_track_i,
    input logic [SCH_SEQ_W-1:0] seq_i,
    input logic seq_track_i
);

  localparam int unsigned PtrW = RecAW + 1;
  localparam int unsigned RawPtrW = RawAW + 1;
  localparam int unsigned FragWords = sch_fragment_rec_words(Cfg);
  localparam int unsigned Slots = RecDepth / FragWords;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned SlotCountW = $clog2(Slots + 1);
  localparam logic [PtrW-1:0] FragStep = PtrW'(FragWords);
  localparam logic [PtrW-1:0] RecSpan = PtrW'(RecDepth);
  localparam logic [RawPtrW-1:0] RawSpan = RawPtrW'(RawDepth);
  localparam int unsigned LeftW = $clog2(FragWords + 1);

  // buffer ports
  logic reserve;
  logic [SCH_REC_AW:0] rec_free;
  logic [SCH_REC_AW-1:0] rec_alloc_ptr;
  logic rec_we;
  logic [RecAW-1:0] rec_waddr;
  logic commit;
  logic raw_we;
  logic [SCH_RAW_AW:0] raw_free;
  logic ready;
  logic rec_re;
  logic start;
  logic [SCH_AXI_W-1:0] rec_rdata;
  logic raw_re;
  logic [SCH_AXI_W-1:0] raw_rdata;
  logic [PtrW-1:0] alloc_ptr;
  logic [PtrW-1:0] commit_ptr;
  logic [PtrW-1:0] start_ptr;
  logic [PtrW-1:0] rec_rd_ptr;
  logic [RawPtrW-1:0] raw_wr_ptr;
  logic [RawPtrW-1:0] raw_rd_ptr;
  logic [RecDepth-1:0][SCH_AXI_W-1:0] rec_mem;
  logic [RawDepth-1:0][SCH_AXI_W-1:0] raw_mem;
  logic [SCH_SEQ_W-1:0] head_seq;
  logic [Slots-1:0][SCH_SEQ_W-1:0] seq_mem;
  logic [SlotW-1:0] seq_rd_ptr;
  logic [SlotW-1:0] seq_wr_ptr;
  logic [SlotCountW-1:0] seq_count;

  // reference pointers, counted in words with one wrap bit
  logic [PtrW-1:0] reserved_q;
  logic [PtrW-1:0] committed_q;
  logic [PtrW-1:0] started_q;
  logic [PtrW-1:0] read_q;
  logic [LeftW-1:0] read_left_q;
  logic [RawPtrW-1:0] raw_count_q;
  logic [PtrW-1:0] open_fragments_q;
  logic [PtrW-1:0] ready_fragments_q;
  logic [PtrW-1:0] open_words;
  logic [PtrW-1:0] used_words;
  logic [PtrW-1:0] ready_words;
  logic [PtrW-1:0] write_pos;
  logic write;

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // The scheduler reserves while the buffer shows room. Packers write any open word and commit
  // the oldest open fragment with its header, and the arbiter reads a fragment from its header
  // once the buffer is ready.
  assign open_words = reserved_q - committed_q;
  assign used_words = reserved_q - read_q;
  assign ready_words = committed_q - started_q;
  assign reserve = reserve_i && rec_free >= (SCH_REC_AW + 1)'(FragWords);
  assign commit = commit_i && open_words >= FragStep;
  assign write = !commit && write_i && PtrW'(offset_i) < open_words;
  assign write_pos = commit ? committed_q : committed_q + PtrW'(offset_i);
  assign rec_we = commit || write;
  assign rec_waddr = write_pos[RecAW-1:0];
  assign start = read_left_q == '0 && read_i && ready;
  assign rec_re = start || (read_left_q != '0 && read_i);
  assign raw_we = raw_write_i && raw_free != '0;
  assign raw_re = raw_read_i && raw_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q        <= '0;
      committed_q       <= '0;
      started_q         <= '0;
      read_q            <= '0;
      read_left_q       <= '0;
      raw_count_q       <= '0;
      open_fragments_q  <= '0;
      ready_fragments_q <= '0;
    end else begin
      open_fragments_q  <= open_fragments_q + PtrW'(reserve) - PtrW'(commit);
      ready_fragments_q <= ready_fragments_q + PtrW'(commit) - PtrW'(start);
      reserved_q        <= reserved_q + (reserve ? FragStep : '0);
      committed_q       <= committed_q + (commit ? FragStep : '0);
      started_q         <= started_q + (start ? FragStep : '0);
      read_q            <= read_q + PtrW'(rec_re);
      if (start) begin
        read_left_q <= LeftW'(FragWords - 1);
      end else if (rec_re) begin
        read_left_q <= read_left_q - 1'b1;
      end
      raw_count_q <= raw_count_q + RawPtrW'(raw_we) - RawPtrW'(raw_re);
    end
  end

  sch_out_buffer_dut_formal u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_i      (reserve),
      .reserve_seq_i  (seq_i),
      .rec_free_o     (rec_free),
      .rec_alloc_ptr_o(rec_alloc_ptr),
      .rec_we_i       (rec_we),
      .rec_waddr_i    (rec_waddr),
      .rec_wdata_i    (SCH_AXI_W'(data_i)),
      .commit_i       (commit),
      .raw_we_i       (raw_we),
      .raw_wdata_i    (SCH_AXI_W'(raw_data_i)),
      .raw_free_o     (raw_free),
      .ready_o        (ready),
      .head_seq_o     (head_seq),
      .rec_re_i       (rec_re),
      .start_i        (start),
      .rec_rdata_o    (rec_rdata),
      .raw_re_i       (raw_re),
      .raw_rdata_o    (raw_rdata),
      .alloc_ptr_o    (alloc_ptr),
      .commit_ptr_o   (commit_ptr),
      .start_ptr_o    (start_ptr),
      .rec_rd_ptr_o   (rec_rd_ptr),
      .raw_wr_ptr_o   (raw_wr_ptr),
      .raw_rd_ptr_o   (raw_rd_ptr),
      .rec_mem_o      (rec_mem),
      .raw_mem_o      (raw_mem),
      .seq_mem_o      (seq_mem),
      .seq_rd_ptr_o   (seq_rd_ptr),
      .seq_wr_ptr_o   (seq_wr_ptr),
      .seq_count_o    (seq_count)
  );

  // One record word is followed from its last write to its read. A reservation that overlaps
  // unread words, or a read before the commit, returns other data.
  logic tracking;
  logic [PtrW-1:0] tracked_pos;
  logic [DataW-1:0] tracked;
  logic checking;
  logic [DataW-1:0] expected;
  logic tracked_read;

  assign tracked_read = tracking && rec_re && read_q == tracked_pos;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking <= 1'b0;
      tracked_pos <= '0;
      tracked <= '0;
      checking <= 1'b0;
      expected <= '0;
    end else begin
      checking <= tracked_read;
      if (tracked_read) begin
        tracking <= 1'b0;
        expected <= tracked;
      end else if (rec_we && (tracking ? write_pos == tracked_pos : track_i)) begin
        tracking <= 1'b1;
        tracked_pos <= write_pos;
        tracked <= data_i;
      end
    end
  end

  // the raw FIFO is followed the same way as sch_fifo
  logic raw_tracking;
  logic [DataW-1:0] raw_tracked;
  logic [RawPtrW-1:0] raw_ahead;
  logic raw_tracked_read;
  logic raw_checking;
  logic [DataW-1:0] raw_expected;

  assign raw_tracked_read = raw_tracking && raw_re && raw_ahead == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_tracking <= 1'b0;
      raw_tracked <= '0;
      raw_ahead <= '0;
      raw_checking <= 1'b0;
      raw_expected <= '0;
    end else begin
      raw_checking <= raw_tracked_read;
      if (raw_tracked_read) begin
        raw_tracking <= 1'b0;
        raw_expected <= raw_tracked;
      end else if (!raw_tracking && raw_we && raw_track_i) begin
        raw_tracking <= 1'b1;
        raw_tracked <= raw_data_i;
        raw_ahead <= raw_count_q - RawPtrW'(raw_re);
      end else if (raw_tracking && raw_re) begin
        raw_ahead <= raw_ahead - 1'b1;
      end
    end
  end

  // One reservation's sequence number is followed to the start of its fragment, which must show
  // it as the head.
  logic seq_tracking;
  logic [SCH_SEQ_W-1:0] seq_tracked;
  logic [SlotW:0] seq_ahead;
  logic seq_tracked_start;
  logic [PtrW-1:0] waiting_fragments;

  assign waiting_fragments = open_fragments_q + ready_fragments_q;
  assign seq_tracked_start = seq_tracking && start && seq_ahead == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_tracking <= 1'b0;
      seq_tracked <= '0;
      seq_ahead <= '0;
    end else begin
      if (seq_tracked_start) begin
        seq_tracking <= 1'b0;
      end else if (!seq_tracking && reserve && seq_track_i) begin
        seq_tracking <= 1'b1;
        seq_tracked <= seq_i;
        seq_ahead <= (SlotW + 1)'(waiting_fragments - PtrW'(start));
      end else if (seq_tracking && start) begin
        seq_ahead <= seq_ahead - 1'b1;
      end
    end
  end

  // room and reservation base
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_words <= RecSpan);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_free == (SCH_REC_AW + 1)'(RecSpan) - (SCH_REC_AW + 1)'(used_words));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_alloc_ptr == SCH_REC_AW'(reserved_q[RecAW-1:0]));

  // committed fragments only are offered and read, in order and intact
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready == (committed_q != started_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_re || committed_q != read_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !checking || rec_rdata[DataW-1:0] == expected);

  // raw FIFO
  assert property (@(posedge clk_i) disable iff (!rst_ni) raw_count_q <= RawSpan);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   raw_free == (SCH_RAW_AW + 1)'(RawSpan) - (SCH_RAW_AW + 1)'(raw_count_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !raw_checking || raw_rdata[DataW-1:0] == raw_expected);

  // sequence numbers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !seq_tracked_start || head_seq == seq_tracked);

  // internal lemmas that make the proof inductive
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_ptr == reserved_q && commit_ptr == committed_q &&
                   start_ptr == started_q && rec_rd_ptr == read_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   started_q - read_q == PtrW'(read_left_q) &&
                   started_q - read_q <= committed_q - read_q &&
                   committed_q - read_q <= reserved_q - read_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(open_words) == FragWords * 32'(open_fragments_q) &&
                   32'(ready_words) == FragWords * 32'(ready_fragments_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracking || (tracked_pos - read_q < reserved_q - read_q &&
                                 rec_mem[tracked_pos[RecAW-1:0]][DataW-1:0] == tracked));
  assert property (@(posedge clk_i) disable iff (!rst_ni) raw_wr_ptr - raw_rd_ptr == raw_count_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !raw_tracking || (raw_ahead < raw_count_q &&
                                     raw_mem[RawAW'(raw_rd_ptr + raw_ahead)][DataW-1:0] ==
                                     raw_tracked));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(seq_count) == 32'(waiting_fragments) &&
                   seq_wr_ptr - seq_rd_ptr == SlotW'(seq_count));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !seq_tracking || (seq_ahead < (SlotW + 1)'(seq_count) &&
                                     seq_mem[SlotW'(seq_rd_ptr + SlotW'(seq_ahead))] == seq_tracked));

  // reachability
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  checking && rec_free < (SCH_REC_AW + 1)'(FragWords));
  cover property (@(posedge clk_i) disable iff (!rst_ni) raw_checking && raw_count_q >= 4);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_tracked_start && seq_count >= 3);

endmodule
