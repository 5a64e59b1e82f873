// Simulation model of a one-read one-write ASAP7 fakeregfile macro

// The read takes the word as it was before a write of the same cycle. The
// output is random in every cycle after one without a read, and the array
// starts random.
module mln_fakeregfile_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in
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
    rdata_out = random_word();
    mln_ram_tb_pkg::macro_paths.push_back($sformatf("%m"));
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= random_word();
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
