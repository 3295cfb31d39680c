module sch_out_buffer
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    localparam int unsigned RecDepth = CFG.record_fifo_depth,
    localparam int unsigned RawDepth = CFG.raw_fifo_depth,
    localparam int unsigned RecAW = $clog2(RecDepth),
    localparam int unsigned RawAW = $clog2(RawDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // reservation at the grant
    input logic reserve_i,
    input logic [SCH_SEQ_W-1:0] reserve_seq_i,
    output logic [SCH_REC_AW:0] rec_free_o,
    output logic [SCH_REC_AW-1:0] rec_alloc_ptr_o,

    // packer writes
    input logic rec_we_i,
    input logic [RecAW-1:0] rec_waddr_i,
    input logic [SCH_AXI_W-1:0] rec_wdata_i,
    input logic commit_i,
    input logic raw_we_i,
    input logic [SCH_AXI_W-1:0] raw_wdata_i,
    output logic [SCH_RAW_AW:0] raw_free_o,

    // output reads
    output logic ready_o,
    output logic [SCH_SEQ_W-1:0] head_seq_o,
    input logic rec_re_i,
    input logic start_i,
    output logic [SCH_AXI_W-1:0] rec_rdata_o,
    input logic raw_re_i,
    output logic [SCH_AXI_W-1:0] raw_rdata_o
);

  localparam int unsigned FragWords = sch_fragment_rec_words(CFG);
  localparam int unsigned RawMaxWords = sch_raw_max_words(CFG);
  localparam logic [RecAW:0] FragStep = (RecAW + 1)'(FragWords);
  localparam int unsigned FragSlots = RecDepth / FragWords;
  localparam int unsigned SlotCountW = $clog2(FragSlots + 1);

  // pointers with a wrap bit
  logic [RecAW:0] alloc_ptr;
  logic [RecAW:0] commit_ptr;
  logic [RecAW:0] start_ptr;
  logic [RecAW:0] rec_rd_ptr;
  logic [RawAW:0] raw_wr_ptr;
  logic [RawAW:0] raw_rd_ptr;
  logic [RecAW:0] rec_used;
  logic [RawAW:0] raw_used;

  if (RecDepth != (1 << RecAW) || RawDepth != (1 << RawAW)) begin : g_depth_check
    $error("output buffer depths must be powers of two");
  end

  if (RecDepth < 4 * FragWords || RecDepth > (1 << SCH_REC_AW)) begin : g_rec_depth_check
    $error("record FIFO must hold four fragments and fit SCH_REC_AW");
  end

  if (RawDepth < 2 * RawMaxWords || RawDepth > (1 << SCH_RAW_AW)) begin : g_raw_depth_check
    $error("raw FIFO must hold two link events of raw data and fit SCH_RAW_AW");
  end

  // record fifo pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr  <= '0;
      commit_ptr <= '0;
      start_ptr  <= '0;
      rec_rd_ptr <= '0;
    end else begin
      if (reserve_i) begin
        alloc_ptr <= alloc_ptr + FragStep;
      end
      if (commit_i) begin
        commit_ptr <= commit_ptr + FragStep;
      end
      if (start_i) begin
        start_ptr <= start_ptr + FragStep;
      end
      if (rec_re_i) begin
        rec_rd_ptr <= rec_rd_ptr + 1'b1;
      end
    end
  end

  // raw fifo pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_wr_ptr <= '0;
      raw_rd_ptr <= '0;
    end else begin
      if (raw_we_i) begin
        raw_wr_ptr <= raw_wr_ptr + 1'b1;
      end
      if (raw_re_i) begin
        raw_rd_ptr <= raw_rd_ptr + 1'b1;
      end
    end
  end

  assign rec_used = alloc_ptr - rec_rd_ptr;
  assign raw_used = raw_wr_ptr - raw_rd_ptr;
  assign rec_free_o = (SCH_REC_AW + 1)'(RecDepth) - (SCH_REC_AW + 1)'(rec_used);
  assign rec_alloc_ptr_o = SCH_REC_AW'(alloc_ptr[RecAW-1:0]);
  assign raw_free_o = (SCH_RAW_AW + 1)'(RawDepth) - (SCH_RAW_AW + 1)'(raw_used);
  assign ready_o = (commit_ptr != start_ptr);

  // sequence of reserved fragments
  logic seq_full;
  logic seq_empty;
  logic [SlotCountW-1:0] seq_count;

  sch_fifo #(
      .data_t(logic [SCH_SEQ_W-1:0]),
      .DEPTH (FragSlots)
  ) u_seq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (reserve_i),
      .data_i (reserve_seq_i),
      .full_o (seq_full),
      .pop_i  (start_i),
      .data_o (head_seq_o),
      .empty_o(seq_empty),
      .count_o(seq_count)
  );

  sch_ram_1r1w #(
      .DEPTH(RecDepth),
      .WIDTH(SCH_AXI_W)
  ) u_rec_ram (
      .clk_i  (clk_i),
      .we_i   (rec_we_i),
      .waddr_i(rec_waddr_i),
      .wdata_i(rec_wdata_i),
      .re_i   (rec_re_i),
      .raddr_i(rec_rd_ptr[RecAW-1:0]),
      .rdata_o(rec_rdata_o)
  );

  sch_ram_1r1w #(
      .DEPTH(RawDepth),
      .WIDTH(SCH_AXI_W)
  ) u_raw_ram (
      .clk_i  (clk_i),
      .we_i   (raw_we_i),
      .waddr_i(raw_wr_ptr[RawAW-1:0]),
      .wdata_i(raw_wdata_i),
      .re_i   (raw_re_i),
      .raddr_i(raw_rd_ptr[RawAW-1:0]),
      .rdata_o(raw_rdata_o)
  );

  // assertions
  logic [RecAW-1:0] rec_wr_offset;
  logic [  RecAW:0] rec_open_words;
  logic [  RecAW:0] rec_closed_words;
  logic [  RecAW:0] rec_waiting_words;

  assign rec_wr_offset = rec_waddr_i - commit_ptr[RecAW-1:0];
  assign rec_waiting_words = alloc_ptr - start_ptr;
  assign rec_open_words = alloc_ptr - commit_ptr;
  assign rec_closed_words = commit_ptr - rec_rd_ptr;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_i |-> 32'(rec_used) + FragWords <= RecDepth);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_we_i |-> {1'b0, rec_wr_offset} < rec_open_words);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i |-> rec_we_i && rec_waddr_i == commit_ptr[RecAW-1:0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i |-> 32'(rec_open_words) >= FragWords);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_re_i |-> rec_closed_words != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> rec_re_i && ready_o && rec_rd_ptr == start_ptr);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> !seq_full);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |-> !seq_empty);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(rec_waiting_words) == FragWords * 32'(seq_count));
  assert property (@(posedge clk_i) disable iff (!rst_ni) raw_we_i |-> 32'(raw_used) < RawDepth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) raw_re_i |-> raw_used != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(rec_used) <= RecDepth && rec_closed_words <= rec_used && 32'(raw_used) <= RawDepth);

endmodule
