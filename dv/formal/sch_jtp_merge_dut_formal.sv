module sch_jtp_merge_dut_formal
  import sch_jtp_formal_pkg::*;
#(
    localparam int unsigned Depth = JTP_FORMAL_MERGE_DEPTH,
    localparam int unsigned KeyW  = JTP_FORMAL_MERGE_KEY_W,
    localparam int unsigned DataW = JTP_FORMAL_MERGE_DATA_W,
    localparam int unsigned New   = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic first_i,
    input logic [New-1:0] item_valid_i,
    input logic [New-1:0][KeyW-1:0] key_i,
    input logic [New-1:0][DataW-1:0] data_i,
    output logic [Depth-1:0] list_valid_o,
    output logic [Depth-1:0][KeyW-1:0] list_key_o,
    output logic [Depth-1:0][DataW-1:0] list_data_o,
    output logic merge_first_o
);

  sch_jtp_merge #(
      .DEPTH (Depth),
      .KEY_W (KeyW),
      .DATA_W(DataW)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .first_i     (first_i),
      .item_valid_i(item_valid_i),
      .key_i       (key_i),
      .data_i      (data_i),
      .list_valid_o(list_valid_o),
      .list_key_o  (list_key_o),
      .list_data_o (list_data_o)
  );

  // internal state for the proof
  assign merge_first_o = u_merge.valid_2q && u_merge.first_2q;

endmodule
