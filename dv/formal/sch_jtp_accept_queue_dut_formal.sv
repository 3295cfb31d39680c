module sch_jtp_accept_queue_dut_formal
  import sch_jtp_pkg::*;
  import sch_jtp_formal_pkg::*;
#(
    localparam type accept_t = sch_jtp_accept_t,
    localparam int unsigned Depth = JTP_ACCEPT_DEPTH,
    localparam int unsigned PtrW = $clog2(Depth) + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_i,
    input logic push_i,
    input accept_t push_entry_i,
    input logic strobe_i,
    input logic [JTP_XING_W-1:0] opened_crossing_i,
    input logic enable_i,
    input logic started_i,
    input logic [JTP_XING_W-1:0] last_started_i,
    output logic head_valid_o,
    output accept_t head_o,
    input logic pop_i,
    output logic [JTP_QCOUNT_W-1:0] level_o,
    output logic full_o,
    output logic [PtrW-1:0] wr_ptr_o,
    output logic [PtrW-1:0] rd_ptr_o,
    output accept_t [Depth-1:0] entry_o,
    output logic [Depth-1:0] expired_o
);

  sch_jtp_accept_queue #(
      .accept_t(accept_t)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reserve_i        (reserve_i),
      .push_i           (push_i),
      .push_entry_i     (push_entry_i),
      .strobe_i         (strobe_i),
      .opened_crossing_i(opened_crossing_i),
      .enable_i         (enable_i),
      .started_i        (started_i),
      .last_started_i   (last_started_i),
      .head_valid_o     (head_valid_o),
      .head_o           (head_o),
      .pop_i            (pop_i),
      .level_o          (level_o),
      .full_o           (full_o)
  );

  // internal state for the proof
  assign wr_ptr_o  = u_queue.wr_ptr;
  assign rd_ptr_o  = u_queue.rd_ptr;
  assign entry_o   = u_queue.entry;
  assign expired_o = u_queue.expired;

endmodule
