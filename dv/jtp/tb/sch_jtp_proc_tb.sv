module sch_jtp_proc_tb
  import sch_jtp_pkg::*;
#(
    parameter int LINKS = 16,
    parameter int TOP_K = 6,
    localparam sch_jtp_cfg_t Cfg = '{links: LINKS, top_k: TOP_K, out_fifo_depth: 64},
    localparam int unsigned RowW = $bits(sch_jtp_row_t),
    localparam int unsigned TableW = $bits(sch_jtp_tower_table_t),
    localparam int unsigned BankW = $bits(sch_jtp_bank_t),
    localparam int unsigned EventsW = $bits(sch_jtp_events_t)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic sched_valid_i,
    input logic sched_first_i,
    input logic sched_last_i,
    input logic [JTP_PAIR_W-1:0] sched_pair_i,
    input logic [JTP_XING_W-1:0] sched_crossing_i,
    input logic sched_bank_i,

    input logic [LINKS-1:0][RowW-1:0] rows_i,
    input logic [LINKS-1:0] link_enabled_i,
    input logic [LINKS-1:0] link_quarantined_i,
    input logic [LINKS-1:0] link_joining_i,
    input logic [1:0][TableW-1:0] tables_i,
    input logic [1:0][BankW-1:0] banks_i,

    input logic close_valid_i,
    input logic close_record_valid_i,
    input logic [JTP_XING_W-1:0] close_crossing_i,
    input logic [JTP_BCID_W-1:0] close_bcid_i,
    input logic close_bank_i,

    input logic record_req_valid_i,
    input logic [JTP_RING_AW-1:0] record_req_slot_i,
    output logic record_grant_o,
    output logic [JTP_RECORD_W-1:0] record_data_o,

    output logic rt_valid_o,
    output logic rt_first_o,
    output logic [JTP_AXI_W-1:0] rt_data_o,
    output logic written_valid_o,
    output logic [JTP_XING_W-1:0] written_crossing_o,
    output logic [EventsW-1:0] events_o
);

  // hold the units in reset until the first falling clock edge, because Verilator can see a
  // rising edge in its first evaluation while the reset input still holds a random value
  logic hold;

  initial hold = 1'b1;

  always @(negedge clk_i) hold <= 1'b0;

  logic rst_n;
  sch_jtp_sched_t sched;
  sch_jtp_row_t [LINKS-1:0] rows;
  sch_jtp_link_state_t [LINKS-1:0] link_state;
  sch_jtp_tower_table_t [1:0] tables;
  sch_jtp_bank_t [1:0] banks;
  sch_jtp_close_t close;
  sch_jtp_ring_req_t record_req;
  sch_jtp_columns_t columns;
  sch_jtp_candidates_t candidates;
  sch_jtp_result_t result;
  sch_jtp_written_t written;
  sch_jtp_events_t events;

  assign rst_n = rst_ni && !hold;

  always_comb begin
    sched = '0;
    sched.valid = sched_valid_i;
    sched.first = sched_first_i;
    sched.last = sched_last_i;
    sched.pair = sched_pair_i;
    sched.crossing = sched_crossing_i;
    sched.bank = sched_bank_i;
    for (int l = 0; l < LINKS; l++) begin
      rows[l] = rows_i[l];
      link_state[l] = '0;
      link_state[l].enabled = link_enabled_i[l];
      link_state[l].quarantined = link_quarantined_i[l];
      link_state[l].joining = link_joining_i[l];
    end
    for (int b = 0; b < 2; b++) begin
      tables[b] = tables_i[b];
      banks[b]  = banks_i[b];
    end
    close.valid = close_valid_i;
    close.record_valid = close_record_valid_i;
    close.crossing = close_crossing_i;
    close.bcid = close_bcid_i;
    close.bank = close_bank_i;
    record_req.valid = record_req_valid_i;
    record_req.slot = record_req_slot_i;
  end

  sch_jtp_tower_prep #(
      .CFG(Cfg)
  ) u_prep (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .sched_i     (sched),
      .rows_i      (rows),
      .link_state_i(link_state),
      .tables_i    (tables),
      .columns_o   (columns)
  );

  sch_jtp_window #(
      .CFG(Cfg)
  ) u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .columns_i   (columns),
      .banks_i     (banks),
      .candidates_o(candidates)
  );

  sch_jtp_sorter #(
      .CFG(Cfg)
  ) u_sorter (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .candidates_i(candidates),
      .banks_i     (banks),
      .result_o    (result)
  );

  sch_jtp_record #(
      .CFG(Cfg)
  ) u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .result_i      (result),
      .close_i       (close),
      .rt_valid_o    (rt_valid_o),
      .rt_first_o    (rt_first_o),
      .rt_data_o     (rt_data_o),
      .written_o     (written),
      .record_req_i  (record_req),
      .record_grant_o(record_grant_o),
      .record_data_o (record_data_o),
      .events_o      (events)
  );

  assign written_valid_o = written.valid;
  assign written_crossing_o = written.crossing;
  assign events_o = events;

endmodule
