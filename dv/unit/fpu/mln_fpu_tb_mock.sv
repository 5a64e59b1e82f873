// Stand-in for mln_fpu that answers from the reference table, used to test the testbench itself.
// +fault=N plants one fault (see the testbench document).

module mln_fpu_tb_mock
  import mln_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     hold_i,
    input  logic     flush_i,
    input  logic     div_flush_i,
    input  logic     kill_e1_i,
    input  logic     kill_e2_i,
    input  logic     pipe_valid_i,
    input  fpu_req_t pipe_req_i,
    output logic     pipe_valid_o,
    output fpu_rsp_t pipe_rsp_o,
    input  logic     div_valid_i,
    output logic     div_ready_o,
    input  fpu_req_t div_req_i,
    output logic     div_rsp_valid_o,
    input  logic     div_rsp_ready_i,
    output fpu_rsp_t div_rsp_o
);

  import mln_fpu_tb_pkg::*;

  typedef enum int {
    FaultNone,
    FaultResultBit,
    FaultFlag,
    FaultKillIgnored,
    FaultHoldIgnored,
    FaultDivLost,
    FaultDivWithdrawn,
    FaultDivFlushIgnored,
    FaultReadyInReset,
    FaultPipeFlushIgnored,
    FaultDivFlushedByPipe,
    FaultPipeFlushedByDiv,
    FaultReadyAfterReset
  } fault_e;

  fault_e fault = FaultNone;

  initial begin
    int value;
    if ($value$plusargs("fault=%d", value)) fault = fault_e'(value);
  end

  function automatic fpu_rsp_t answer(fpu_req_t req);
    fpu_rsp_t rsp;
    if (!fpu_reference_table::lookup(req, rsp)) begin
      $display("mln_fpu_tb_mock: request not in the table: %s", request_key(req));
      rsp.result = 'x;
    end
    if (fault == FaultResultBit && req.op == FpuMul && req.rm == 3'd3)
      rsp.result[0] = !rsp.result[0];
    if (fault == FaultFlag && req.op == FpuCvtIF) rsp.flags.inexact = 1'b0;
    return rsp;
  endfunction

  // Pipe
  logic     [FpuLatency-1:0] valid_q;
  fpu_rsp_t                  rsp_q   [FpuLatency];

  // A kill clears its stage whether or not the pipe moves
  logic [FpuLatency-1:0] survivors;

  always_comb begin
    survivors = valid_q;
    if (fault != FaultKillIgnored) begin
      survivors[0] = valid_q[0] && !kill_e1_i;
      survivors[1] = valid_q[1] && !kill_e2_i;
    end
  end

  logic pipe_flush;

  assign pipe_flush = (flush_i && fault != FaultPipeFlushIgnored) ||
      (div_flush_i && fault == FaultPipeFlushedByDiv);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (pipe_flush) begin
      valid_q <= '0;
    end else if (!hold_i) begin
      valid_q[0] <= pipe_valid_i;
      if (pipe_valid_i) rsp_q[0] <= answer(pipe_req_i);
      for (int s = 1; s < FpuLatency; s++) begin
        valid_q[s] <= survivors[s-1];
        rsp_q[s]   <= rsp_q[s-1];
      end
    end else if (fault == FaultHoldIgnored && survivors[1] && !valid_q[2]) begin
      valid_q[2] <= 1'b1;
      valid_q[1] <= 1'b0;
      valid_q[0] <= survivors[0];
      rsp_q[2]   <= rsp_q[1];
    end else begin
      valid_q <= survivors;
    end
  end

  assign pipe_valid_o = valid_q[FpuLatency-1] && !pipe_flush;
  assign pipe_rsp_o   = rsp_q[FpuLatency-1];

  // Divide and square root, one at a time with a random latency
  logic        busy_q;
  logic        done_q;
  int unsigned countdown_q;
  int unsigned answered_q;
  fpu_rsp_t    div_rsp_q;

  // Ready comes up one cycle after reset is released
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign div_ready_o = (!busy_q && !done_q && (started_q || fault == FaultReadyAfterReset) && rst_ni) ||
      (fault == FaultReadyInReset && !rst_ni);
  assign div_rsp_valid_o = done_q && !(fault == FaultDivWithdrawn && countdown_q == 1) &&
      !(div_flush_i && fault != FaultDivFlushIgnored);
  assign div_rsp_o = div_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      countdown_q <= 0;
      answered_q <= 0;
    end else if ((div_flush_i && fault != FaultDivFlushIgnored) ||
                 (flush_i && fault == FaultDivFlushedByPipe)) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (div_valid_i && div_ready_o) begin
      busy_q <= 1'b1;
      countdown_q <= div_req_i.fp_double ? DivLatencyDouble - 1 : DivLatencySingle - 1;
      div_rsp_q <= answer(div_req_i);
    end else if (busy_q) begin
      countdown_q <= countdown_q - 1;
      if (countdown_q == 1) begin
        busy_q <= 1'b0;
        answered_q <= answered_q + 1;
        done_q <= !(fault == FaultDivLost && answered_q % 40 == 39);
        countdown_q <= 3;
      end
    end else if (done_q) begin
      countdown_q <= (countdown_q == 0) ? 0 : countdown_q - 1;
      if (div_rsp_ready_i && div_rsp_valid_o) done_q <= 1'b0;
    end
  end

endmodule
