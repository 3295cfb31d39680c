module sch_jtp_sorter_cover
  import sch_jtp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sch_jtp_result_t result_o,
    input logic saturated_q
);

  localparam logic [JTP_MULT_W-1:0] MultFull = '1;
  localparam logic [JTP_TOTAL_W-1:0] TotalFull = '1;

  logic jet_mult_full;
  logic cluster_mult_full;

  always_comb begin
    jet_mult_full = 1'b0;
    cluster_mult_full = 1'b0;
    for (int t = 0; t < JTP_THRESHOLDS; t++) begin
      jet_mult_full |= result_o.jet_mult[t] == MultFull;
      cluster_mult_full |= result_o.cluster_mult[t] == MultFull;
    end
  end

  jet_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_o.valid && result_o.jet_overflow);
  cluster_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  result_o.valid && result_o.cluster_overflow);
  jet_multiplicity_at_seven :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_o.valid && jet_mult_full);
  cluster_multiplicity_at_seven :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_o.valid && cluster_mult_full);
  total_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  result_o.valid && saturated_q && result_o.total == TotalFull);

endmodule

bind sch_jtp_sorter sch_jtp_sorter_cover u_sorter_cover (.*);
