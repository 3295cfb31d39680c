`timescale 1ns / 1ps

module sch_jtp_gl_reset_tb;

  localparam int unsigned Links = 8;
  localparam int unsigned AxiW = 128;
  localparam int unsigned ResetEdges = 4;
  localparam int unsigned SyncEdges = 2;
  localparam int unsigned CheckEdges = 200;

  logic clk = 1'b0;
  logic rst_n;
  logic rt_valid;
  logic rt_first;
  logic [AxiW-1:0] rt_data;
  logic busy;
  logic tvalid;
  logic [AxiW-1:0] tdata;
  logic tlast;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  int errors = 0;

  always #2 clk = !clk;

  sch_jtp_build u_top (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_valid_i   ({Links{1'b0}}),
      .link_data_i    ({(Links * AxiW) {1'b0}}),
      .link_error_i   ({Links{1'b0}}),
      .strobe_i       (1'b0),
      .strobe_bcid_i  (12'd0),
      .strobe_evid_i  (24'd0),
      .accept_i       (1'b0),
      .accept_bcid_i  (12'd0),
      .accept_evid_i  (24'd0),
      .rt_valid_o     (rt_valid),
      .rt_first_o     (rt_first),
      .rt_data_o      (rt_data),
      .busy_o         (busy),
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
    logic [6:0] control;
    control = {rt_valid, rt_first, busy, tvalid, tlast, pready, pslverr};
    if (^control === 1'bx) begin
      errors++;
      $display(
          "FAIL %s edge %0d: rt_valid %b rt_first %b busy %b tvalid %b tlast %b pready %b pslverr %b",
          phase, edge_count, rt_valid, rt_first, busy, tvalid, tlast, pready, pslverr);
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
