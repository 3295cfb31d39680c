module sch_gl_fakeram #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [AddrW-1:0] addr_in,
    input logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The output is undefined after a write or an idle cycle, so the model drives x there to catch a
  // caller that relies on it. An unknown enable or address on a possible write spoils every word.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? 'x : mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
      rd_out <= 'x;
      $display("%m: unknown control at %0t (ce %b, we %b, addr %h)", $time, ce_in, we_in, addr_in);
    end
  end

endmodule
