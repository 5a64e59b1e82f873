// One-read one-write wrapper with macros against its behavioural model

module mln_ram_1r1w_check #(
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

  logic                 read;
  logic [AddrWidth-1:0] read_addr;
  logic                 write;
  logic [AddrWidth-1:0] write_addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] reference_rdata;
  logic [    Width-1:0] macro_rdata;

  mln_ram_1r1w_reference #(
      .Depth(Depth),
      .Width(Width)
  ) u_reference (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_addr),
      .rdata_o     (reference_rdata),
      .write_i     (write),
      .write_addr_i(write_addr),
      .wdata_i     (wdata)
  );

  mln_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_addr),
      .rdata_o     (macro_rdata),
      .write_i     (write),
      .write_addr_i(write_addr),
      .wdata_i     (wdata)
  );

  // Traffic
  // Addresses come mostly from a small pool, and a fifth of the reads hit the
  // address written in the same cycle.
  logic        [AddrWidth-1:0] pool       [    8];
  logic                        read_seen;
  bit                          written    [Depth];
  int unsigned                 reads;
  int unsigned                 collisions;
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

  function automatic logic [AddrWidth-1:0] pick_addr();
    logic [AddrWidth-1:0] picked;
    if ($urandom_range(0, 3) == 0) begin
      picked = random_addr();
      pool[$urandom_range(0, 7)] = picked;
    end else begin
      picked = pool[$urandom_range(0, 7)];
    end
    return picked;
  endfunction

  initial begin
    foreach (pool[index]) pool[index] = random_addr();
    read = 1'b0;
    read_addr = '0;
    write = 1'b0;
    write_addr = '0;
    wdata = '0;
    read_seen = 1'b0;
    foreach (written[index]) written[index] = 0;
    reads = 0;
    collisions = 0;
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

    read = rst_ni && ($urandom_range(0, 9) < 6);
    write = rst_ni && ($urandom_range(0, 9) < 5);
    read_addr = pick_addr();
    write_addr = ($urandom_range(0, 4) == 0) ? read_addr : pick_addr();
    wdata = random_word();
  end

  // Only a read of a word written in an earlier cycle has defined data
  always @(posedge clk_i) begin
    if (write) begin
      written[write_addr] <= 1;
    end
    if (read) begin
      read_seen <= written[read_addr];
      reads <= reads + 1;
      if (write && write_addr == read_addr) begin
        collisions <= collisions + 1;
      end
    end
  end

  // Mapping and coverage, once at the end
  string       scope;
  int unsigned macros;

  initial scope = $sformatf("%m");

  always @(posedge done_i) begin
    macros = mln_ram_tb_pkg::macros_under({scope, ".u_dut"});
    $display("1r1w %5d x %3d: %2d macro models, %0d reads, %0d same-address writes, %0d compares",
             Depth, Width, macros, reads, collisions, compares);
    if ((macros != 0) != (Depth * Width >= MinMacroBits)) begin
      mln_ram_tb_pkg::errors++;
      $display("ERROR %m: %0d macro models for %0d bits", macros, Depth * Width);
    end
    if (reads < 1000 || collisions < 100 || compares < 1000) begin
      mln_ram_tb_pkg::errors++;
      $display("ERROR %m: too little traffic");
    end
  end

endmodule
