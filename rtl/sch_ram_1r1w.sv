module sch_ram_1r1w #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 128,
    parameter  bit          HOLD_READ = 1'b0,
    localparam int unsigned AddrW     = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic re_i,
    input logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

`ifdef SCH_ASAP7_MACROS
  // arrays over the flow's SYNTH_MEMORY_MAX_BITS go to macros
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacros = DEPTH * WIDTH > FlopMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // undefined read word, a fixed pattern in verilator because it has no x
`ifndef SYNTHESIS
`ifdef VERILATOR
  localparam logic [WIDTH-1:0] ReadPoison = WIDTH'({(WIDTH + 7) / 8{8'hA5}});
`else
  localparam logic [WIDTH-1:0] ReadPoison = 'x;
`endif
`endif

  if (UseMacros) begin : g_macro
`ifdef SCH_ASAP7_MACROS
    // 64 by 64 macros up to 64 words, 128 by 64 above
    localparam bit Shallow = DEPTH <= 64;
    localparam int unsigned MacroDepth = Shallow ? 64 : 128;
    localparam int unsigned MacroAW = Shallow ? 6 : 7;
    localparam int unsigned MacroW = 64;
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned Cols = (WIDTH + MacroW - 1) / MacroW;

    logic [RowW+MacroAW-1:0] waddr;
    logic [RowW+MacroAW-1:0] raddr;
    logic [Cols*MacroW-1:0] wdata;
    logic [Rows-1:0][Cols*MacroW-1:0] row_rdata;
    logic [RowW-1:0] row_q;
    logic [Cols*MacroW-1:0] read_row;

    assign waddr = (RowW + MacroAW)'(waddr_i);
    assign raddr = (RowW + MacroAW)'(raddr_i);
    assign wdata = (Cols * MacroW)'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = we_i && waddr[MacroAW+:RowW] == RowW'(r);
      assign ren = re_i && raddr[MacroAW+:RowW] == RowW'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Shallow) begin : g_64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (waddr[MacroAW-1:0]),
              .wdata_in (wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (raddr[MacroAW-1:0]),
              .rdata_out(row_rdata[r][c*MacroW+:MacroW])
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (waddr[MacroAW-1:0]),
              .wdata_in (wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (raddr[MacroAW-1:0]),
              .rdata_out(row_rdata[r][c*MacroW+:MacroW])
          );
        end
      end
    end

    // read data
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        row_q <= raddr[MacroAW+:RowW];
      end
    end

    assign read_row = row_rdata[row_q];

    // held read word, because the macro output is undefined between reads
    if (HOLD_READ) begin : g_hold
      logic read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        read_q <= re_i;
        hold_q <= rdata_o;
      end

      assign rdata_o = read_q ? read_row[WIDTH-1:0] : hold_q;
    end else begin : g_direct
      assign rdata_o = read_row[WIDTH-1:0];
    end
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
`ifndef SYNTHESIS
      // poisoned outside the cycle after a read, as on a macro, so a caller that relies on a held
      // word fails its tests
      if (!HOLD_READ && !re_i) begin
        rdata_o <= ReadPoison;
      end
`endif
    end
  end

  // assertions
  // the wrapper has no reset and its caller is reset by the first edge at power-on, so the checks
  // start one edge later
  assert property (@(posedge clk_i) 1'b1 ##1 we_i |-> 32'(waddr_i) < DEPTH);
  assert property (@(posedge clk_i) 1'b1 ##1 re_i |-> 32'(raddr_i) < DEPTH);

  // the macro answers a read of the address being written with undefined data
  assert property (@(posedge clk_i) 1'b1 ##1 !(we_i && re_i && waddr_i == raddr_i));

endmodule
