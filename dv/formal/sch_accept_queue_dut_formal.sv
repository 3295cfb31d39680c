module sch_accept_queue_dut_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned Links  = SCH_FORMAL_CFG.links,
    localparam int unsigned LevelW = $clog2(SCH_ACCEPT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_i,
    input logic push_i,
    input sch_accept_t push_entry_i,
    input logic [SCH_XING_W-1:0] xing_i,
    input logic [Links-1:0][SCH_QPTR_W-1:0] builder_ptr_i,
    output sch_accept_t [SCH_ACCEPT_DEPTH-1:0] entry_o,
    output logic [SCH_ACCEPT_DEPTH-1:0] expired_o,
    output logic [SCH_QPTR_W-1:0] head_o,
    output logic [SCH_QPTR_W-1:0] tail_o,
    output logic [LevelW-1:0] level_o,
    output logic full_o
);

  // irregular strobes are left out of the proof
  sch_accept_queue #(
      .CFG(SCH_FORMAL_CFG)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reserve_i    (reserve_i),
      .push_i       (push_i),
      .push_entry_i (push_entry_i),
      .xing_i       (xing_i),
      .strike_i     (1'b0),
      .strike_xing_i('0),
      .builder_ptr_i(builder_ptr_i),
      .entry_o      (entry_o),
      .expired_o    (expired_o),
      .split_o      (),
      .head_o       (head_o),
      .level_o      (level_o),
      .level_next_o (),
      .full_o       (full_o)
  );

  // internal state for the proof
  assign tail_o = u_queue.tail;

endmodule
