module sch_output_cover
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    localparam int unsigned Links = CFG.links
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Links-1:0][SCH_REC_AW:0] rec_free_o,
    input logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    input logic m_axis_tlast_o
);

  localparam logic [SCH_REC_AW:0] FragmentWords = (SCH_REC_AW + 1)'(sch_fragment_rec_words(CFG));

  logic record_room_short;

  always_comb begin
    record_room_short = 1'b0;
    for (int l = 0; l < Links; l++) begin
      record_room_short = record_room_short || rec_free_o[l] < FragmentWords;
    end
  end

  record_buffer_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_room_short);
  output_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid_o && !m_axis_tready_i);
  packets_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o ##1 m_axis_tvalid_o);

endmodule

bind sch_out_arbiter sch_output_cover #(.CFG(CFG)) u_output_cover (.*);
