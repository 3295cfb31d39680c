module sch_packer
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type pack_event_t = sch_pack_event_t,
    parameter type result_t = sch_result_t,
    parameter type rec_wr_t = sch_rec_wr_t,
    parameter type raw_wr_t = sch_raw_wr_t,
    parameter type raw_debit_t = sch_raw_debit_t,
    localparam int unsigned Links = CFG.links
) (
    input logic clk_i,
    input logic rst_ni,

    // link events and channel results
    input logic event_valid_i,
    input pack_event_t event_i,
    input logic result_valid_i,
    // bits above the sample width
    // verilator lint_off UNUSEDSIGNAL
    input result_t result_i,
    // verilator lint_on UNUSEDSIGNAL

    // raw admission
    input logic [Links-1:0][SCH_RAW_BITS_W-1:0] raw_credit_i,
    input logic [Links-1:0][SCH_RAW_AW:0] raw_free_i,
    output raw_debit_t raw_debit_o,
    output logic raw_drop_valid_o,
    output logic [SCH_LINK_W-1:0] raw_drop_link_o,

    // output buffer writes
    output rec_wr_t rec_wr_o,
    output raw_wr_t raw_wr_o
);

  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned SampleW = CFG.sample_width;
  localparam int unsigned MaxWindow = CFG.max_window;
  localparam int unsigned MaxChanBits = MaxWindow * SampleW;
  localparam int unsigned ChanBitsW = $clog2(MaxChanBits + 1);
  localparam int unsigned EventBitsW = $clog2(sch_raw_max_bits(CFG) + 1);
  localparam int unsigned FillW = $clog2(SCH_AXI_W);
  localparam int unsigned RecAW = $clog2(CFG.record_fifo_depth);
  localparam int unsigned PendingW = SCH_RAW_AW + 1;
  localparam int unsigned LinkIdxW = (Links > 1) ? $clog2(Links) : 1;
  localparam int unsigned ShiftW = SCH_AXI_W + MaxChanBits;
  localparam int unsigned EventDepth = 8;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned MarkW = 6;
  localparam int unsigned RawMaxWords = sch_raw_max_words(CFG);

  typedef struct packed {
    pack_event_t info;
    logic [ChanBitsW-1:0] chan_bits;
  } event_entry_t;

  typedef struct packed {
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_REC_AW-1:0] addr;
    logic commit;
    logic bank;
    logic [MarkW-1:0] mark;
    logic [SCH_AXI_W-1:0] data;
  } rec_entry_t;

  typedef struct packed {
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_AXI_W-1:0]  data;
  } raw_entry_t;

  // one channel completes at most one raw word
  if (MaxChanBits > SCH_AXI_W) begin : g_chan_bits_check
    $error("raw samples of one channel exceed one output word");
  end

  // event descriptors
  event_entry_t event_in;
  event_entry_t head;
  logic event_full;
  logic event_empty;

  assign event_in.info = event_i;
  assign event_in.chan_bits = ChanBitsW'(event_i.desc.window * SampleW);

  // fill level not needed
  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .data_t(event_entry_t),
      .DEPTH (EventDepth)
  ) u_events (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (event_valid_i),
      .data_i (event_in),
      .full_o (event_full),
      .pop_i  (result_valid_i && result_i.last),
      .data_o (head),
      .empty_o(event_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // stage 1 registers
  logic s1_valid;
  logic s1_first;
  logic s1_last;
  logic s1_ship;
  logic s1_drop;
  logic [SCH_CHAN_W-1:0] s1_channel;
  sch_record_t s1_record;
  logic [FillW-1:0] s1_fill;
  logic [ChanBitsW-1:0] s1_chan_bits;
  logic [MaxChanBits-1:0] s1_raw;
  pack_event_t s1_info;

  // event accumulators
  logic [EventBitsW-1:0] event_bits;
  logic [SCH_MAX_CHANNELS-1:0] raw_mask;
  logic drop_seen;

  // claimed raw words in flight
  logic [Links-1:0][PendingW-1:0] pending;

  // raw admission
  logic [LinkIdxW-1:0] link_idx;
  logic [EventBitsW-1:0] bits_before;
  logic [FillW-1:0] fill;
  logic new_word;
  logic prev_debit;
  logic [ChanBitsW:0] credit_need;
  logic credit_ok;
  logic room_ok;
  logic ship;
  logic drop;
  logic claim;
  sch_record_t record;
  logic [MaxChanBits-1:0] chan_raw;

  assign link_idx = head.info.link[LinkIdxW-1:0];
  assign bits_before = result_i.first ? '0 : event_bits;
  assign fill = bits_before[FillW-1:0];
  assign new_word = (fill == '0) ||
      ({1'b0, fill} + (FillW + 1)'(head.chan_bits) > (FillW + 1)'(SCH_AXI_W));

  // the debit of the previous channel is not yet in the credit
  assign prev_debit = s1_valid && s1_ship && s1_info.link == head.info.link;
  assign credit_need = (ChanBitsW + 1)'(head.chan_bits) +
      (prev_debit ? (ChanBitsW + 1)'(s1_chan_bits) : '0);
  assign credit_ok = raw_credit_i[link_idx] >= SCH_RAW_BITS_W'(credit_need);
  assign room_ok = !new_word || raw_free_i[link_idx] > pending[link_idx];

  assign ship = result_valid_i && result_i.raw_request && credit_ok && room_ok;
  assign drop = result_valid_i && result_i.raw_request && !ship;
  assign claim = ship && new_word;

  always_comb begin
    record = result_i.record;
    record.flags.raw_sent = ship;
    record.flags.raw_dropped = drop;
  end

  always_comb begin
    chan_raw = '0;
    for (int i = 0; i < MaxWindow; i++) begin
      if (SCH_WIN_W'(i) < head.info.desc.window) begin
        chan_raw[i*SampleW+:SampleW] = result_i.samples[i][SampleW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_bits <= '0;
      raw_mask   <= '0;
      drop_seen  <= 1'b0;
    end else if (result_valid_i) begin
      event_bits <= bits_before + (ship ? EventBitsW'(head.chan_bits) : '0);
      raw_mask <= (result_i.first ? '0 : raw_mask) | (SCH_MAX_CHANNELS'(ship) << result_i.channel);
      drop_seen <= (drop_seen && !result_i.first) || drop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
      s1_first <= 1'b0;
      s1_last  <= 1'b0;
      s1_ship  <= 1'b0;
      s1_drop  <= 1'b0;
    end else begin
      s1_valid <= result_valid_i;
      s1_first <= result_i.first;
      s1_last  <= result_i.last;
      s1_ship  <= ship;
      s1_drop  <= drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      s1_channel   <= result_i.channel;
      s1_record    <= record;
      s1_fill      <= fill;
      s1_chan_bits <= head.chan_bits;
      s1_raw       <= chan_raw;
      s1_info      <= head.info;
    end
  end

  assign raw_debit_o.valid = s1_valid && s1_ship;
  assign raw_debit_o.link  = s1_info.link;
  assign raw_debit_o.bits  = SCH_RAW_BITS_W'(s1_chan_bits);
  assign raw_drop_valid_o  = s1_valid && s1_drop;
  assign raw_drop_link_o   = s1_info.link;

  // raw bit packing
  logic [SCH_AXI_W-1:0] acc;
  logic [SCH_AXI_W-1:0] acc_in;
  logic [ShiftW-1:0] shifted;
  logic [SCH_AXI_W-1:0] merged;
  logic [SCH_AXI_W-1:0] spill;
  logic [FillW:0] fill_sum;
  logic word_done;
  logic stage_raw_push;
  logic flush_valid;
  logic [SCH_LINK_W-1:0] flush_link;
  logic [SCH_AXI_W-1:0] flush_data;

  assign acc_in = s1_first ? '0 : acc;
  assign shifted = (s1_ship ? ShiftW'(s1_raw) : '0) << s1_fill;
  assign merged = acc_in | shifted[SCH_AXI_W-1:0];
  assign spill = SCH_AXI_W'(shifted[ShiftW-1:SCH_AXI_W]);
  assign fill_sum = {1'b0, s1_fill} + (s1_ship ? (FillW + 1)'(s1_chan_bits) : '0);
  assign word_done = fill_sum[FillW];
  assign stage_raw_push = s1_valid && (word_done || (s1_last && fill_sum[FillW-1:0] != '0));

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      acc <= word_done ? spill : merged;
    end
    flush_link <= s1_info.link;
    flush_data <= spill;
  end

  // a last channel that fills a word and spills leaves its tail for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid <= 1'b0;
    end else begin
      flush_valid <= s1_valid && s1_last && word_done && fill_sum[FillW-1:0] != '0;
    end
  end

  // record pairing
  logic [SCH_RECORD_W-1:0] rec_low;
  logic stage_rec_push;
  logic [SCH_AXI_W-1:0] rec_word;
  logic [RecAW-1:0] rec_addr;

  assign stage_rec_push = s1_valid && (s1_channel[0] || s1_last);
  assign rec_word = s1_channel[0] ? {s1_record, rec_low} : {SCH_RECORD_W'(0), s1_record};
  assign rec_addr = s1_info.rec_base[RecAW-1:0] + RecAW'(1) + RecAW'(s1_channel[SCH_CHAN_W-1:1]);

  always_ff @(posedge clk_i) begin
    if (s1_valid && !s1_channel[0]) begin
      rec_low <= s1_record;
    end
  end

  // header, written one cycle after the last record word
  sch_header_t header;
  logic header_valid;
  logic [SCH_LINK_W-1:0] header_link;
  logic [SCH_REC_AW-1:0] header_addr;
  logic header_bank;
  logic [SCH_AXI_W-1:0] header_data;

  always_comb begin
    header = '0;
    header.marker = SCH_HEADER_MARKER;
    header.link = s1_info.link;
    header.window = s1_info.desc.window;
    header.channels = SCH_CHAN_W'(Channels);
    header.bank = s1_info.desc.bank;
    header.flags = s1_info.desc.flags;
    header.flags.raw_dropped = s1_info.desc.flags.raw_dropped || drop_seen;
    header.evid = s1_info.desc.evid;
    header.bcid = s1_info.desc.bcid;
    header.raw_mask = raw_mask;
    header.raw_words = SCH_RAW_WORDS_W'(event_bits[EventBitsW-1:FillW]) +
        SCH_RAW_WORDS_W'(event_bits[FillW-1:0] != '0);
    header.live = s1_info.desc.live;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid <= 1'b0;
    end else begin
      header_valid <= s1_valid && s1_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid && s1_last) begin
      header_link <= s1_info.link;
      header_addr <= SCH_REC_AW'(s1_info.rec_base[RecAW-1:0]);
      header_bank <= s1_info.desc.bank;
      header_data <= header;
    end
  end

  // write queues
  logic raw_push;
  raw_entry_t raw_in;
  raw_entry_t raw_head;
  logic raw_full;
  logic raw_empty;
  logic raw_pop;
  logic rec_push;
  rec_entry_t rec_in;
  rec_entry_t rec_head;
  logic rec_full;
  logic rec_empty;
  logic rec_pop;
  logic [MarkW-1:0] raw_pushed;
  logic [MarkW-1:0] raw_popped;
  logic [MarkW-1:0] raw_mark;
  logic [MarkW-1:0] raw_behind;
  logic raw_caught_up;

  assign raw_push = flush_valid || stage_raw_push;
  assign raw_in.link = flush_valid ? flush_link : s1_info.link;
  assign raw_in.data = flush_valid ? flush_data : merged;

  // fill level not needed
  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .data_t(raw_entry_t),
      .DEPTH (QueueDepth)
  ) u_raw_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (raw_push),
      .data_i (raw_in),
      .full_o (raw_full),
      .pop_i  (raw_pop),
      .data_o (raw_head),
      .empty_o(raw_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a header waits until every raw word queued before it has been written
  assign raw_mark = raw_pushed + MarkW'(raw_push);
  assign raw_behind = raw_popped - rec_head.mark;
  assign raw_caught_up = !raw_behind[MarkW-1];

  always_comb begin
    rec_in.mark   = raw_mark;
    rec_in.commit = header_valid;
    if (header_valid) begin
      rec_in.link = header_link;
      rec_in.addr = header_addr;
      rec_in.bank = header_bank;
      rec_in.data = header_data;
    end else begin
      rec_in.link = s1_info.link;
      rec_in.addr = SCH_REC_AW'(rec_addr);
      rec_in.bank = s1_info.desc.bank;
      rec_in.data = rec_word;
    end
  end

  assign rec_push = header_valid || stage_rec_push;

  // fill level not needed
  /* verilator lint_off PINCONNECTEMPTY */
  sch_fifo #(
      .data_t(rec_entry_t),
      .DEPTH (QueueDepth)
  ) u_rec_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rec_push),
      .data_i (rec_in),
      .full_o (rec_full),
      .pop_i  (rec_pop),
      .data_o (rec_head),
      .empty_o(rec_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    rec_wr_o = '0;
    rec_wr_o.valid = !rec_empty && (!rec_head.commit || raw_caught_up);
    rec_wr_o.link = rec_head.link;
    rec_wr_o.addr = rec_head.addr;
    rec_wr_o.commit = rec_head.commit;
    rec_wr_o.bank = rec_head.bank;
    rec_wr_o.data = rec_head.data;
  end

  always_comb begin
    raw_wr_o = '0;
    raw_wr_o.valid = !raw_empty;
    raw_wr_o.link = raw_head.link;
    raw_wr_o.data = raw_head.data;
  end

  assign rec_pop = rec_wr_o.valid;
  assign raw_pop = raw_wr_o.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_pushed <= '0;
      raw_popped <= '0;
    end else begin
      raw_pushed <= raw_mark;
      raw_popped <= raw_popped + MarkW'(raw_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        pending[l] <= pending[l] + PendingW'(claim && link_idx == LinkIdxW'(l)) -
            PendingW'(raw_pop && raw_head.link == SCH_LINK_W'(l));
      end
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_i |-> !event_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> !event_empty);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i |-> result_i.link == head.info.link);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i |-> result_i.window == head.info.desc.window);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i |-> result_i.first == (result_i.channel == '0) &&
      result_i.last == (result_i.channel == SCH_CHAN_W'(Channels - 1)) &&
      result_i.record.channel == result_i.channel);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && !result_i.first |->
      s1_valid && !s1_last && result_i.channel == s1_channel + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && !result_i.last |=> result_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(flush_valid && stage_raw_push) && !(header_valid && stage_rec_push));
  assert property (@(posedge clk_i) disable iff (!rst_ni) raw_push |-> !raw_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push |-> !rec_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && s1_last |-> 32'(header.raw_words) <= RawMaxWords);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raw_pop |-> pending[raw_head.link[LinkIdxW-1:0]] != '0);

  for (genvar l = 0; l < Links; l++) begin : g_link_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending[l] <= raw_free_i[l]);
  end

endmodule
