// Pins of mln_fpu as the testbench classes see them

interface mln_fpu_tb_if (
    input logic clk
);

  import mln_pkg::*;

  logic     rst_n;
  logic     hold;
  logic     flush;
  logic     div_flush;
  logic     kill_e1;
  logic     kill_e2;
  logic     pipe_valid;
  fpu_req_t pipe_req;
  logic     pipe_rsp_valid;
  fpu_rsp_t pipe_rsp;
  logic     div_valid;
  logic     div_ready;
  fpu_req_t div_req;
  logic     div_rsp_valid;
  logic     div_rsp_ready;
  fpu_rsp_t div_rsp;

endinterface
