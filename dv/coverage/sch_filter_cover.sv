module sch_filter_cover
  import sch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic result_valid_o,
    input sch_result_t result_o
);

  negative_amplitude :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  result_valid_o && result_o.record.flags.phase_invalid &&
                  result_o.record.energy < 0);
  amplitude_below_minimum :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  result_valid_o && result_o.record.flags.phase_invalid &&
                  result_o.record.energy > 0);
  full_scale_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  result_valid_o && result_o.record.flags.sample_high);

endmodule

bind sch_filter_pipe sch_filter_cover u_filter_cover (.*);
