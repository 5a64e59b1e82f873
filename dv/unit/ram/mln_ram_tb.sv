// RAM wrappers mapped to ASAP7 macro models against their behavioural models

module mln_ram_tb;

  // NumShapes, ShapeDepth and ShapeWidth: every array shape of both builds
  `include "mln_ram_shapes.svh"

  parameter int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic check;
  logic done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar shape = 0; shape < NumShapes; shape++) begin : gen_shape
    mln_ram_1p_check #(
        .Depth(ShapeDepth[shape]),
        .Width(ShapeWidth[shape])
    ) u_1p (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .check_i(check),
        .done_i (done)
    );

    mln_ram_1r1w_check #(
        .Depth(ShapeDepth[shape]),
        .Width(ShapeWidth[shape])
    ) u_1r1w (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .check_i(check),
        .done_i (done)
    );
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("mln_ram_tb: %0d shapes, seed %0d, %0d cycles", NumShapes, seed, Cycles);

    rst_n = 1'b0;
    check = 1'b0;
    done  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check = 1'b1;
    repeat (Cycles) @(negedge clk);
    check = 1'b0;
    done  = 1'b1;
    @(negedge clk);

    $display("%0d macro models in all", mln_ram_tb_pkg::macro_paths.size());
    if (mln_ram_tb_pkg::macro_paths.size() == 0) begin
      mln_ram_tb_pkg::errors++;
      $display("ERROR: no macro model was built");
    end
    if (mln_ram_tb_pkg::errors == 0) begin
      $display("mln_ram_tb: 1 passed, 0 failed");
    end else begin
      $display("mln_ram_tb: 0 passed, 1 failed (%0d errors)", mln_ram_tb_pkg::errors);
      $fatal(1, "mln_ram_tb failed");
    end
    $finish;
  end

endmodule
