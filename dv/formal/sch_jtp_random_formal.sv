module sch_jtp_random_formal;

  import sch_jtp_pkg::*;
  import sch_jtp_formal_pkg::*;

  localparam int unsigned StimW = 256;
  localparam int unsigned ResetOdds = 4096;
  localparam int unsigned FirstOdds = 8;
  localparam int unsigned StrobeOdds = 64;
  localparam int unsigned DisableOdds = 512;
  localparam int unsigned ReadoutStrobeOdds = 4;
  localparam int unsigned OldOdds = 16;
  localparam int unsigned ExpireOdds = 256;
  localparam int unsigned ReadoutLinks = JTP_FORMAL_READOUT_CFG.links;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [StimW-1:0] stim;
  logic first;
  logic strobe;
  logic enable;
  logic [2*StimW-1:0] readout_stim;
  logic readout_strobe;
  logic [9:0] age;
  logic expire;
  logic [JTP_RECORD_W-1:0] record_data;
  int unsigned cycles;
  int unsigned cycle = 0;

  always #1 clk = !clk;

  sch_jtp_merge_formal u_merge (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (stim[0]),
      .first_i     (first),
      .item_valid_i(stim[4:1]),
      .key_i       (stim[20:5]),
      .data_i      (stim[28:21])
  );

  sch_jtp_accept_queue_formal u_accept_queue (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .accept_i         (stim[32]),
      .entry_i          (stim[160+:$bits(sch_jtp_accept_t)]),
      .strobe_i         (strobe),
      .opened_crossing_i(stim[79:64]),
      .enable_i         (enable),
      .started_i        (stim[80] || stim[81]),
      .last_started_i   (stim[97:82]),
      .pop_i            (stim[98]),
      .track_i          (stim[99])
  );

  sch_jtp_readout_formal u_readout (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .strobe_i      (readout_strobe),
      .load_i        (readout_stim[0]),
      .entry_i       (readout_stim[64+:$bits(sch_jtp_accept_t)]),
      .age_i         (age),
      .expire_i      (expire),
      .write_step_i  (readout_stim[1]),
      .record_grant_i(readout_stim[2]),
      .record_data_i (record_data),
      .ring_grant_i  (readout_stim[4:3]),
      .ring_row_i    (readout_stim[StimW+:ReadoutLinks*$bits(sch_jtp_row_t)]),
      .tready_i      (readout_stim[5] || readout_stim[6]),
      .track_take_i  (readout_stim[7]),
      .track_word_i  (readout_stim[8])
  );

  // checks that fired, counted across resets
  int unsigned merge_hits = 0;
  int unsigned queue_hits = 0;
  int unsigned expired_hits = 0;
  int unsigned packet_hits = 0;
  int unsigned abort_hits = 0;
  int unsigned word_hits = 0;
  int unsigned refused_hits = 0;
  int unsigned wrap_hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      merge_hits <= merge_hits + 32'(&u_merge.list_valid &&
                                     32'(u_merge.seen_count) > JTP_FORMAL_MERGE_DEPTH);
      queue_hits <= queue_hits + 32'(u_accept_queue.tracked_pop);
      expired_hits <= expired_hits + 32'(u_accept_queue.tracked_pop &&
                                         u_accept_queue.head.expired &&
                                         !u_accept_queue.tracked_expired_at_push);
      packet_hits <= packet_hits + 32'(u_readout.tracked_header);
      abort_hits <= abort_hits + 32'(u_readout.tracked_header &&
                                     u_readout.out_header.flags.expired &&
                                     !u_readout.tracked_entry.expired);
      word_hits <= word_hits + 32'(u_readout.tracked_sent);
      refused_hits <= refused_hits + 32'(u_readout.head_valid && !u_readout.head_pop &&
                                         u_readout.u_dut.u_readout.state == 0 &&
                                         u_readout.u_dut.u_readout.head_ready);
      wrap_hits <= wrap_hits + 32'(u_readout.tracked_sent && u_readout.tracked_addr == '0);
    end
  end

  // Random inputs and resets change away from the rising edge. First groups, strobes and a clear
  // enable are made rare, so lists fill and most entries leave unexpired.
  always @(negedge clk) begin
    for (int i = 0; i < StimW / 32; i++) begin
      stim[i*32+:32] <= $urandom;
    end
    first  <= $urandom_range(FirstOdds - 1) == 0;
    strobe <= $urandom_range(StrobeOdds - 1) == 0;
    enable <= $urandom_range(DisableOdds - 1) != 0;
    for (int i = 0; i < 2 * StimW / 32; i++) begin
      readout_stim[i*32+:32] <= $urandom;
    end
    for (int i = 0; i < JTP_RECORD_W / 32; i++) begin
      record_data[i*32+:32] <= $urandom;
    end
    readout_strobe <= $urandom_range(ReadoutStrobeOdds - 1) == 0;
    expire <= $urandom_range(ExpireOdds - 1) == 0;
    if ($urandom_range(OldOdds - 1) == 0) begin
      age <= 10'($urandom_range(JTP_EXPIRE_AGE + 1, JTP_EXPIRE_AGE - 6));
    end else begin
      age <= 10'($urandom_range(31));
    end
    if (cycle < 4) begin
      rst_n <= 1'b0;
    end else if ($urandom_range(ResetOdds - 1) == 0) begin
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
    cycle <= cycle + 1;
    if (cycle == cycles) begin
      $display("merge cycles with a full list of the largest keys %0d", merge_hits);
      $display("accept queue tracked entries %0d, expired while queued %0d", queue_hits,
               expired_hits);
      $display("readout tracked packets %0d, aborted %0d, tracked words %0d", packet_hits,
               abort_hits, word_hits);
      $display("readout takes refused for room %0d, tracked words after a pointer wrap %0d",
               refused_hits, wrap_hits);
      if (merge_hits == 0 || queue_hits == 0 || expired_hits == 0 || packet_hits == 0 ||
          abort_hits == 0 || word_hits == 0 || refused_hits == 0 || wrap_hits == 0) begin
        $fatal(1, "a tracked check never fired");
      end
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 200000;
    end
  end

endmodule
