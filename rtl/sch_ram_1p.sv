module sch_ram_1p #(
    parameter  int unsigned DEPTH     = 512,
    parameter  int unsigned WIDTH     = 128,
    parameter  bit          HOLD_READ = 1'b0,
    localparam int unsigned AddrW     = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic en_i,
    input logic we_i,
    input logic [AddrW-1:0] addr_i,
    input logic [WIDTH-1:0] wdata_i,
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
    // 256-deep macros of 256, 128, 64 and 32 bits, tiled by the binary weights of the 32-bit step
    // count
    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroAW = 8;
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned Steps = (WIDTH + 31) / 32;
    localparam int unsigned Count256 = Steps / 8;
    localparam bit Has128 = (Steps / 4) % 2 == 1;
    localparam bit Has64 = (Steps / 2) % 2 == 1;
    localparam bit Has32 = Steps % 2 == 1;
    localparam int unsigned PadW = Steps * 32;
    localparam int unsigned Offset128 = Count256 * 256;
    localparam int unsigned Offset64 = Offset128 + (Has128 ? 128 : 0);
    localparam int unsigned Offset32 = Offset64 + (Has64 ? 64 : 0);

    logic [RowW+MacroAW-1:0] addr;
    logic [RowW-1:0] row;
    logic [MacroAW-1:0] macro_addr;
    logic [PadW-1:0] wdata;
    logic [Rows-1:0][PadW-1:0] row_rdata;
    logic [RowW-1:0] row_q;
    logic [PadW-1:0] read_row;

    assign addr = (RowW + MacroAW)'(addr_i);
    assign row = addr[MacroAW+:RowW];
    assign macro_addr = addr[MacroAW-1:0];
    assign wdata = PadW'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;

      assign ce = en_i && row == RowW'(r);

      for (genvar c = 0; c < Count256; c++) begin : g_256
        fakeram7_256x256 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata[c*256+:256]),
            .rd_out(row_rdata[r][c*256+:256])
        );
      end

      if (Has128) begin : g_128
        fakeram_256x128 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata[Offset128+:128]),
            .rd_out(row_rdata[r][Offset128+:128])
        );
      end

      if (Has64) begin : g_64
        fakeram_256x64 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata[Offset64+:64]),
            .rd_out(row_rdata[r][Offset64+:64])
        );
      end

      if (Has32) begin : g_32
        fakeram7_256x32 u_macro (
            .clk   (clk_i),
            .ce_in (ce),
            .we_in (we_i),
            .addr_in(macro_addr),
            .wd_in (wdata[Offset32+:32]),
            .rd_out(row_rdata[r][Offset32+:32])
        );
      end
    end

    // read data
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_q <= row;
      end
    end

    assign read_row = row_rdata[row_q];

    // held read word, because the macro output is undefined after a write or an idle cycle
    if (HOLD_READ) begin : g_hold
      logic read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        read_q <= en_i && !we_i;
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
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
`ifndef SYNTHESIS
      // poisoned outside the cycle after a read, as on a macro, so a caller that relies on a held
      // word fails its tests
      if (!HOLD_READ && !(en_i && !we_i)) begin
        rdata_o <= ReadPoison;
      end
`endif
    end
  end

  // assertions
  // the wrapper has no reset and its caller is reset by the first edge at power-on, so the checks
  // start one edge later
  assert property (@(posedge clk_i) 1'b1 ##1 en_i |-> 32'(addr_i) < DEPTH);

endmodule
