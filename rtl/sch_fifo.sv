module sch_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input data_t data_i,
    output logic full_o,
    input logic pop_i,
    output data_t data_o,
    output logic empty_o,
    output logic [CountW-1:0] count_o
);

  localparam logic [PtrW-1:0] LastPtr = PtrW'(DEPTH - 1);

  data_t mem[DEPTH];
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [CountW-1:0] count;

  // storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem[wr_ptr] <= data_i;
    end
  end

  // pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr <= (wr_ptr == LastPtr) ? '0 : wr_ptr + 1'b1;
      end
      if (pop_i) begin
        rd_ptr <= (rd_ptr == LastPtr) ? '0 : rd_ptr + 1'b1;
      end
      if (push_i && !pop_i) begin
        count <= count + 1'b1;
      end else if (pop_i && !push_i) begin
        count <= count - 1'b1;
      end
    end
  end

  assign data_o  = mem[rd_ptr];
  assign empty_o = (count == '0);
  assign full_o  = (count == CountW'(DEPTH));
  assign count_o = count;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (empty_o || full_o) |-> wr_ptr == rd_ptr);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !full_o |-> count < CountW'(DEPTH));

endmodule
