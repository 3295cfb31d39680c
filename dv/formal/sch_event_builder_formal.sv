module sch_event_builder_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned OffsetW = 4,
    localparam int unsigned TagW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic live_i,
    input logic lost_i,
    input logic [OffsetW-1:0] offset_i,
    input logic [SCH_ACCEPT_DEPTH-1:0] expire_i,
    input logic advance_i,
    input logic grant_i,
    input logic take_i
);

  localparam int unsigned SamplesW = sch_samples_w(SCH_FORMAL_CFG);
  localparam int unsigned Slots = SCH_DERAND_EVENTS;
  localparam int unsigned SlotPtrW = SCH_SLOT_W + 1;
  localparam int unsigned IndexW = SCH_QPTR_W - 1;
  localparam logic [SCH_WIN_W-1:0] Window = SCH_WIN_W'(SCH_FORMAL_CFG.max_window);

  // builder ports
  logic [SCH_QPTR_W-1:0] rd_ptr;
  sch_ring_req_t ring_req;
  logic ring_gnt;
  sch_derand_req_t derand_req;
  logic [SamplesW-1:0] derand_rdata;
  logic event_ready;
  sch_desc_t event_desc;
  logic busy;
  logic head_valid;
  sch_accept_t head;
  logic copying;
  logic [SCH_WIN_W-1:0] copy_row;
  logic [SCH_WIN_W-1:0] copy_final;
  logic fill_valid;
  logic [SCH_SLOT_W-1:0] fill_slot;
  logic [SlotPtrW-1:0] wr_slot;
  logic [SlotPtrW-1:0] rd_slot;
  logic [SlotPtrW-1:0] show_slot;
  sch_desc_t [Slots-1:0] desc;
  logic [Slots-1:0] complete;

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // Accepts are written at the queue head while the builder has not fallen a whole queue behind.
  // Every entry carries the count of live entries written before it, and entries that are not
  // live for the link carry a marker bit as well.
  sch_accept_t [SCH_ACCEPT_DEPTH-1:0] entry_q;
  logic [SCH_ACCEPT_DEPTH-1:0] expired_q;
  logic [SCH_QPTR_W-1:0] queue_head_q;
  logic [TagW-1:0] next_tag_q;
  logic [SCH_XING_W-1:0] written_q;
  logic push;
  sch_accept_t new_entry;

  assign push = push_i && (queue_head_q - rd_ptr) < SCH_QPTR_W'(SCH_ACCEPT_DEPTH);

  always_comb begin
    new_entry = '0;
    new_entry.evid = SCH_EVID_W'({!live_i, next_tag_q});
    new_entry.start = written_q + SCH_XING_W'(signed'(offset_i));
    new_entry.window = Window;
    new_entry.live = SCH_MAX_LINKS'(live_i);
    new_entry.strobe_error = lost_i;
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[queue_head_q[IndexW-1:0]] <= new_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q <= '0;
      queue_head_q <= '0;
      next_tag_q <= '0;
      written_q <= '0;
    end else begin
      for (int i = 0; i < SCH_ACCEPT_DEPTH; i++) begin
        if (push && queue_head_q[IndexW-1:0] == IndexW'(i)) begin
          expired_q[i] <= expire_i[i];
        end else begin
          expired_q[i] <= expired_q[i] || expire_i[i];
        end
      end
      if (push) begin
        queue_head_q <= queue_head_q + 1'b1;
        next_tag_q   <= next_tag_q + TagW'(live_i);
      end
      if (advance_i) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  assign ring_gnt = grant_i && ring_req.valid;

  // The feeder takes the oldest complete event and reads its rows on consecutive cycles.
  logic reading_q;
  logic [SCH_WIN_W-1:0] row_q;
  logic [SCH_WIN_W-1:0] read_window_q;
  logic take;

  assign take = !reading_q && event_ready && take_i;

  always_comb begin
    derand_req = '0;
    derand_req.valid = reading_q;
    derand_req.row = row_q;
    derand_req.pop = reading_q && row_q == read_window_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      row_q <= '0;
      read_window_q <= '0;
    end else if (take) begin
      reading_q <= 1'b1;
      row_q <= '0;
      read_window_q <= event_desc.window;
    end else if (reading_q) begin
      reading_q <= !derand_req.pop;
      row_q <= row_q + 1'b1;
    end
  end

  sch_event_builder_dut_formal u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .queue_entry_i  (entry_q),
      .queue_expired_i(expired_q),
      .queue_wr_ptr_i (queue_head_q),
      .rd_ptr_o       (rd_ptr),
      .written_xing_i (written_q),
      .ring_req_o     (ring_req),
      .ring_gnt_i     (ring_gnt),
      .ring_rdata_i   ('0),
      .ring_rstatus_i ('0),
      .derand_req_i   (derand_req),
      .derand_rdata_o (derand_rdata),
      .event_ready_o  (event_ready),
      .event_desc_o   (event_desc),
      .event_take_i   (take),
      .busy_level_i   (4'd10),
      .busy_o         (busy),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .copying_o      (copying),
      .copy_row_o     (copy_row),
      .copy_final_o   (copy_final),
      .fill_valid_o   (fill_valid),
      .fill_slot_o    (fill_slot),
      .wr_slot_o      (wr_slot),
      .rd_slot_o      (rd_slot),
      .show_slot_o    (show_slot),
      .desc_o         (desc),
      .complete_o     (complete)
  );

  // Each live entry is taken exactly once and in queue order, and no other entry is taken. The
  // expected tag moves on when the feeder pops the event.
  logic [TagW-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else if (derand_req.pop) begin
      expected_q <= expected_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !take || event_desc.evid[TagW:0] == {1'b0, expected_q});

  // internal lemmas that make the proof inductive
  logic [  SlotPtrW-1:0] used;
  logic [SCH_QPTR_W-1:0] pending;

  assign used = wr_slot - rd_slot;
  assign pending = queue_head_q - rd_ptr;

  // queued entries, counted from the builder's read pointer
  logic [SCH_ACCEPT_DEPTH-1:0] queued;
  logic [SCH_ACCEPT_DEPTH-1:0][TagW-1:0] tag;
  logic [IndexW-1:0] newest_entry;

  always_comb begin
    for (int i = 0; i < SCH_ACCEPT_DEPTH; i++) begin
      logic [IndexW-1:0] distance;
      distance = IndexW'(i) - rd_ptr[IndexW-1:0];
      queued[i] = SCH_QPTR_W'(distance) < pending;
      tag[i] = entry_q[i].evid[TagW-1:0];
    end
  end

  assign newest_entry = IndexW'(queue_head_q - 1'b1);

  for (genvar i = 0; i < SCH_ACCEPT_DEPTH; i++) begin : g_entry_lemma
    localparam logic [IndexW-1:0] Next = IndexW'(i + 1);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !queued[i] || (entry_q[i].window == Window &&
                                    entry_q[i].live[SCH_MAX_LINKS-1:1] == '0 &&
                                    entry_q[i].evid[SCH_EVID_W-1:TagW+1] == '0 &&
                                    entry_q[i].evid[TagW] == !entry_q[i].live[0]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !queued[i] || !queued[Next] || Next == rd_ptr[IndexW-1:0] ||
                     tag[Next] == tag[i] + TagW'(entry_q[i].live[0]));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending == '0 || (tag[rd_ptr[IndexW-1:0]] == expected_q + TagW'(used) &&
                                     next_tag_q == tag[newest_entry] +
                                                   TagW'(entry_q[newest_entry].live[0])));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending != '0 || next_tag_q == expected_q + TagW'(used));

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending <= SCH_QPTR_W'(SCH_ACCEPT_DEPTH));
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= SlotPtrW'(Slots));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !head_valid || (pending != '0 && head == entry_q[rd_ptr[IndexW-1:0]]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   show_slot == rd_slot + SlotPtrW'(reading_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !event_ready || (used > SlotPtrW'(reading_q) &&
                                    complete[show_slot[SCH_SLOT_W-1:0]] &&
                                    event_desc == desc[show_slot[SCH_SLOT_W-1:0]]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !reading_q || (used != '0 && complete[rd_slot[SCH_SLOT_W-1:0]] &&
                                  row_q < read_window_q &&
                                  read_window_q == desc[rd_slot[SCH_SLOT_W-1:0]].window));

  logic [SCH_SLOT_W-1:0] fill_age;
  logic filling;

  assign fill_age = fill_slot - rd_slot[SCH_SLOT_W-1:0];
  assign filling  = copying || fill_valid;

  // a lost event can be committed behind the one being copied
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !filling || (SlotPtrW'(fill_age) < used && !complete[fill_slot]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !copying || (copy_row != '0 && copy_row <= copy_final &&
                                copy_final == Window - 1'b1));

  for (genvar s = 0; s < Slots; s++) begin : g_slot_lemma
    logic [SCH_SLOT_W-1:0] age;
    assign age = SCH_SLOT_W'(s) - rd_slot[SCH_SLOT_W-1:0];
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     SlotPtrW'(age) >= used ||
                     (desc[s].evid[TagW:0] == {1'b0, expected_q + TagW'(age)} &&
                      desc[s].window == Window));
    assert property (@(posedge clk_i) disable iff (!rst_ni) !complete[s] || SlotPtrW'(age) < used);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     SlotPtrW'(age) >= used || complete[s] ||
                     (filling && fill_slot == SCH_SLOT_W'(s)));
  end

  // reachability
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && used == SlotPtrW'(Slots));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  take && event_desc.flags.window_lost && copying);

  // the sample path is covered by simulation
  logic unused_data;
  assign unused_data = ^{derand_rdata, busy};

endmodule
