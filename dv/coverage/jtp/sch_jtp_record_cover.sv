module sch_jtp_record_cover
  import sch_jtp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sch_jtp_ring_req_t record_req_i,
    input logic write_q
);

  record_read_meets_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_req_i.valid && write_q);

endmodule

bind sch_jtp_record sch_jtp_record_cover u_record_cover (.*);
