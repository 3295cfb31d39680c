module sch_fifo_dut_formal
  import sch_formal_pkg::*;
#(
    localparam int unsigned Fifos  = SCH_FORMAL_FIFOS,
    localparam int unsigned CountW = SCH_FORMAL_FIFO_COUNT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Fifos-1:0] push_i,
    input sch_formal_word_t [Fifos-1:0] data_i,
    output logic [Fifos-1:0] full_o,
    input logic [Fifos-1:0] pop_i,
    output sch_formal_word_t [Fifos-1:0] data_o,
    output logic [Fifos-1:0] empty_o,
    output logic [Fifos-1:0][CountW-1:0] count_o,
    output logic [Fifos-1:0][CountW-1:0] rd_ptr_o,
    output logic [Fifos-1:0][CountW-1:0] wr_ptr_o,
    output sch_formal_word_t [Fifos-1:0][SCH_FORMAL_FIFO_MAX_DEPTH-1:0] mem_o
);

  for (genvar i = 0; i < Fifos; i++) begin : g_fifo
    localparam int unsigned Depth = SCH_FORMAL_FIFO_DEPTH[i];

    logic [$clog2(Depth+1)-1:0] count;

    sch_fifo #(
        .data_t(sch_formal_word_t),
        .DEPTH (Depth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push_i[i]),
        .data_i (data_i[i]),
        .full_o (full_o[i]),
        .pop_i  (pop_i[i]),
        .data_o (data_o[i]),
        .empty_o(empty_o[i]),
        .count_o(count)
    );

    assign count_o[i]  = CountW'(count);

    // internal state for the proof
    assign rd_ptr_o[i] = CountW'(u_fifo.rd_ptr);
    assign wr_ptr_o[i] = CountW'(u_fifo.wr_ptr);

    for (genvar j = 0; j < SCH_FORMAL_FIFO_MAX_DEPTH; j++) begin : g_word
      if (j < Depth) begin : g_used
        assign mem_o[i][j] = u_fifo.mem[j];
      end else begin : g_unused
        assign mem_o[i][j] = '0;
      end
    end
  end

endmodule
