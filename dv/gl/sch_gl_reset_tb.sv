`timescale 1ns / 1ps

module sch_gl_reset_tb;

  localparam int unsigned Links = 4;
  localparam int unsigned FrameW = 6 * 10 + 8;
  localparam int unsigned ResetEdges = 4;
  localparam int unsigned SyncEdges = 2;
  localparam int unsigned CheckEdges = 200;

  logic clk = 1'b0;
  logic rst_n;
  logic busy;
  logic [Links-1:0] link_busy;
  logic tvalid;
  logic [127:0] tdata;
  logic tlast;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  int errors = 0;

  always #2 clk = !clk;

  sch_layout_top u_top (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_valid_i   ({Links{1'b0}}),
      .link_data_i    ({(Links * FrameW) {1'b0}}),
      .link_error_i   ({Links{1'b0}}),
      .strobe_i       (1'b0),
      .strobe_bcid_i  (12'd0),
      .strobe_evid_i  (24'd0),
      .accept_i       (1'b0),
      .accept_bcid_i  (12'd0),
      .accept_evid_i  (24'd0),
      .busy_o         (busy),
      .link_busy_o    (link_busy),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        (12'd0),
      .pwdata_i       (32'd0),
      .pstrb_i        (4'd0),
      .pprot_i        (3'd0),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr)
  );

  task automatic check(input string phase, input int edge_count);
    logic [Links+4:0] control;
    control = {busy, link_busy, tvalid, tlast, pready, pslverr};
    if (^control === 1'bx) begin
      errors++;
      $display("FAIL %s edge %0d: busy %b link_busy %b tvalid %b tlast %b pready %b pslverr %b",
               phase, edge_count, busy, link_busy, tvalid, tlast, pready, pslverr);
    end
  endtask

  initial begin
    // a few clocks with reset high and every flop unknown, as at power-on
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    rst_n = 1'b0;
    for (int i = 1; i <= ResetEdges; i++) begin
      @(negedge clk);
      check("reset", i);
    end

    rst_n = 1'b1;
    repeat (SyncEdges) @(negedge clk);
    for (int i = 1; i <= CheckEdges; i++) begin
      @(negedge clk);
      check("run", i);
    end

    if (errors != 0) begin
      $fatal(1, "%0d checks found an unknown control output", errors);
    end
    $display("PASS %0d edges in reset and %0d after release, every control output known",
             ResetEdges, CheckEdges);
    $finish;
  end

endmodule
