module sch_fifo_formal
  import sch_formal_pkg::*;
#(
    localparam int unsigned Fifos  = SCH_FORMAL_FIFOS,
    localparam int unsigned CountW = SCH_FORMAL_FIFO_COUNT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Fifos-1:0] push_request_i,
    input logic [Fifos-1:0] pop_request_i,
    input sch_formal_word_t [Fifos-1:0] data_i,
    input logic [Fifos-1:0] track_i
);

  logic [Fifos-1:0] push;
  logic [Fifos-1:0] pop;
  logic [Fifos-1:0] full;
  logic [Fifos-1:0] empty;
  sch_formal_word_t [Fifos-1:0] data;
  logic [Fifos-1:0][CountW-1:0] count;
  logic [Fifos-1:0][CountW-1:0] rd_ptr;
  logic [Fifos-1:0][CountW-1:0] wr_ptr;
  sch_formal_word_t [Fifos-1:0][SCH_FORMAL_FIFO_MAX_DEPTH-1:0] mem;

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // legal traffic
  assign push = push_request_i & ~full;
  assign pop  = pop_request_i & ~empty;

  sch_fifo_dut_formal u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop),
      .data_o (data),
      .empty_o(empty),
      .count_o (count),
      .rd_ptr_o(rd_ptr),
      .wr_ptr_o(wr_ptr),
      .mem_o   (mem)
  );

  for (genvar i = 0; i < Fifos; i++) begin : g_fifo
    localparam logic [CountW-1:0] Depth = CountW'(SCH_FORMAL_FIFO_DEPTH[i]);

    // reference level
    logic [CountW-1:0] level;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level <= '0;
      end else begin
        level <= level + CountW'(push[i]) - CountW'(pop[i]);
      end
    end

    // One pushed word is followed to the output. It must leave on the pop that finds no older
    // word ahead of it, which fails if any word is lost, duplicated or reordered.
    logic tracking;
    sch_formal_word_t tracked;
    logic [CountW-1:0] ahead;
    logic tracked_pop;

    assign tracked_pop = tracking && pop[i] && ahead == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tracking <= 1'b0;
        tracked  <= '0;
        ahead    <= '0;
      end else if (!tracking && push[i] && track_i[i]) begin
        tracking <= 1'b1;
        tracked  <= data_i[i];
        ahead    <= level - CountW'(pop[i]);
      end else if (tracked_pop) begin
        tracking <= 1'b0;
      end else if (tracking && pop[i]) begin
        ahead <= ahead - 1'b1;
      end
    end

    // level
    assert property (@(posedge clk_i) disable iff (!rst_ni) level <= Depth);
    assert property (@(posedge clk_i) disable iff (!rst_ni) count[i] == level);
    assert property (@(posedge clk_i) disable iff (!rst_ni) full[i] == (level == Depth));
    assert property (@(posedge clk_i) disable iff (!rst_ni) empty[i] == (level == '0));

    // order, loss and duplication
    assert property (@(posedge clk_i) disable iff (!rst_ni) !tracking || ahead < level);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !tracked_pop || data[i] == tracked);

    // internal lemmas that make the proof inductive
    logic [  CountW:0] level_end;
    logic [  CountW:0] tracked_end;
    logic [CountW-1:0] tracked_slot;

    assign level_end = (CountW + 1)'(rd_ptr[i]) + (CountW + 1)'(level);
    assign tracked_end = (CountW + 1)'(rd_ptr[i]) + (CountW + 1)'(ahead);
    assign tracked_slot = (tracked_end >= (CountW + 1)'(Depth)) ?
        CountW'(tracked_end - (CountW + 1)'(Depth)) : CountW'(tracked_end);

    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_ptr[i] < Depth && wr_ptr[i] < Depth);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (CountW + 1)'(wr_ptr[i]) == level_end ||
                     (CountW + 1)'(wr_ptr[i]) + (CountW + 1)'(Depth) == level_end);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !tracking || mem[i][tracked_slot] == tracked);

    // reachability
    cover property (@(posedge clk_i) disable iff (!rst_ni) tracked_pop && level == Depth);
  end

endmodule
