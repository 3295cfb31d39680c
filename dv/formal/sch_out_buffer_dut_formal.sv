module sch_out_buffer_dut_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam sch_cfg_t Cfg = SCH_FORMAL_BUFFER_CFG,
    localparam int unsigned RecDepth = Cfg.record_fifo_depth,
    localparam int unsigned RawDepth = Cfg.raw_fifo_depth,
    localparam int unsigned RecAW = $clog2(RecDepth),
    localparam int unsigned RawAW = $clog2(RawDepth),
    localparam int unsigned Slots = RecDepth / sch_fragment_rec_words(Cfg),
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned SlotCountW = $clog2(Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_i,
    input logic [SCH_SEQ_W-1:0] reserve_seq_i,
    output logic [SCH_REC_AW:0] rec_free_o,
    output logic [SCH_REC_AW-1:0] rec_alloc_ptr_o,
    input logic rec_we_i,
    input logic [RecAW-1:0] rec_waddr_i,
    input logic [SCH_AXI_W-1:0] rec_wdata_i,
    input logic commit_i,
    input logic raw_we_i,
    input logic [SCH_AXI_W-1:0] raw_wdata_i,
    output logic [SCH_RAW_AW:0] raw_free_o,
    output logic ready_o,
    output logic [SCH_SEQ_W-1:0] head_seq_o,
    input logic rec_re_i,
    input logic start_i,
    output logic [SCH_AXI_W-1:0] rec_rdata_o,
    input logic raw_re_i,
    output logic [SCH_AXI_W-1:0] raw_rdata_o,
    output logic [RecAW:0] alloc_ptr_o,
    output logic [RecAW:0] commit_ptr_o,
    output logic [RecAW:0] start_ptr_o,
    output logic [RecAW:0] rec_rd_ptr_o,
    output logic [RawAW:0] raw_wr_ptr_o,
    output logic [RawAW:0] raw_rd_ptr_o,
    output logic [RecDepth-1:0][SCH_AXI_W-1:0] rec_mem_o,
    output logic [RawDepth-1:0][SCH_AXI_W-1:0] raw_mem_o,
    output logic [Slots-1:0][SCH_SEQ_W-1:0] seq_mem_o,
    output logic [SlotW-1:0] seq_rd_ptr_o,
    output logic [SlotW-1:0] seq_wr_ptr_o,
    output logic [SlotCountW-1:0] seq_count_o
);

  sch_out_buffer #(
      .CFG(Cfg)
  ) u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_i      (reserve_i),
      .reserve_seq_i  (reserve_seq_i),
      .rec_free_o     (rec_free_o),
      .rec_alloc_ptr_o(rec_alloc_ptr_o),
      .rec_we_i       (rec_we_i),
      .rec_waddr_i    (rec_waddr_i),
      .rec_wdata_i    (rec_wdata_i),
      .commit_i       (commit_i),
      .raw_we_i       (raw_we_i),
      .raw_wdata_i    (raw_wdata_i),
      .raw_free_o     (raw_free_o),
      .ready_o        (ready_o),
      .head_seq_o     (head_seq_o),
      .rec_re_i       (rec_re_i),
      .start_i        (start_i),
      .rec_rdata_o    (rec_rdata_o),
      .raw_re_i       (raw_re_i),
      .raw_rdata_o    (raw_rdata_o)
  );

  // internal state for the proof
  assign alloc_ptr_o  = u_buffer.alloc_ptr;
  assign commit_ptr_o = u_buffer.commit_ptr;
  assign start_ptr_o  = u_buffer.start_ptr;
  assign rec_rd_ptr_o = u_buffer.rec_rd_ptr;
  assign raw_wr_ptr_o = u_buffer.raw_wr_ptr;
  assign raw_rd_ptr_o = u_buffer.raw_rd_ptr;
  assign seq_rd_ptr_o = u_buffer.u_seq.rd_ptr;
  assign seq_wr_ptr_o = u_buffer.u_seq.wr_ptr;
  assign seq_count_o  = u_buffer.u_seq.count;

  for (genvar i = 0; i < RecDepth; i++) begin : g_rec_word
    assign rec_mem_o[i] = u_buffer.u_rec_ram.g_flops.mem[i];
  end

  for (genvar i = 0; i < RawDepth; i++) begin : g_raw_word
    assign raw_mem_o[i] = u_buffer.u_raw_ram.g_flops.mem[i];
  end

  for (genvar i = 0; i < Slots; i++) begin : g_seq
    assign seq_mem_o[i] = u_buffer.u_seq.mem[i];
  end

endmodule
