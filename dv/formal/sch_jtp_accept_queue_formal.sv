module sch_jtp_accept_queue_formal
  import sch_jtp_pkg::*;
  import sch_jtp_formal_pkg::*;
#(
    localparam type accept_t = sch_jtp_accept_t,
    localparam int unsigned Depth = JTP_ACCEPT_DEPTH,
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned PtrW = IndexW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,
    input accept_t entry_i,
    input logic strobe_i,
    input logic [JTP_XING_W-1:0] opened_crossing_i,
    input logic enable_i,
    input logic started_i,
    input logic [JTP_XING_W-1:0] last_started_i,
    input logic pop_i,
    input logic track_i
);

  localparam logic [JTP_QCOUNT_W-1:0] Capacity = JTP_QCOUNT_W'(Depth);

  logic reserve;
  logic in_flight;
  logic push;
  logic pop;
  logic head_valid;
  accept_t head;
  logic [JTP_QCOUNT_W-1:0] level;
  logic full;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  accept_t [Depth-1:0] entry;
  logic [Depth-1:0] expired;

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // accepts written a cycle after they reserve a place, as in the timing unit
  assign reserve = accept_i && !full;
  assign push = in_flight;
  assign pop = pop_i && head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight <= 1'b0;
    end else begin
      in_flight <= reserve;
    end
  end

  sch_jtp_accept_queue_dut_formal u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reserve_i        (reserve),
      .push_i           (push),
      .push_entry_i     (entry_i),
      .strobe_i         (strobe_i),
      .opened_crossing_i(opened_crossing_i),
      .enable_i         (enable_i),
      .started_i        (started_i),
      .last_started_i   (last_started_i),
      .head_valid_o     (head_valid),
      .head_o           (head),
      .pop_i            (pop),
      .level_o          (level),
      .full_o           (full),
      .wr_ptr_o         (wr_ptr),
      .rd_ptr_o         (rd_ptr),
      .entry_o          (entry),
      .expired_o        (expired)
  );

  // reference counts of written and popped entries
  logic [PtrW-1:0] written;
  logic [PtrW-1:0] popped;
  logic [PtrW-1:0] stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written <= '0;
      popped  <= '0;
    end else begin
      written <= written + PtrW'(push);
      popped  <= popped + PtrW'(pop);
    end
  end

  assign stored = written - popped;

  // One written entry is followed to its pop. It must be at the head exactly when every older
  // entry has gone, and its expiry, once seen, must stay until then.
  accept_t tracked;
  logic tracking;
  logic [PtrW-1:0] tracked_index;
  logic tracked_new;
  logic tracked_expired;
  logic tracked_expired_at_push;
  logic tracked_pop;
  logic [IndexW-1:0] tracked_slot;
  accept_t slot_entry;
  logic slot_expired;

  assign tracked_slot = tracked_index[IndexW-1:0];
  assign slot_entry   = entry[tracked_slot];
  assign slot_expired = expired[tracked_slot];
  assign tracked_pop  = tracking && pop && popped == tracked_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking <= 1'b0;
      tracked <= '0;
      tracked_index <= '0;
      tracked_new <= 1'b0;
      tracked_expired <= 1'b0;
      tracked_expired_at_push <= 1'b0;
    end else if (!tracking && push && track_i) begin
      tracking <= 1'b1;
      tracked <= entry_i;
      tracked_index <= written;
      tracked_new <= 1'b1;
      tracked_expired <= entry_i.expired;
      tracked_expired_at_push <= entry_i.expired;
    end else if (tracked_pop) begin
      tracking <= 1'b0;
    end else begin
      tracked_new <= 1'b0;
      tracked_expired <= slot_expired;
    end
  end

  // level, head and pointers
  assert property (@(posedge clk_i) disable iff (!rst_ni) level <= Capacity);
  assert property (@(posedge clk_i) disable iff (!rst_ni) full == (level == Capacity));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(level) == 32'(in_flight) + 32'(stored));
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid == (stored != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_ptr == written && rd_ptr == popped);

  // order kept and each entry popped once, with its fields
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracking || tracked_index - popped < stored);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracked_pop || (head.evid == tracked.evid && head.bcid == tracked.bcid &&
                   head.crossing == tracked.crossing && head.towers == tracked.towers &&
                   head.accepts_lost == tracked.accepts_lost &&
                   head.evid_jump == tracked.evid_jump));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracked_pop || head.expired == slot_expired);

  // expiry starts from the written flag and is sticky
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracking || !tracked_new || slot_expired == tracked_expired);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracking || !tracked_expired || slot_expired);

  // internal lemma that makes the proof inductive
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracking || (slot_entry.evid == tracked.evid &&
                   slot_entry.bcid == tracked.bcid && slot_entry.crossing == tracked.crossing &&
                   slot_entry.towers == tracked.towers &&
                   slot_entry.accepts_lost == tracked.accepts_lost &&
                   slot_entry.evid_jump == tracked.evid_jump));

  // reachability: an entry written unexpired leaves expired from a full queue
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tracked_pop && head.expired && !tracked_expired_at_push && full);

endmodule
