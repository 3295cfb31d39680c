module sch_jtp_random_formal;

  import sch_jtp_pkg::*;
  import sch_jtp_formal_pkg::*;

  localparam int unsigned StimW = 256;
  localparam int unsigned ResetOdds = 4096;
  localparam int unsigned FirstOdds = 8;
  localparam int unsigned StrobeOdds = 64;
  localparam int unsigned DisableOdds = 512;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [StimW-1:0] stim;
  logic first;
  logic strobe;
  logic enable;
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

  // checks that fired, counted across resets
  int unsigned merge_hits = 0;
  int unsigned queue_hits = 0;
  int unsigned expired_hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      merge_hits <= merge_hits + 32'(&u_merge.list_valid &&
                                     32'(u_merge.seen_count) > JTP_FORMAL_MERGE_DEPTH);
      queue_hits <= queue_hits + 32'(u_accept_queue.tracked_pop);
      expired_hits <= expired_hits + 32'(u_accept_queue.tracked_pop &&
                                         u_accept_queue.head.expired &&
                                         !u_accept_queue.tracked_expired_at_push);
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
      if (merge_hits == 0 || queue_hits == 0 || expired_hits == 0) begin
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
