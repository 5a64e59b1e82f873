// Simulation model of a one-port ASAP7 fakeram macro

// The array and the output start random. Like the macro, the output is only
// good in the cycle after a read: a write or a cycle without chip enable puts
// random data on it, so a wrapper that fails to hold its read data is caught.
module mln_fakeram_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] memory[Depth];

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    for (int row = 0; row < Depth; row++) begin
      memory[row] = random_word();
    end
    rd_out = random_word();
    mln_ram_tb_pkg::macro_paths.push_back($sformatf("%m"));
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end

    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= random_word();
    end
  end

endmodule
