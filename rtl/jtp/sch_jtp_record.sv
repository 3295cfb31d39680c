module sch_jtp_record
  import sch_jtp_pkg::*;
#(
    parameter sch_jtp_cfg_t CFG = JTP_CFG_DEFAULT,
    parameter type result_t = sch_jtp_result_t,
    parameter type close_t = sch_jtp_close_t,
    parameter type record_t = sch_jtp_record_t,
    parameter type written_t = sch_jtp_written_t,
    parameter type ring_req_t = sch_jtp_ring_req_t,
    parameter type events_t = sch_jtp_events_t
) (
    input logic clk_i,
    input logic rst_ni,

    input result_t result_i,
    input close_t  close_i,

    output logic rt_valid_o,
    output logic rt_first_o,
    output logic [JTP_AXI_W-1:0] rt_data_o,

    output written_t written_o,
    input ring_req_t record_req_i,
    output logic record_grant_o,
    output logic [JTP_RECORD_W-1:0] record_data_o,

    output events_t events_o
);

  localparam int unsigned WordW = $clog2(JTP_RECORD_WORDS);
  localparam logic [WordW-1:0] LastWord = WordW'(JTP_RECORD_WORDS - 1);

  // result of the last crossing, held for its close
  logic held_valid_q;
  result_t held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (result_i.valid) begin
      held_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_i.valid) begin
      held_q <= result_i;
    end
  end

  // record of the closing crossing
  record_t record;

  always_comb begin
    record = '0;
    record.summary.bcid = close_i.bcid;
    record.summary.valid = close_i.record_valid;
    record.summary.bank = close_i.bank;
    if (close_i.record_valid) begin
      record.summary.total = held_q.total;
      record.summary.jet_overflow = held_q.jet_overflow;
      record.summary.cluster_overflow = held_q.cluster_overflow;
      record.summary.jet_mult = held_q.jet_mult;
      record.summary.cluster_mult = held_q.cluster_mult;
      record.summary.zeroed_links = held_q.zeroed_links;
      record.summary.inactive_links = held_q.inactive_links;
      record.jets = held_q.jets;
      record.clusters = held_q.clusters;
    end
  end

  // record register, ring write and real-time words
  record_t record_q;
  logic write_q;
  logic [JTP_XING_W-1:0] write_crossing_q;
  logic rt_busy_q;
  logic [WordW-1:0] rt_word_q;
  logic rt_valid_q;
  logic rt_first_q;
  logic [JTP_AXI_W-1:0] rt_data_q;
  written_t written_q;

  always_ff @(posedge clk_i) begin
    if (close_i.valid) begin
      record_q <= record;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_crossing_q <= '0;
      written_q <= '0;
      rt_busy_q <= 1'b0;
      rt_word_q <= '0;
      rt_valid_q <= 1'b0;
      rt_first_q <= 1'b0;
      rt_data_q <= '0;
    end else begin
      write_q <= close_i.valid;
      if (close_i.valid) begin
        write_crossing_q <= close_i.crossing;
      end
      if (write_q) begin
        written_q.valid <= 1'b1;
        written_q.crossing <= write_crossing_q;
      end

      // word 0 leaves in the cycle after the close, the others from the record register
      if (close_i.valid && close_i.record_valid) begin
        rt_busy_q  <= 1'b1;
        rt_word_q  <= WordW'(1);
        rt_valid_q <= 1'b1;
        rt_first_q <= 1'b1;
        rt_data_q  <= record[JTP_AXI_W-1:0];
      end else if (rt_busy_q) begin
        rt_busy_q  <= rt_word_q != LastWord;
        rt_word_q  <= rt_word_q + 1'b1;
        rt_valid_q <= 1'b1;
        rt_first_q <= 1'b0;
        rt_data_q  <= record_q[rt_word_q*JTP_AXI_W+:JTP_AXI_W];
      end else begin
        rt_valid_q <= 1'b0;
        rt_first_q <= 1'b0;
        rt_data_q  <= '0;
      end
    end
  end

  assign rt_valid_o = rt_valid_q;
  assign rt_first_o = rt_first_q;
  assign rt_data_o  = rt_data_q;
  assign written_o  = written_q;

  // record ring, the write of a crossing ahead of readout reads
  logic ram_enable;
  logic [JTP_RING_AW-1:0] ram_addr;

  assign record_grant_o = record_req_i.valid && !write_q;
  assign ram_enable = write_q || record_req_i.valid;
  assign ram_addr = write_q ? write_crossing_q[JTP_RING_AW-1:0] : record_req_i.slot;

  sch_ram_1p #(
      .DEPTH(JTP_RING_DEPTH),
      .WIDTH(JTP_RECORD_W)
  ) u_ring (
      .clk_i  (clk_i),
      .en_i   (ram_enable),
      .we_i   (write_q),
      .addr_i (ram_addr),
      .wdata_i(record_q),
      .rdata_o(record_data_o)
  );

  // counter events
  always_comb begin
    events_o = '0;
    events_o.processed = write_q;
    events_o.invalid = write_q && !record_q.summary.valid;
    events_o.jet_overflow = write_q && record_q.summary.valid && record_q.summary.jet_overflow;
    events_o.cluster_overflow = write_q && record_q.summary.valid &&
        record_q.summary.cluster_overflow;
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   close_i.valid && close_i.record_valid |-> held_valid_q && held_q.valid &&
                   held_q.crossing == close_i.crossing && held_q.bank == close_i.bank);
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i.valid |-> !rt_busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i.valid |-> !write_q);
  for (genvar s = CFG.top_k; s < JTP_MAX_TOP_K; s++) begin : g_slot_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     result_i.valid |-> result_i.jets[s] == '0 && result_i.clusters[s] == '0);
  end

endmodule
