module sch_gl_fakeregfile #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input logic wclk,
    input logic wen_in,
    input logic [AddrW-1:0] waddr_in,
    input logic [WIDTH-1:0] wdata_in,
    input logic [WIDTH-1:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [AddrW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // write
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
      $display("%m: unknown write control at %0t (wen %b, waddr %h)", $time, wen_in, waddr_in);
    end
  end

  // The output is undefined between reads and on a read of the word being written, so the model
  // drives x there. The write port is sampled on the read edge, which holds while both ports share
  // one clock.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx && !(wen_in !== 1'b0 && waddr_in === raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
