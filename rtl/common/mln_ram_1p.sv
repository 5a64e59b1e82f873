// One-port RAM wrapper

`include "mln_assert.svh"

// A read returns data in the next cycle, and the output holds until the next
// request. Write data is taken whole, because the macros have no write mask.
// With MLN_ASAP7_MACROS defined, an array of MinMacroBits or more is tiled
// from the ASAP7 fakeram macro whose tiles take the least area including the
// placement halo. The model stays in flops otherwise.
module mln_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef MLN_ASAP7_MACROS
  localparam int unsigned MinMacroBits = 4096;
  localparam bit UseMacros = (Depth * Width) >= MinMacroBits;

  // Macro sizes and footprints in um^2 with the 2 um halo on every side
  localparam int unsigned NumShapes = 15;
  localparam int unsigned ShapeDepth[NumShapes] = '{
      128,
      2048,
      256,
      256,
      256,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int unsigned ShapeWidth[NumShapes] = '{
      64,
      39,
      256,
      32,
      34,
      21,
      25,
      256,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };
  localparam int unsigned ShapeFootprint[NumShapes] = '{
      530,
      4151,
      3278,
      569,
      595,
      145,
      171,
      1892,
      186,
      1823,
      953,
      153,
      376,
      142,
      150
  };

  function automatic int unsigned pick_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    int unsigned best_cost = '1;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      int unsigned rows;
      int unsigned columns;
      int unsigned cost;
      rows = (depth + ShapeDepth[shape] - 1) / ShapeDepth[shape];
      columns = (width + ShapeWidth[shape] - 1) / ShapeWidth[shape];
      cost = rows * columns * ShapeFootprint[shape];
      if (cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : gen_model
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (write_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= memory_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macro
`ifdef MLN_ASAP7_MACROS
    localparam int unsigned Shape = pick_shape(Depth, Width);
    localparam int unsigned MacroDepth = ShapeDepth[Shape];
    localparam int unsigned MacroWidth = ShapeWidth[Shape];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = Columns * MacroWidth;
    localparam int unsigned RowSelectWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowSelectWidth-1:0] row;
    logic [      RowWidth-1:0] macro_wdata;
    logic [      RowWidth-1:0] row_rdata    [Rows];
    logic [RowSelectWidth-1:0] read_row_q;
    logic                      read_q;
    logic [         Width-1:0] macro_rdata;
    logic [         Width-1:0] rdata_hold_q;

    // Address split
    assign macro_addr = MacroAddrWidth'(addr_i);
    if (Rows > 1) begin : gen_row_select
      assign row = RowSelectWidth'(addr_i >> MacroAddrWidth);
    end else begin : gen_single_row
      assign row = '0;
    end
    assign macro_wdata = RowWidth'(wdata_i);

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic select;

      assign select = req_i && (row == RowSelectWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (MacroDepth == 128 && MacroWidth == 64) begin : gen_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 2048 && MacroWidth == 39) begin : gen_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 256 && MacroWidth == 256) begin : gen_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 256 && MacroWidth == 32) begin : gen_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 256 && MacroWidth == 34) begin : gen_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64 && MacroWidth == 21) begin : gen_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64 && MacroWidth == 25) begin : gen_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64 && MacroWidth == 256) begin : gen_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64 && MacroWidth == 28) begin : gen_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 256 && MacroWidth == 128) begin : gen_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 256 && MacroWidth == 64) begin : gen_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 32 && MacroWidth == 46) begin : gen_fakeram_32x46
          fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 512 && MacroWidth == 8) begin : gen_fakeram_512x8
          fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64 && MacroWidth == 20) begin : gen_fakeram_64x20
          fakeram_64x20 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_fakeram_64x22
          fakeram_64x22 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Read hold
    // The macro output is valid only in the cycle after a read: a write, or a
    // cycle without chip enable, may change it. We keep a copy of every read
    // and show it until the next read.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
        read_row_q <= '0;
      end else begin
        read_q <= req_i && !write_i;
        if (req_i && !write_i) begin
          read_row_q <= row;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_hold_q <= macro_rdata;
      end
    end

    assign macro_rdata = Width'(row_rdata[read_row_q]);
    assign rdata_o = read_q ? macro_rdata : rdata_hold_q;
`endif
  end

  `MLN_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth), clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(req_known, req_i, clk_i, rst_ni)

endmodule
