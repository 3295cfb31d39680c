module sch_jtp_accept_queue
  import sch_jtp_pkg::*;
#(
    parameter type accept_t = sch_jtp_accept_t,
    localparam int unsigned Depth = JTP_ACCEPT_DEPTH,
    localparam int unsigned IndexW = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // admission
    input logic reserve_i,
    input logic push_i,
    input accept_t push_entry_i,

    // expiry
    input logic strobe_i,
    input logic [JTP_XING_W-1:0] opened_crossing_i,
    input logic enable_i,
    input logic started_i,
    input logic [JTP_XING_W-1:0] last_started_i,

    // head
    output logic head_valid_o,
    output accept_t head_o,
    input logic pop_i,

    // level, pushed and reserved entries
    output logic [JTP_QCOUNT_W-1:0] level_o,
    output logic full_o
);

  localparam int unsigned PtrW = IndexW + 1;
  localparam logic [JTP_XING_W-1:0] ExpireAge = JTP_XING_W'(JTP_EXPIRE_AGE);
  localparam logic [JTP_QCOUNT_W-1:0] Capacity = JTP_QCOUNT_W'(Depth);

  accept_t [Depth-1:0] entry;
  logic [Depth-1:0] expired;
  logic [Depth-1:0] age_reached;
  logic [Depth-1:0] unstarted;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] stored;
  logic [JTP_QCOUNT_W-1:0] level;
  logic head_waits;
  logic [JTP_XING_W+JTP_EVID_W+JTP_BCID_W-1:0] head_fields;

  // pointers and level
  assign stored = wr_ptr - rd_ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      level  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop_i) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (reserve_i && !pop_i) begin
        level <= level + 1'b1;
      end else if (pop_i && !reserve_i) begin
        level <= level - 1'b1;
      end
    end
  end

  // entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry[wr_ptr[IndexW-1:0]] <= push_entry_i;
    end
  end

  // expiry conditions
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      logic [JTP_XING_W-1:0] age;
      logic [JTP_XING_W-1:0] lead;
      age = opened_crossing_i - entry[i].crossing;
      lead = last_started_i - entry[i].crossing;
      age_reached[i] = strobe_i && (age >= ExpireAge);
      unstarted[i] = !enable_i && (!started_i || lead[JTP_XING_W-1]);
    end
  end

  // unstarted entries expire in every cycle with the enable clear, not only at its fall, so an
  // entry still in admission is caught a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (push_i && wr_ptr[IndexW-1:0] == IndexW'(i)) begin
          expired[i] <= push_entry_i.expired;
        end else begin
          expired[i] <= expired[i] || age_reached[i] || unstarted[i];
        end
      end
    end
  end

  // head
  always_comb begin
    head_o = entry[rd_ptr[IndexW-1:0]];
    head_o.expired = expired[rd_ptr[IndexW-1:0]];
  end

  assign head_valid_o = stored != '0;
  assign head_waits = head_valid_o && !pop_i;
  assign head_fields = {head_o.crossing, head_o.evid, head_o.bcid};
  assign level_o = level;
  assign full_o = level == Capacity;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) level <= Capacity);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stored) <= 32'(level));
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> !full_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> 32'(stored) < Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  // the head stays put until popped, so nothing is overwritten, reordered or taken twice
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_waits |=> head_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_waits |=> $stable(head_fields));

  // expiry is sticky
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid_o && head_o.expired && !pop_i |=> head_o.expired);

  for (genvar i = 0; i < Depth; i++) begin : g_expiry_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     expired[i] && !(push_i && wr_ptr[IndexW-1:0] == IndexW'(i)) |=> expired[i]);
  end

endmodule
