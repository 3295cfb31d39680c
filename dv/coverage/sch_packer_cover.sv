module sch_packer_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic drop,
    input logic credit_ok,
    input logic room_ok
);

  raw_dropped_on_credit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop && !credit_ok);
  raw_dropped_on_room :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop && credit_ok && !room_ok);

endmodule

bind sch_packer sch_packer_cover u_packer_cover (.*);
