module sch_jtp_prep_cover
  import sch_jtp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sch_jtp_columns_t columns_o
);

  saturated_tower :
  cover property (@(posedge clk_i) disable iff (!rst_ni) columns_o.valid && |columns_o.saturated);
  link_zeroed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  columns_o.valid && columns_o.last && |columns_o.zeroed_links);

endmodule

bind sch_jtp_tower_prep sch_jtp_prep_cover u_prep_cover (.*);
