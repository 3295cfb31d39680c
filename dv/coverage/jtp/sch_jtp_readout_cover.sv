module sch_jtp_readout_cover
  import sch_jtp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic take,
    input logic head_expired,
    input logic room_short,
    input logic abort,
    input logic record_reading,
    input logic tower_reading,
    input logic words_written,
    input logic record_refused,
    input logic tower_refused,
    input logic m_axis_tvalid_o,
    input logic m_axis_tready_i
);

  expired_at_take :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && head_expired);
  expired_during_record_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && record_reading);
  expired_during_tower_reads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && tower_reading);
  fragment_rewound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && words_written);
  head_waits_for_room :
  cover property (@(posedge clk_i) disable iff (!rst_ni) room_short);
  record_read_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_refused);
  tower_read_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tower_refused);
  output_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid_o && !m_axis_tready_i);

endmodule

bind sch_jtp_readout sch_jtp_readout_cover u_readout_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .take           (take),
    .head_expired   (head_i.expired),
    .room_short     (state == BuildIdle && head_valid_i && head_ready && !room),
    .abort          (abort),
    .record_reading (state == BuildHeader || state == BuildRecord),
    .tower_reading  (state == BuildWords || state == BuildTowers),
    .words_written  (wr_ptr != frag_start || wr_valid),
    .record_refused (record_req_o.valid && !record_grant_i),
    .tower_refused  (state == BuildTowers && !link_granted && !aged),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i)
);
