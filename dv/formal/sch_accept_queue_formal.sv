module sch_accept_queue_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned Links = SCH_FORMAL_CFG.links,
    localparam int unsigned TagW  = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,
    input logic [TagW-1:0] tag_i,
    input logic [Links-1:0] step_i,
    input logic track_i
);

  localparam int unsigned IndexW = SCH_QPTR_W - 1;
  localparam int unsigned LevelW = $clog2(SCH_ACCEPT_DEPTH + 1);
  localparam logic [LevelW-1:0] Depth = LevelW'(SCH_ACCEPT_DEPTH);

  logic reserve;
  logic [1:0] in_flight;
  logic push;
  sch_accept_t push_entry;
  logic [Links-1:0][SCH_QPTR_W-1:0] reader_ptr;
  sch_accept_t [SCH_ACCEPT_DEPTH-1:0] entry;
  logic [SCH_ACCEPT_DEPTH-1:0] expired;
  logic [SCH_QPTR_W-1:0] head;
  logic [SCH_QPTR_W-1:0] tail;
  logic [LevelW-1:0] level;
  logic full;

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // accepts, written two cycles after they reserve a place as in the synchronizer
  assign reserve = accept_i && !full;
  assign push = in_flight[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight <= '0;
    end else begin
      in_flight <= {in_flight[0], reserve};
    end
  end

  always_comb begin
    push_entry = '0;
    push_entry.evid = SCH_EVID_W'(tag_i);
  end

  // readers step one entry a cycle at most and never pass the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_ptr <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        if (step_i[l] && reader_ptr[l] != head) begin
          reader_ptr[l] <= reader_ptr[l] + 1'b1;
        end
      end
    end
  end

  sch_accept_queue_dut_formal u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reserve_i    (reserve),
      .push_i       (push),
      .push_entry_i (push_entry),
      .xing_i       ('0),
      .builder_ptr_i(reader_ptr),
      .entry_o      (entry),
      .expired_o    (expired),
      .head_o       (head),
      .tail_o       (tail),
      .level_o      (level),
      .full_o       (full)
  );

  // reference count of written entries and distances back from the head
  logic [SCH_QPTR_W-1:0] written;
  logic [SCH_QPTR_W-1:0] stored;
  logic [Links-1:0][SCH_QPTR_W-1:0] behind;
  logic [SCH_QPTR_W-1:0] oldest;
  logic [LevelW-1:0] pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written <= '0;
    end else if (push) begin
      written <= written + 1'b1;
    end
  end

  assign stored  = written - tail;
  assign pending = LevelW'(in_flight[0]) + LevelW'(in_flight[1]);

  always_comb begin
    oldest = '0;
    for (int l = 0; l < Links; l++) begin
      behind[l] = written - reader_ptr[l];
      if (behind[l] > oldest) begin
        oldest = behind[l];
      end
    end
  end

  // One written entry is followed until every reader has passed it, and its slot must hold it
  // all that time.
  logic tracking;
  logic [SCH_QPTR_W-1:0] tracked_ptr;
  logic [TagW-1:0] tracked_tag;
  logic [SCH_QPTR_W-1:0] tracked_behind;
  logic [Links-1:0] passed;
  logic [TagW-1:0] slot_tag;

  assign tracked_behind = written - tracked_ptr;
  assign slot_tag = entry[tracked_ptr[IndexW-1:0]].evid[TagW-1:0];

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      passed[l] = behind[l] < tracked_behind;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking <= 1'b0;
      tracked_ptr <= '0;
      tracked_tag <= '0;
    end else if (!tracking && push && track_i) begin
      tracking <= 1'b1;
      tracked_ptr <= written;
      tracked_tag <= tag_i;
    end else if (tracking && &passed) begin
      tracking <= 1'b0;
    end
  end

  // level and head
  assert property (@(posedge clk_i) disable iff (!rst_ni) level <= Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) full == (level == Depth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) head == written);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level) == 32'(pending) + 32'(stored));

  // the tail never passes a reader, and follows the oldest one within a cycle
  for (genvar l = 0; l < Links; l++) begin : g_reader_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) behind[l] <= stored);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stored) <= 32'(oldest) + 1);

  // the tracked entry stays in place until every reader has passed it, so each finds it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracking || &passed || slot_tag == tracked_tag);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tracking || (tracked_behind != '0 && (&passed || tracked_behind <= stored)));

  // reachability
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tracking && full && !passed[0] && passed[1]);

  // expiry is left to simulation
  logic unused_expired;
  assign unused_expired = ^expired;

endmodule
