// One-port wrapper with macros against its behavioural model

module mln_ram_1p_check #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned MinMacroBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic check_i,
    input logic done_i
);

  logic                 req;
  logic                 write;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] reference_rdata;
  logic [    Width-1:0] macro_rdata;

  mln_ram_1p_reference #(
      .Depth(Depth),
      .Width(Width)
  ) u_reference (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .write_i(write),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(reference_rdata)
  );

  mln_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .write_i(write),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(macro_rdata)
  );

  // Traffic
  // Most addresses come from a small pool so that reads find recent writes.
  logic        [AddrWidth-1:0] pool      [    8];
  logic                        read_seen;
  bit                          written   [Depth];
  int unsigned                 reads;
  int unsigned                 compares;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    return AddrWidth'($urandom_range(0, Depth - 1));
  endfunction

  initial begin
    foreach (pool[index]) pool[index] = random_addr();
    req = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    read_seen = 1'b0;
    foreach (written[index]) written[index] = 0;
    reads = 0;
    compares = 0;
  end

  always @(negedge clk_i) begin
    if (read_seen && check_i) begin
      compares++;
      if (macro_rdata !== reference_rdata) begin
        mln_ram_tb_pkg::errors++;
        if (mln_ram_tb_pkg::errors <= 10) begin
          $display("ERROR %m %0dx%0d: read data %h, behavioural model %h", Depth, Width,
                   macro_rdata, reference_rdata);
        end
      end
    end

    req   = rst_ni && ($urandom_range(0, 9) < 7);
    write = $urandom_range(0, 2) == 0;
    if ($urandom_range(0, 3) == 0) begin
      addr = random_addr();
      pool[$urandom_range(0, 7)] = addr;
    end else begin
      addr = pool[$urandom_range(0, 7)];
    end
    wdata = random_word();
  end

  // Only a read of a written word has defined data
  always @(posedge clk_i) begin
    if (req && !write) begin
      read_seen <= written[addr];
      reads <= reads + 1;
    end
    if (req && write) begin
      written[addr] <= 1;
    end
  end

  // Mapping and coverage, once at the end
  string       scope;
  int unsigned macros;

  initial scope = $sformatf("%m");

  always @(posedge done_i) begin
    macros = mln_ram_tb_pkg::macros_under({scope, ".u_dut"});
    $display("1p   %5d x %3d: %2d macro models, %0d reads, %0d compares", Depth, Width, macros,
             reads, compares);
    if ((macros != 0) != (Depth * Width >= MinMacroBits)) begin
      mln_ram_tb_pkg::errors++;
      $display("ERROR %m: %0d macro models for %0d bits", macros, Depth * Width);
    end
    if (reads < 1000 || compares < 1000) begin
      mln_ram_tb_pkg::errors++;
      $display("ERROR %m: too little traffic");
    end
  end

endmodule
