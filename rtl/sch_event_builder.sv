module sch_event_builder
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter int unsigned LINK = 0,
    parameter type accept_t = sch_accept_t,
    parameter type desc_t = sch_desc_t,
    parameter type ring_req_t = sch_ring_req_t,
    parameter type row_status_t = sch_row_status_t,
    parameter type derand_req_t = sch_derand_req_t,
    localparam int unsigned SamplesW = sch_samples_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    // accept queue
    input accept_t [SCH_ACCEPT_DEPTH-1:0] queue_entry_i,
    input logic [SCH_ACCEPT_DEPTH-1:0] queue_expired_i,
    input logic [SCH_ACCEPT_DEPTH-1:0][SCH_DELAY_W:0] queue_split_i,
    input logic [SCH_DELAY_W-1:0] delay_i,
    input logic [SCH_QPTR_W-1:0] queue_wr_ptr_i,
    output logic [SCH_QPTR_W-1:0] rd_ptr_o,

    // ring read port
    input logic [SCH_XING_W-1:0] written_xing_i,
    output ring_req_t ring_req_o,
    input logic ring_gnt_i,
    input logic [SamplesW-1:0] ring_rdata_i,
    input row_status_t ring_rstatus_i,

    // derandomizer read port
    input derand_req_t derand_req_i,
    output logic [SamplesW-1:0] derand_rdata_o,
    output logic event_ready_o,
    output desc_t event_desc_o,
    input logic event_take_i,

    // busy
    input logic [3:0] busy_level_i,
    output logic busy_o,
    output logic busy_next_o,
    output logic events_o
);

  localparam int unsigned MaxWindow = CFG.max_window;
  localparam int unsigned Slots = SCH_DERAND_EVENTS;
  localparam int unsigned DerandDepth = Slots * MaxWindow;
  localparam int unsigned DerandAddrW = $clog2(DerandDepth);
  localparam int unsigned QueueIdxW = SCH_QPTR_W - 1;
  localparam int unsigned SlotPtrW = SCH_SLOT_W + 1;
  localparam logic [SCH_XING_W-1:0] Reach = SCH_XING_W'(SCH_RING_REACH);
  localparam logic [SCH_XING_W-1:0] RingSpan = SCH_XING_W'(SCH_RING_DEPTH - 1);

  typedef enum logic {
    Idle,
    Copy
  } copy_state_e;

  function automatic logic [DerandAddrW-1:0] slot_base(logic [SCH_SLOT_W-1:0] slot);
    return DerandAddrW'(slot) * DerandAddrW'(MaxWindow);
  endfunction

  function automatic logic [SCH_XING_W-1:0] window_last(logic [SCH_XING_W-1:0] start,
                                                        logic [SCH_WIN_W-1:0] window);
    return start + SCH_XING_W'(window) - 1'b1;
  endfunction

  // queue head
  logic [SCH_QPTR_W-1:0] rd_ptr_q;
  logic [SCH_QPTR_W-1:0] rd_ptr_inc;
  logic [SCH_QPTR_W-1:0] rd_ptr_next;
  accept_t entry_here;
  accept_t entry_after;
  logic [SCH_XING_W-1:0] last_here;
  logic [SCH_XING_W-1:0] last_after;
  accept_t head_q;
  logic [SCH_XING_W-1:0] head_last_q;
  logic head_valid_q;
  logic advance;

  // head decision
  logic head_live;
  logic head_expired;
  logic head_split;
  logic [SCH_XING_W-1:0] head_age;
  logic [SCH_XING_W-1:0] head_margin;
  logic head_lost;
  logic head_ready;
  logic skip;
  logic start_copy;
  logic commit_copy;
  logic commit_lost;
  logic commit;

  // copy engine
  copy_state_e state_q;
  logic [SCH_XING_W-1:0] copy_xing_q;
  logic [SCH_WIN_W-1:0] copy_row_q;
  logic [SCH_WIN_W-1:0] copy_final_q;
  logic copy_last;
  logic [SCH_XING_W-1:0] req_xing;
  logic [SCH_XING_W-1:0] req_age;
  logic [SCH_XING_W-1:0] copy_age;
  logic copy_overrun;
  logic granted;

  // row write
  logic fill_valid_q;
  logic fill_last_q;
  logic [SCH_SLOT_W-1:0] fill_slot_q;
  logic [DerandAddrW-1:0] fill_addr_q;

  // slots
  logic [SlotPtrW-1:0] wr_slot_q;
  logic [SlotPtrW-1:0] rd_slot_q;
  logic [SlotPtrW-1:0] show_slot_q;
  logic [SlotPtrW-1:0] show_slot_inc;
  logic [SCH_SLOT_W-1:0] wr_idx;
  logic [SCH_SLOT_W-1:0] rd_idx;
  logic [SCH_SLOT_W-1:0] show_idx;
  logic [SCH_SLOT_W-1:0] show_inc_idx;
  logic [SlotPtrW-1:0] slots_taken;
  logic [SlotPtrW-1:0] slots_used;
  logic slots_full;
  desc_t new_desc;
  desc_t [Slots-1:0] desc_q;
  logic [Slots-1:0] complete_q;

  // read side
  logic pop;
  logic oldest_lost;
  logic ram_re;
  logic [DerandAddrW-1:0] ram_raddr;
  logic [SamplesW-1:0] ram_rdata;
  logic zero_q;
  logic next_ready;
  desc_t next_desc;
  logic event_ready_q;
  desc_t event_desc_q;

  // busy
  logic [SCH_QPTR_W-1:0] queue_pending;
  logic [SCH_QPTR_W-1:0] occupancy;
  logic busy_next;
  logic busy_q;

  // queued or held events
  logic [SCH_ACCEPT_DEPTH-1:0] entry_pending;
  logic [SCH_ACCEPT_DEPTH-1:0] entry_live;
  logic events_q;

  // Both candidate entries are looked up from flops, so the late advance only drives the final
  // select. Valid and contents are sampled at the same edge because a new entry and the write
  // pointer that covers it appear together.
  assign rd_ptr_inc  = rd_ptr_q + 1'b1;
  assign rd_ptr_next = advance ? rd_ptr_inc : rd_ptr_q;
  assign entry_here  = queue_entry_i[rd_ptr_q[QueueIdxW-1:0]];
  assign entry_after = queue_entry_i[rd_ptr_inc[QueueIdxW-1:0]];
  assign last_here   = window_last(entry_here.start, entry_here.window);
  assign last_after  = window_last(entry_after.start, entry_after.window);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      rd_ptr_q <= rd_ptr_next;
      head_valid_q <= rd_ptr_next != queue_wr_ptr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= advance ? entry_after : entry_here;
    head_last_q <= advance ? last_after : last_here;
  end

  assign rd_ptr_o = rd_ptr_q;

  // head decision
  assign head_live = head_valid_q && head_q.live[LINK];
  assign head_age = written_xing_i - head_q.start;
  assign head_margin = written_xing_i - head_last_q;
  assign head_ready = !head_margin[SCH_XING_W-1];

  // The expired bit and the split delay are taken from the queue itself, not the snapshot, because
  // the synchronizer can change them in any cycle while the entry waits.
  assign head_expired = queue_expired_i[rd_ptr_q[QueueIdxW-1:0]];
  assign head_split = {1'b0, delay_i} >= queue_split_i[rd_ptr_q[QueueIdxW-1:0]];
  assign head_lost = head_expired || head_q.strobe_error || head_split ||
                     (!head_age[SCH_XING_W-1] && head_age > Reach);

  assign skip = head_valid_q && !head_q.live[LINK];
  assign commit_lost = head_live && head_lost && !slots_full;
  assign start_copy = (state_q == Idle) && head_live && !head_lost && head_ready && !slots_full;
  assign commit_copy = start_copy && ring_gnt_i;
  assign commit = commit_lost || commit_copy;
  assign advance = skip || commit;

  // ring requests
  assign copy_last = copy_row_q == copy_final_q;
  assign req_xing = (state_q == Copy) ? copy_xing_q : head_q.start;
  assign req_age = written_xing_i - req_xing;

  // a strobe takes the ring port from the copy, so strobes closer than eight cycles can overwrite
  // a row before its turn. the copy then stops and the event is sent window-lost
  assign copy_age = written_xing_i - copy_xing_q;
  assign copy_overrun = (state_q == Copy) && (copy_age > RingSpan);

  always_comb begin
    ring_req_o = '0;
    ring_req_o.valid = ((state_q == Copy) && !copy_overrun) || start_copy;
    ring_req_o.addr = req_xing[SCH_RING_AW-1:0];
  end

  assign granted = ring_req_o.valid && ring_gnt_i;

  // copy engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
    end else if (commit_copy) begin
      state_q <= Copy;
    end else if (copy_overrun || (state_q == Copy && ring_gnt_i && copy_last)) begin
      state_q <= Idle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_copy) begin
      copy_xing_q  <= head_q.start + 1'b1;
      copy_row_q   <= SCH_WIN_W'(1);
      copy_final_q <= head_q.window - 1'b1;
    end else if (state_q == Copy && ring_gnt_i) begin
      copy_xing_q <= copy_xing_q + 1'b1;
      copy_row_q  <= copy_row_q + 1'b1;
    end
  end

  // derandomizer row write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_last_q  <= 1'b0;
    end else begin
      fill_valid_q <= granted;
      fill_last_q  <= granted && (state_q == Copy) && copy_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_copy) begin
      fill_slot_q <= wr_idx;
      fill_addr_q <= slot_base(wr_idx);
    end else if (granted) begin
      fill_addr_q <= fill_addr_q + 1'b1;
    end
  end

  // slot ring
  assign wr_idx = wr_slot_q[SCH_SLOT_W-1:0];
  assign rd_idx = rd_slot_q[SCH_SLOT_W-1:0];
  assign show_idx = show_slot_q[SCH_SLOT_W-1:0];
  assign show_slot_inc = show_slot_q + 1'b1;
  assign show_inc_idx = show_slot_inc[SCH_SLOT_W-1:0];
  assign slots_used = wr_slot_q - rd_slot_q;
  assign slots_taken = show_slot_q - rd_slot_q;
  assign slots_full = slots_used[SCH_SLOT_W];
  assign pop = derand_req_i.valid && derand_req_i.pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q   <= '0;
      rd_slot_q   <= '0;
      show_slot_q <= '0;
    end else begin
      if (commit) begin
        wr_slot_q <= wr_slot_q + 1'b1;
      end
      if (pop) begin
        rd_slot_q <= rd_slot_q + 1'b1;
      end
      if (event_take_i) begin
        show_slot_q <= show_slot_inc;
      end
    end
  end

  // A lost event is complete as soon as it is committed, because it reads no rows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (commit_lost && wr_idx == SCH_SLOT_W'(s)) begin
          complete_q[s] <= 1'b1;
        end
        if ((fill_last_q || copy_overrun) && fill_slot_q == SCH_SLOT_W'(s)) begin
          complete_q[s] <= 1'b1;
        end
        if (pop && rd_idx == SCH_SLOT_W'(s)) begin
          complete_q[s] <= 1'b0;
        end
      end
    end
  end

  // descriptors
  always_comb begin
    new_desc = '0;
    new_desc.evid = head_q.evid;
    new_desc.bcid = head_q.bcid;
    new_desc.window = head_q.window;
    new_desc.bank = head_q.bank;
    new_desc.seq = head_q.seq;
    new_desc.live = head_q.live;
    new_desc.flags.window_lost = head_lost;
    new_desc.flags.evid_jump = head_q.evid_jump;
    new_desc.flags.accepts_lost = head_q.accepts_lost;
    new_desc.flags.strobe_error = head_q.strobe_error || head_split;
  end

  // Row status arrives one cycle after the commit, so the slot being filled is never the slot
  // being committed.
  always_ff @(posedge clk_i) begin
    if (commit) begin
      desc_q[wr_idx] <= new_desc;
    end
    if (fill_valid_q) begin
      desc_q[fill_slot_q].flags.frame_error <= desc_q[fill_slot_q].flags.frame_error |
                                                ring_rstatus_i.frame_error;
      desc_q[fill_slot_q].flags.bcid_mismatch <= desc_q[fill_slot_q].flags.bcid_mismatch |
                                                  ring_rstatus_i.bcid_mismatch;
      desc_q[fill_slot_q].flags.missing <= desc_q[fill_slot_q].flags.missing |
                                            ring_rstatus_i.missing;
    end
    if (copy_overrun) begin
      desc_q[fill_slot_q].flags.window_lost <= 1'b1;
      desc_q[fill_slot_q].flags.frame_error <= 1'b0;
      desc_q[fill_slot_q].flags.bcid_mismatch <= 1'b0;
      desc_q[fill_slot_q].flags.missing <= 1'b0;
    end
  end

  // sample store
  assign oldest_lost = desc_q[rd_idx].flags.window_lost;
  assign ram_re = derand_req_i.valid && !oldest_lost;
  assign ram_raddr = slot_base(rd_idx) + DerandAddrW'(derand_req_i.row);

  sch_ram_1r1w #(
      .DEPTH(DerandDepth),
      .WIDTH(SamplesW)
  ) u_derand_ram (
      .clk_i  (clk_i),
      .we_i   (fill_valid_q),
      .waddr_i(fill_addr_q),
      .wdata_i(ring_rdata_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // read data of a lost event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= 1'b1;
    end else if (derand_req_i.valid) begin
      zero_q <= oldest_lost;
    end
  end

  assign derand_rdata_o = zero_q ? '0 : ram_rdata;

  // Events are shown in slot order, and a taken event is read later, so the next one is shown
  // while the feeder still reads it. Both candidates come from flops and the take only selects.
  assign next_ready = event_take_i ? complete_q[show_inc_idx] : complete_q[show_idx];
  assign next_desc = event_take_i ? desc_q[show_inc_idx] : desc_q[show_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_ready_q <= 1'b0;
      event_desc_q  <= '0;
    end else begin
      event_ready_q <= next_ready;
      if (next_ready) begin
        event_desc_q <= next_desc;
      end
    end
  end

  assign event_ready_o = event_ready_q;
  assign event_desc_o = event_desc_q;

  // busy
  assign queue_pending = queue_wr_ptr_i - rd_ptr_q;
  assign occupancy = queue_pending + SCH_QPTR_W'(slots_used);
  assign busy_next = occupancy >= SCH_QPTR_W'(busy_level_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
    end else begin
      busy_q <= busy_next;
    end
  end

  assign busy_o = busy_q;
  assign busy_next_o = busy_next;

  // queued or held events
  always_comb begin
    for (int i = 0; i < SCH_ACCEPT_DEPTH; i++) begin
      logic [QueueIdxW-1:0] distance;
      distance = QueueIdxW'(i) - rd_ptr_q[QueueIdxW-1:0];
      entry_pending[i] = SCH_QPTR_W'(distance) < queue_pending;
      entry_live[i] = queue_entry_i[i].live[LINK];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= 1'b0;
    end else begin
      events_q <= |(entry_pending & entry_live) || (slots_used != '0);
    end
  end

  assign events_o = events_q;

  // an entry queued window-lost arrives with its expired bit set
  logic unused_head;
  assign unused_head = head_q.window_lost;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_gnt_i |-> ring_req_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_pending <= SCH_QPTR_W'(SCH_ACCEPT_DEPTH));
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_used <= SlotPtrW'(Slots));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_live |-> head_q.window >= SCH_WIN_W'(SCH_MIN_WINDOW) &&
                                 head_q.window <= SCH_WIN_W'(MaxWindow));

  // every row read is already written and not yet overwritten
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_req_o.valid |-> !req_age[SCH_XING_W-1] && req_age <= RingSpan);

  // a copy holds its request until the ring grants it or its next row is overwritten
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == Copy && !ring_gnt_i && !copy_overrun |=> state_q == Copy);

  // a lost window carries no row status
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   event_ready_o && event_desc_o.flags.window_lost |->
                   !event_desc_o.flags.frame_error && !event_desc_o.flags.bcid_mismatch &&
                   !event_desc_o.flags.missing);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !granted |=> $stable(copy_xing_q));

  // rows go only to the slot being filled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_valid_q |-> !complete_q[fill_slot_q] && slots_used != '0);

  // feeder reads only the oldest complete event of this link
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   derand_req_i.valid |-> complete_q[rd_idx]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   derand_req_i.valid |-> derand_req_i.link == SCH_LINK_W'(LINK));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   derand_req_i.valid |-> derand_req_i.row < desc_q[rd_idx].window);
  assert property (@(posedge clk_i) disable iff (!rst_ni) derand_req_i.pop |-> derand_req_i.valid);

  // only a shown event is taken, and only a taken one is read
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_take_i |-> event_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_ready_o |-> complete_q[show_idx]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) derand_req_i.valid |-> slots_taken != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_taken <= slots_used);

  // an event being copied or offered is still counted as held
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == Copy || event_ready_o |-> events_o);

  // busy in the cycle after the occupancy reaches the level given
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   occupancy >= SCH_QPTR_W'(busy_level_i) |=> busy_o);

endmodule
