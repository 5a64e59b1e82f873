// One-read one-write RAM wrapper

`include "mln_assert.svh"

// A read returns data in the next cycle, and the output holds until the next
// read. A read and a write of the same address in one cycle return the old
// data. With MLN_ASAP7_MACROS defined, an array of MinMacroBits or more is
// tiled from the ASAP7 fakeregfile macro whose tiles take the least area
// including the placement halo.
module mln_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] wdata_i
);

`ifdef MLN_ASAP7_MACROS
  localparam int unsigned MinMacroBits = 4096;
  localparam bit UseMacros = (Depth * Width) >= MinMacroBits;

  // Macro sizes and footprints in um^2 with the 2 um halo on every side
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeDepth[NumShapes] = '{128, 32, 64};
  localparam int unsigned ShapeWidth[NumShapes] = '{64, 46, 64};
  localparam int unsigned ShapeFootprint[NumShapes] = '{465, 210, 396};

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
      if (write_i) begin
        memory_q[write_addr_i] <= wdata_i;
      end
      if (read_i) begin
        rdata_q <= memory_q[read_addr_i];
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

    logic [MacroAddrWidth-1:0] macro_read_addr;
    logic [MacroAddrWidth-1:0] macro_write_addr;
    logic [RowSelectWidth-1:0] read_row;
    logic [RowSelectWidth-1:0] write_row;
    logic [      RowWidth-1:0] macro_wdata;
    logic [      RowWidth-1:0] row_rdata        [Rows];
    logic [RowSelectWidth-1:0] read_row_q;
    logic                      read_q;
    logic [         Width-1:0] macro_rdata;
    logic [         Width-1:0] rdata_hold_q;

    // Address split
    assign macro_read_addr  = MacroAddrWidth'(read_addr_i);
    assign macro_write_addr = MacroAddrWidth'(write_addr_i);
    if (Rows > 1) begin : gen_row_select
      assign read_row  = RowSelectWidth'(read_addr_i >> MacroAddrWidth);
      assign write_row = RowSelectWidth'(write_addr_i >> MacroAddrWidth);
    end else begin : gen_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end
    assign macro_wdata = RowWidth'(wdata_i);

    // Tiles
    // Both macro clocks take clk_i. The wrapper relies on the macro reading
    // the old word when one address is read and written in the same cycle.
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic read_select;
      logic write_select;

      assign read_select  = read_i && (read_row == RowSelectWidth'(r));
      assign write_select = write_i && (write_row == RowSelectWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (MacroDepth == 128 && MacroWidth == 64) begin : gen_fakeregfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (macro_read_addr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (macro_write_addr),
              .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (MacroDepth == 32 && MacroWidth == 46) begin : gen_fakeregfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (macro_read_addr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (macro_write_addr),
              .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : gen_fakeregfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (macro_read_addr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (macro_write_addr),
              .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // Read hold
    // The macro output is valid only in the cycle after a read, so we keep a
    // copy and show it until the next read.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
        read_row_q <= '0;
      end else begin
        read_q <= read_i;
        if (read_i) begin
          read_row_q <= read_row;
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

  `MLN_ASSERT(read_addr_in_range, read_i |-> (32'(read_addr_i) < Depth), clk_i, rst_ni)
  `MLN_ASSERT(write_addr_in_range, write_i |-> (32'(write_addr_i) < Depth), clk_i, rst_ni)

endmodule
