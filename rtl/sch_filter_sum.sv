module sch_filter_sum #(
    parameter int unsigned COUNT = 9,
    parameter int unsigned IN_W  = 28,
    parameter int unsigned OUT_W = 32
) (
    input logic clk_i,
    input logic [COUNT-1:0][IN_W-1:0] terms_i,
    output logic signed [OUT_W-1:0] sum_o
);

  localparam int unsigned Groups = (COUNT + 3) / 4;
  localparam int unsigned Padded = 4 * Groups;

  // the sum of COUNT signed terms never overflows at this width
  if (COUNT < 1 || COUNT > 16 || OUT_W < IN_W + $clog2(COUNT)) begin : g_size_check
    $error("sch_filter_sum: unsupported term count or output width");
  end

  logic signed [OUT_W-1:0] term[Padded];
  logic signed [OUT_W-1:0] group_sum[4];
  logic signed [OUT_W-1:0] group_q[4];

  // sign extension and padding
  for (genvar k = 0; k < Padded; k++) begin : g_term
    if (k < COUNT) begin : g_used
      assign term[k] = OUT_W'($signed(terms_i[k]));
    end else begin : g_pad
      assign term[k] = '0;
    end
  end

  // first two levels
  for (genvar g = 0; g < 4; g++) begin : g_group
    if (g < Groups) begin : g_used
      assign group_sum[g] = (term[4*g] + term[4*g+1]) + (term[4*g+2] + term[4*g+3]);
    end else begin : g_pad
      assign group_sum[g] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_sum;
  end

  // last two levels
  always_ff @(posedge clk_i) begin
    sum_o <= (group_q[0] + group_q[1]) + (group_q[2] + group_q[3]);
  end

endmodule
