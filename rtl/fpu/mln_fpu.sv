// Floating-point unit for the F and D extensions

`include "mln_assert.svh"

// Every pipelined operation takes exactly four stages: the multiply-add
// datapath also serves fadd, fsub, fmul and the conversions to FP, a short
// pipeline converts to integer, and the other operations finish in stage 1 and
// ride along. Here we keep the valid bits and tags of the four stages and pick
// each result at the last one. Divide and square root run in their own
// iterative unit behind a valid/ready port. The flush and the kills come from
// registers in the issue stage and act in the cycle after the decision: the
// flush empties every stage, and a kill after an E1 mispredict clears the one
// stage that holds the doomed operation, whether or not the pipe moves.
module mln_fpu (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              hold_i,
    input  logic              flush_i,
    input  logic              kill_e1_i,
    input  logic              kill_e2_i,
    input  logic              div_flush_i,
    input  logic              pipe_valid_i,
    input  mln_pkg::fpu_req_t pipe_req_i,
    output logic              pipe_valid_o,
    output mln_pkg::fpu_rsp_t pipe_rsp_o,
    input  logic              div_valid_i,
    output logic              div_ready_o,
    input  mln_pkg::fpu_req_t div_req_i,
    output logic              div_rsp_valid_o,
    input  logic              div_rsp_ready_i,
    output mln_pkg::fpu_rsp_t div_rsp_o
);

  import mln_pkg::*;
  import mln_fpu_pkg::*;

  localparam int unsigned NumStages = FpuLatency;

  typedef enum logic [1:0] {
    PathFma,
    PathToInt,
    PathMisc
  } path_e;

  typedef struct packed {
    path_e     path;
    fpu_tag_t  tag;
    xlen_t     misc_result;
    fp_flags_t misc_flags;
  } stage_t;

  // Stage control
  logic advance;
  logic accept;

  assign advance = !hold_i;
  assign accept  = pipe_valid_i && advance && !flush_i;

  logic [NumStages:1] valid_q, valid_d;
  logic [NumStages:1] kill;
  logic [NumStages:1] survivors;

  always_comb begin
    kill = '0;
    kill[1] = kill_e1_i;
    kill[2] = kill_e2_i;
    survivors = valid_q & ~kill;

    if (flush_i) begin
      valid_d = '0;
    end else if (advance) begin
      valid_d = {survivors[NumStages-1:1], accept};
    end else begin
      valid_d = survivors;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Path of each operation
  path_e path;

  always_comb begin
    unique case (pipe_req_i.op)
      FpuMadd, FpuMsub, FpuNmsub, FpuNmadd, FpuAdd, FpuSub, FpuMul, FpuCvtFF, FpuCvtIF: begin
        path = PathFma;
      end
      FpuCvtFI: path = PathToInt;
      default:  path = PathMisc;
    endcase
  end

  // Datapaths
  xlen_t     misc_result;
  fp_flags_t misc_flags;
  xlen_t     fma_result;
  fp_flags_t fma_flags;
  xlen_t     to_int_result;
  fp_flags_t to_int_flags;

  mln_fpu_misc u_misc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .check_i (pipe_valid_i),
      .req_i   (pipe_req_i),
      .result_o(misc_result),
      .flags_o (misc_flags)
  );

  // The multiply-add in two halves that meet at its stage-1 register
  fma_stage1_t fma_stage1;
  partial_t [NumPartials-1:0] fma_partials;

  mln_fpu_fma_front u_fma_front (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .advance_i(advance),
      .req_i    (pipe_req_i),
      .s1_o     (fma_stage1),
      .partial_o(fma_partials)
  );

  mln_fpu_fma_back u_fma_back (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance),
      .stage_valid_i(valid_q[NumStages-1:1]),
      .s1_i         (fma_stage1),
      .partial_i    (fma_partials),
      .result_o     (fma_result),
      .flags_o      (fma_flags)
  );

  mln_fpu_to_int u_to_int (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance),
      .stage_valid_i(valid_q[NumStages-1:1]),
      .req_i        (pipe_req_i),
      .result_o     (to_int_result),
      .flags_o      (to_int_flags)
  );

  // Stage registers for tag, path and the early results
  stage_t [NumStages-1:1] stage_q;
  stage_t stage_in;

  always_comb begin
    stage_in.path = path;
    stage_in.tag = pipe_req_i.tag;
    stage_in.misc_result = misc_result;
    stage_in.misc_flags = misc_flags;
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      stage_q[1] <= stage_in;
      for (int stage = 2; stage < NumStages; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  // Stage 4
  fpu_rsp_t response_d;
  fpu_rsp_t response_q;
  stage_t   last;

  assign last = stage_q[NumStages-1];

  always_comb begin
    response_d.tag = last.tag;
    unique case (last.path)
      PathToInt: begin
        response_d.result = to_int_result;
        response_d.flags  = to_int_flags;
      end
      default: begin
        response_d.result = last.misc_result;
        response_d.flags  = last.misc_flags;
      end
    endcase
  end

  // The multiply-add registers its own result
  path_e last_path_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      response_q  <= response_d;
      last_path_q <= last.path;
    end
  end

  always_comb begin
    pipe_rsp_o = response_q;
    if (last_path_q == PathFma) begin
      pipe_rsp_o.result = fma_result;
      pipe_rsp_o.flags  = fma_flags;
    end
  end

  // The operation in W in the shadow cycle is younger than the flush point
  assign pipe_valid_o = valid_q[NumStages] && !flush_i;

  // Divide and square root
  logic divider_rsp_valid;

  mln_fpu_divsqrt u_divsqrt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (div_flush_i),
      .valid_i    (div_valid_i),
      .ready_o    (div_ready_o),
      .req_i      (div_req_i),
      .rsp_valid_o(divider_rsp_valid),
      .rsp_ready_i(div_rsp_ready_i),
      .rsp_o      (div_rsp_o)
  );

  // A finished divide that is flushed is not handed over
  assign div_rsp_valid_o = divider_rsp_valid && !div_flush_i;

  // Checks
  `MLN_ASSERT_KNOWN(hold_known, hold_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(flush_known, flush_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(div_flush_known, div_flush_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(pipe_valid_known, pipe_valid_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(div_valid_known, div_valid_i, clk_i, rst_ni)
  `MLN_ASSERT(pipe_not_div_sqrt, pipe_valid_i |-> !(pipe_req_i.op inside {FpuDiv, FpuSqrt}), clk_i,
              rst_ni)
  `MLN_ASSERT(rm_resolved, pipe_valid_i |-> pipe_req_i.rm <= 3'd4, clk_i, rst_ni)
  `MLN_ASSERT(hold_keeps_output, hold_i && !flush_i |=> $stable(pipe_valid_o) || flush_i, clk_i,
              rst_ni)
  `MLN_ASSERT_KNOWN(result_known, pipe_valid_o ? pipe_rsp_o : '0, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(div_result_known, div_rsp_valid_o ? div_rsp_o : '0, clk_i, rst_ni)
  `MLN_COVER(kill_in_stage1, valid_q[1] && kill_e1_i && !hold_i, clk_i, rst_ni)
  `MLN_COVER(kill_in_stage2, valid_q[2] && kill_e2_i, clk_i, rst_ni)
  `MLN_COVER(kill_while_held, (valid_q[1] && kill_e1_i || valid_q[2] && kill_e2_i) && hold_i,
             clk_i, rst_ni)
  `MLN_COVER(flush_with_work, flush_i && (valid_q != '0), clk_i, rst_ni)
  `MLN_COVER(cover_kill_divide_younger, (kill_e1_i || kill_e2_i) && div_flush_i && !div_ready_o,
             clk_i, rst_ni)

  // Shadow and kill cycles
  `MLN_ASSERT(no_issue_in_shadow, flush_i |-> !pipe_valid_i && !div_valid_i, clk_i, rst_ni)
  `MLN_ASSERT(no_issue_in_kill, kill_e1_i || kill_e2_i |-> !pipe_valid_i, clk_i, rst_ni)
  `MLN_ASSERT(shadow_empties_pipe, flush_i |=> valid_q == '0, clk_i, rst_ni)
  `MLN_ASSERT(no_result_in_shadow, flush_i |-> !pipe_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(no_divide_result_when_flushed, div_flush_i |-> !div_rsp_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(kill_e2_moving, kill_e2_i && advance |=> !valid_q[3], clk_i, rst_ni)
  `MLN_ASSERT(kill_e2_held, kill_e2_i && !advance |=> !valid_q[2], clk_i, rst_ni)
  `MLN_COVER(hold_with_result, hold_i && pipe_valid_o, clk_i, rst_ni)

endmodule
