module sch_random_formal;

  import sch_pkg::*;

  localparam int unsigned StimW = 256;
  localparam int unsigned ResetOdds = 4096;
  localparam int unsigned ExpireOdds = 4096;
  localparam int unsigned LostOdds = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [StimW-1:0] stim;
  logic [SCH_ACCEPT_DEPTH-1:0] expire;
  logic lost;
  int unsigned cycles;
  int unsigned cycle = 0;

  always #1 clk = !clk;

  sch_fifo_formal u_fifo (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_request_i(stim[2:0]),
      .pop_request_i (stim[5:3]),
      .data_i        (stim[29:6]),
      .track_i       (stim[32:30])
  );

  sch_accept_queue_formal u_accept_queue (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .accept_i(stim[40]),
      .tag_i   (stim[44:41]),
      .step_i  (stim[48:45]),
      .track_i (stim[49])
  );

  sch_scheduler_formal u_scheduler (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .event_i (stim[67:64]),
      .pop_i   (stim[71:68]),
      .active_i(stim[75:72]),
      .weight_i(stim[91:76]),
      .read_i  (stim[95:92]),
      .ready_i (stim[97:96]),
      .done_i  (stim[99:98])
  );

  sch_out_buffer_formal u_out_buffer (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .reserve_i  (stim[128]),
      .write_i    (stim[129]),
      .offset_i   (stim[190:185]),
      .commit_i   (stim[135]),
      .data_i     (stim[143:136]),
      .read_i     (stim[144]),
      .raw_write_i(stim[145]),
      .raw_data_i (stim[153:146]),
      .raw_read_i (stim[154]),
      .track_i    (stim[155]),
      .raw_track_i(stim[156]),
      .seq_i      (stim[183:177]),
      .seq_track_i(stim[184])
  );

  sch_out_arbiter_formal u_out_arbiter (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .reserve_i     (stim[192]),
      .reserve_link_i(stim[194:193]),
      .next_accept_i (stim[195]),
      .commit_i      (stim[196]),
      .commit_link_i (stim[198:197]),
      .tready_i      (stim[201])
  );

  sch_event_builder_formal u_event_builder (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .push_i   (stim[160]),
      .live_i   (stim[161] || stim[162]),
      .lost_i   (lost),
      .offset_i (stim[166:163]),
      .expire_i (expire),
      .advance_i(stim[167]),
      .grant_i  (stim[168] || stim[169]),
      .take_i   (stim[170])
  );

  // checks that fired, counted across resets
  int unsigned fifo_hits[3] = '{0, 0, 0};
  int unsigned queue_hits = 0;
  int unsigned grant_hits = 0;
  int unsigned longest_wait = 0;
  int unsigned buffer_hits = 0;
  int unsigned raw_hits = 0;
  int unsigned seq_hits = 0;
  int unsigned pick_hits = 0;
  int unsigned take_hits = 0;
  int unsigned lost_hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      fifo_hits[0] <= fifo_hits[0] + 32'(u_fifo.g_fifo[0].tracked_pop);
      fifo_hits[1] <= fifo_hits[1] + 32'(u_fifo.g_fifo[1].tracked_pop);
      fifo_hits[2] <= fifo_hits[2] + 32'(u_fifo.g_fifo[2].tracked_pop);
      queue_hits   <= queue_hits + 32'(u_accept_queue.tracking && &u_accept_queue.passed);
      grant_hits   <= grant_hits + 32'(u_scheduler.reserve_valid);
      if (32'(u_scheduler.others_q[0]) > longest_wait) begin
        longest_wait <= 32'(u_scheduler.others_q[0]);
      end
      buffer_hits <= buffer_hits + 32'(u_out_buffer.checking);
      raw_hits <= raw_hits + 32'(u_out_buffer.raw_checking);
      seq_hits <= seq_hits + 32'(u_out_buffer.seq_tracked_start);
      pick_hits <= pick_hits + 32'(u_out_arbiter.advance && u_out_arbiter.pick_valid);
      take_hits <= take_hits + 32'(u_event_builder.take);
      lost_hits <= lost_hits + 32'(u_event_builder.take &&
                                   u_event_builder.event_desc.flags.window_lost);
    end
  end

  // Random inputs and resets change away from the rising edge. Expiry and lost windows are
  // made rare, because most events should take the normal path.
  always @(negedge clk) begin
    for (int i = 0; i < StimW / 32; i++) begin
      stim[i*32+:32] <= $urandom;
    end
    for (int i = 0; i < SCH_ACCEPT_DEPTH; i++) begin
      expire[i] <= $urandom_range(ExpireOdds - 1) == 0;
    end
    lost <= $urandom_range(LostOdds - 1) == 0;
    if (cycle < 4) begin
      rst_n <= 1'b0;
    end else if ($urandom_range(ResetOdds - 1) == 0) begin
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
    cycle <= cycle + 1;
    if (cycle == cycles) begin
      $display("fifo tracked pops %0d %0d %0d", fifo_hits[0], fifo_hits[1], fifo_hits[2]);
      $display("accept queue tracked entries %0d", queue_hits);
      $display("scheduler grants %0d, most grants to others while link 0 waited %0d", grant_hits, longest_wait);
      $display("output buffer tracked words %0d, raw words %0d, sequence numbers %0d", buffer_hits,
               raw_hits, seq_hits);
      $display("output arbiter packets picked %0d", pick_hits);
      $display("event builder events taken %0d, window lost %0d", take_hits, lost_hits);
      if (fifo_hits[0] == 0 || fifo_hits[1] == 0 || fifo_hits[2] == 0 || queue_hits == 0 ||
          grant_hits == 0 || buffer_hits == 0 || raw_hits == 0 || seq_hits == 0 || pick_hits == 0 || take_hits == 0 ||
          lost_hits == 0) begin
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
