module sch_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic stage;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage  <= 1'b0;
      rst_no <= 1'b0;
    end else begin
      stage  <= 1'b1;
      rst_no <= stage;
    end
  end

  // assertions
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni, 2));

endmodule
