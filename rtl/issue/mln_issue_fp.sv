// FP side of the issue stage

`include "mln_assert.svh"

// For now every F and D instruction runs alone and without speculation: issue
// treats it as serializing and as a barrier, so it leaves W before anything
// behind it issues and never defers. Here we check FS and the dynamic rounding
// mode, read the FP file at issue, send the FPU request as the op leaves E1, and
// hold W until the result is back. FP loads and stores go through the LSU like
// integer ones, with their data from and to the FP file.
module mln_issue_fp (
    input logic clk_i,
    input logic rst_ni,

    // Issue
    input  mln_pkg::uop_t [mln_pipe_pkg::NumSlots-1:0] uop_i,
    output mln_pkg::uop_t [mln_pipe_pkg::NumSlots-1:0] uop_o,
    output logic          [mln_pipe_pkg::NumSlots-1:0] fp_o,
    input  logic                                       take_i,
    input  mln_pkg::xlen_t                             int_operand_i,
    input  logic                                 [1:0] fs_i,
    input  logic                                 [2:0] frm_i,

    // FP register file, read at issue for slot 0 and written at W from slot 0
    output mln_pkg::reg_index_t [2:0] read_addr_o,
    input  mln_pkg::xlen_t      [2:0] read_data_i,
    output logic                      write_valid_o,
    output mln_pkg::reg_index_t       write_addr_o,
    output mln_pkg::xlen_t            write_data_o,

    // Pipeline
    input  logic                      advance_i,
    input  logic                      flush_i,
    input  mln_pipe_pkg::pipe_entry_t e1_i,
    input  mln_pipe_pkg::pipe_entry_t w_i,
    input  logic                      w_retire_i,
    output logic                      w_wait_o,
    output logic                      w_fpu_o,
    output mln_pkg::xlen_t            w_value_o,

    // FPU
    output logic                fpu_flush_o,
    output logic                fpu_pipe_valid_o,
    output mln_pkg::fpu_req_t   fpu_pipe_req_o,
    input  logic                fpu_pipe_valid_i,
    input  mln_pkg::fpu_rsp_t   fpu_pipe_rsp_i,
    output logic                fpu_div_valid_o,
    input  logic                fpu_div_ready_i,
    output mln_pkg::fpu_req_t   fpu_div_req_o,
    input  logic                fpu_div_rsp_valid_i,
    output logic                fpu_div_rsp_ready_o,
    input  mln_pkg::fpu_rsp_t   fpu_div_rsp_i,

    // Privilege unit
    output logic               fp_dirty_o,
    output logic               flags_valid_o,
    output mln_pkg::fp_flags_t flags_o
);

  import mln_pkg::*;

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;
  localparam logic [2:0] RmDynamic = 3'd7;
  localparam logic [2:0] RmLargest = 3'd4;
  localparam logic [1:0] FsOff = 2'd0;

  function automatic logic is_divide(fpu_op_e op);
    return op inside {FpuDiv, FpuSqrt};
  endfunction

  // FS and rounding-mode checks, and the serializing class
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_check
    logic illegal;

    assign fp_o[slot] = uop_i[slot].valid &&
        (uop_i[slot].rs1_fp || uop_i[slot].rs2_fp || uop_i[slot].rs3_fp || uop_i[slot].rd_fp);
    assign illegal = fs_i == FsOff ||
        (uop_i[slot].unit == UnitFpu && uop_i[slot].fp_rm == RmDynamic && frm_i > RmLargest);

    always_comb begin
      uop_o[slot] = uop_i[slot];
      if (fp_o[slot]) begin
        uop_o[slot].exec_class = ClassSerializing;
        if (!uop_i[slot].exception.valid && illegal) begin
          uop_o[slot].exception.valid = 1'b1;
          uop_o[slot].exception.cause = ExcIllegalInstr;
          uop_o[slot].exception.tval  = xlen_t'(uop_i[slot].insn);
        end
      end
    end
  end

  // Register read for slot 0, the only slot an FP op issues from
  assign read_addr_o[0] = uop_i[0].rs1;
  assign read_addr_o[1] = uop_i[0].rs2;
  assign read_addr_o[2] = uop_i[0].rs3;

  // Request, built at issue and sent as the op leaves E1
  fpu_req_t request_q;
  fpu_req_t request_d;

  always_comb begin
    request_d = '0;
    request_d.op = uop_o[0].fpu_op;
    request_d.fp_double = uop_o[0].fp_double;
    request_d.int_word = uop_o[0].word;
    request_d.int_unsigned = uop_o[0].mem_unsigned;
    request_d.rm = uop_o[0].fp_rm == RmDynamic ? frm_i : uop_o[0].fp_rm;
    request_d.operand_a = uop_o[0].rs1_fp ? read_data_i[0] : int_operand_i;
    request_d.operand_b = read_data_i[1];
    request_d.operand_c = read_data_i[2];
  end

  always_ff @(posedge clk_i) begin
    if (take_i && uop_o[0].unit == UnitFpu) begin
      request_q <= request_d;
    end
  end

  logic e1_fpu;
  logic send;

  assign e1_fpu = e1_i.valid && e1_i.uop.unit == UnitFpu && !e1_i.uop.exception.valid;
  assign send = e1_fpu && advance_i && !flush_i;

  assign fpu_flush_o = flush_i;
  assign fpu_pipe_valid_o = send && !is_divide(request_q.op);
  assign fpu_pipe_req_o = request_q;
  assign fpu_div_valid_o = send && is_divide(request_q.op);
  assign fpu_div_req_o = request_q;
  assign fpu_div_rsp_ready_o = 1'b1;

  // Result, held until W retires the op
  logic done_q;
  xlen_t result_q;
  fp_flags_t flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (flush_i || (w_retire_i && w_fpu_o)) begin
      done_q <= 1'b0;
    end else if (fpu_pipe_valid_i || fpu_div_rsp_valid_i) begin
      done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fpu_pipe_valid_i) begin
      result_q <= fpu_pipe_rsp_i.result;
      flags_q  <= fpu_pipe_rsp_i.flags;
    end else if (fpu_div_rsp_valid_i) begin
      result_q <= fpu_div_rsp_i.result;
      flags_q  <= fpu_div_rsp_i.flags;
    end
  end

  // Only a few fields of the stage entries are needed here
  logic unused_fields;
  assign unused_fields = ^{fpu_pipe_rsp_i.tag, fpu_div_rsp_i.tag, e1_i, w_i};

  // W: wait for the result, then write the FP file or hand the value to the
  // integer write. A single-format load is NaN-boxed here.
  logic w_fp_load;

  assign w_fpu_o = w_i.valid && w_i.uop.unit == UnitFpu && !w_i.uop.exception.valid;
  assign w_fp_load = w_i.valid && w_i.uop.unit == UnitLsu && w_i.uop.rd_fp;
  assign w_wait_o = w_fpu_o && !done_q;

  always_comb begin
    w_value_o = result_q;
    if (w_fp_load) begin
      w_value_o = w_i.uop.mem_size == Size4 ? {32'hFFFF_FFFF, w_i.result[31:0]} : w_i.result;
    end
  end

  assign write_valid_o = w_retire_i && w_i.uop.rd_fp && w_i.uop.rd_write && !w_i.uop.exception.valid;
  assign write_addr_o = w_i.uop.rd;
  assign write_data_o = w_value_o;

  // Flags accrue at retire, which is never speculative for an FP op
  assign flags_valid_o = w_retire_i && w_fpu_o;
  assign flags_o = flags_q;
  assign fp_dirty_o = write_valid_o || (flags_valid_o && flags_q != '0);

  `MLN_ASSERT(divider_idle_at_send, fpu_div_valid_o |-> fpu_div_ready_i, clk_i, rst_ni)
  `MLN_ASSERT(one_result_per_op, fpu_pipe_valid_i |-> !fpu_div_rsp_valid_i, clk_i, rst_ni)
  `MLN_ASSERT(result_only_when_waited_for, fpu_pipe_valid_i || fpu_div_rsp_valid_i |-> !done_q, clk_i,
              rst_ni)

endmodule
