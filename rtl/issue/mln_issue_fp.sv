// FP side of the issue stage

`include "mln_assert.svh"

// F and D instructions issue like integer ones, at most one per pair. An FP
// operand comes from the FP file (BRF for the NA operands of a replay), or from
// the result register of a producer in W or of a divide that has finished. Any
// other FP op in flight that writes it holds the consumer. A pipelined FPU op
// enters stage 1 of the FPU in the issue cycle, so its result is registered by
// the time it reaches W. Divide and square root start from E1, retire at W with
// their destination still busy, and write later through the FP port when W
// leaves it free. Flags of speculative ops are kept per epoch and reach fflags
// at the commit.
module mln_issue_fp (
    input logic clk_i,
    input logic rst_ni,

    // Decode check
    input  mln_pkg::uop_t [mln_pipe_pkg::NumSlots-1:0] uop_i,
    output mln_pkg::uop_t [mln_pipe_pkg::NumSlots-1:0] uop_o,
    input  logic          [                       1:0] fs_i,
    input  logic          [                       2:0] frm_i,

    // Issuing pair after thread select
    input  mln_pkg::uop_t                           issue_uop_i   [mln_pipe_pkg::NumSlots],
    input  logic                                    behind_i,
    input  mln_pkg::dq_entry_t                      replay_entry_i,
    input  mln_pkg::na_tag_t                        replay_tag_i,
    input  logic          [mln_pipe_pkg::NumSlots-1:0] take_i,
    input  mln_pkg::xlen_t                          int_value_i   [mln_pipe_pkg::NumSlots],
    input  logic                                    int_na_i      [mln_pipe_pkg::NumSlots],
    input  logic                                    int_ready_i   [mln_pipe_pkg::NumSlots],
    output logic          [mln_pipe_pkg::NumSlots-1:0] fp_o,
    output logic          [mln_pipe_pkg::NumSlots-1:0] ready_o,
    output mln_pkg::xlen_t                          operand_o     [3],
    output logic                                    na_o          [3],

    // FP register file
    output logic                      read_behind_o,
    output mln_pkg::reg_index_t [2:0] read_addr_o,
    input  mln_pkg::xlen_t      [2:0] read_data_i,
    input  logic                [2:0] read_na_i,
    output logic                      write_valid_o,
    output mln_pkg::reg_index_t       write_addr_o,
    output mln_pkg::xlen_t            write_data_o,
    output logic                      write_na_o,
    output mln_pkg::na_tag_t          write_tag_o,
    output logic                      merge_valid_o,
    output mln_pkg::reg_index_t       merge_addr_o,
    output mln_pkg::xlen_t            merge_data_o,
    output mln_pkg::na_tag_t          merge_tag_o,
    output logic                      take_include_o,

    // Pipeline
    input logic                      advance_i,
    input logic                      shadow_i,
    input logic                      e1_killed_i[mln_pipe_pkg::NumSlots],
    input logic                      e2_killed_i[mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t e1_i[mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t e2_i[mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t e3_i[mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t w_i [mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::fp_writer_t  w_fp_writer_next_i,

    // W decisions and results
    input  logic             [mln_pipe_pkg::NumSlots-1:0] retire_i,
    input  logic             [mln_pipe_pkg::NumSlots-1:0] rd_write_i,
    input  logic             [mln_pipe_pkg::NumSlots-1:0] rd_na_i,
    input  mln_pkg::na_tag_t [mln_pipe_pkg::NumSlots-1:0] rd_tag_i,
    input  logic             [mln_pipe_pkg::NumSlots-1:0] merge_i,
    input  logic             [mln_pipe_pkg::NumSlots-1:0] take_include_i,
    input  logic             [mln_pipe_pkg::NumSlots-1:0] record_i,
    input  logic             [mln_pipe_pkg::NumSlots-1:0] record_speculative_i,
    input  mln_pkg::epoch_t  [mln_pipe_pkg::NumSlots-1:0] record_epoch_i,
    output logic             [mln_pipe_pkg::NumSlots-1:0] w_fpu_o,
    output logic             [mln_pipe_pkg::NumSlots-1:0] w_fp_value_o,
    output mln_pkg::xlen_t   [mln_pipe_pkg::NumSlots-1:0] w_value_o,

    // Divide in flight, and its late register write for the trace
    input  logic                int_div_writing_i,
    output logic                divide_outstanding_o,
    output logic                divide_older_pending_o,
    output logic                divide_behind_pending_o,
    output mln_pkg::na_tag_t    divide_tag_o,
    output logic                divide_complete_o,
    output mln_pkg::reg_index_t divide_rd_o,
    output mln_pkg::xlen_t      divide_value_o,
    output mln_pkg::seq_t       divide_seq_o,

    // FPU
    output logic              fpu_hold_o,
    output logic              fpu_div_flush_o,
    output logic              fpu_pipe_valid_o,
    output mln_pkg::fpu_req_t fpu_pipe_req_o,
    input  logic              fpu_pipe_valid_i,
    input  mln_pkg::fpu_rsp_t fpu_pipe_rsp_i,
    output logic              fpu_div_valid_o,
    input  logic              fpu_div_ready_i,
    output mln_pkg::fpu_req_t fpu_div_req_o,
    input  logic              fpu_div_rsp_valid_i,
    output logic              fpu_div_rsp_ready_o,
    input  mln_pkg::fpu_rsp_t fpu_div_rsp_i,

    // Speculation control and the privilege unit
    input  mln_pkg::spec_ctl_t spec_ctl_i,
    output logic               fp_dirty_o,
    output logic               flags_valid_o,
    output mln_pkg::fp_flags_t flags_o,

    // Performance events
    output mln_pkg::hpm_increments_t hpm_o
);

  import mln_pkg::*;

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;
  localparam int unsigned NumOperands = 3;
  localparam logic [2:0] RmDynamic = 3'd7;
  localparam logic [2:0] RmLargest = 3'd4;
  localparam logic [1:0] FsOff = 2'd0;

  typedef mln_pipe_pkg::pipe_entry_t entry_t;

  function automatic logic is_divide(fpu_op_e op);
    return op inside {FpuDiv, FpuSqrt};
  endfunction

  function automatic logic is_fpu(unit_e unit, logic exception);
    return unit == UnitFpu && !exception;
  endfunction

  // In-flight FP destinations, from the stage registers
  typedef struct packed {
    logic       valid;
    logic       rd_fp;
    logic       rd_write;
    reg_index_t rd;
  } writer_t;

  function automatic logic writes_fp(writer_t writer, reg_index_t register);
    return writer.valid && writer.rd_fp && writer.rd_write && writer.rd == register;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode check: FS and the dynamic rounding mode
  // ---------------------------------------------------------------------------

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_check
    logic has_fp;
    logic illegal;

    assign has_fp = uop_i[slot].valid &&
        (uop_i[slot].rs1_fp || uop_i[slot].rs2_fp || uop_i[slot].rs3_fp || uop_i[slot].rd_fp);
    assign illegal = fs_i == FsOff ||
        (uop_i[slot].unit == UnitFpu && uop_i[slot].fp_rm == RmDynamic && frm_i > RmLargest);

    always_comb begin
      uop_o[slot] = uop_i[slot];
      if (has_fp && !uop_i[slot].exception.valid && illegal) begin
        uop_o[slot].exception.valid = 1'b1;
        uop_o[slot].exception.cause = ExcIllegalInstr;
        uop_o[slot].exception.tval  = xlen_t'(uop_i[slot].insn);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  logic divide_outstanding;
  logic divide_retired;
  logic divide_rd_write;
  logic divide_behind;
  logic divide_rd_busy;
  logic divide_result_ready;
  reg_index_t divide_rd;

  logic [NumSlots-1:0] w_divide;
  logic [NumSlots-1:0] w_fp_load;
  logic [NumSlots-1:0] w_na;

  entry_t stage_entry[3*NumSlots];
  writer_t in_flight[3*NumSlots];
  logic [NumSlots-1:0] divide_at;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_stage_entry
    assign stage_entry[slot] = e1_i[slot];
    assign stage_entry[NumSlots+slot] = e2_i[slot];
    assign stage_entry[2*NumSlots+slot] = e3_i[slot];
  end

  for (genvar index = 0; index < 3 * NumSlots; index++) begin : gen_in_flight
    assign in_flight[index] = '{
            valid: stage_entry[index].valid,
            rd_fp: stage_entry[index].uop.rd_fp,
            rd_write: stage_entry[index].uop.rd_write,
            rd: stage_entry[index].uop.rd
        };
  end

  // Divides in E1
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_divide_at
    assign divide_at[slot] = e1_i[slot].valid &&
        is_fpu(e1_i[slot].uop.unit, e1_i[slot].uop.exception.valid) &&
        is_divide(e1_i[slot].uop.fpu_op);
  end

  // Bypass sources: the one W slot with an FP destination, and a finished
  // divide. Both values sit in registers (the FPU output register, the W load
  // result, the divider response), so the bypass adds one select behind the
  // register-file read and nothing in front of it.
  mln_pipe_pkg::fp_writer_t w_fp_writer_q;
  mln_pipe_pkg::fp_writer_t w_fp_writer_now;
  logic w_fp_slot;
  logic w_fp_writer;
  logic w_fp_source;
  logic w_fp_na;
  xlen_t w_fp_value;

  // The W writer is registered from the next W state, so that the compare
  // with the issuing sources starts at a flop. The shadow cycle clears the W
  // valids after the edge, so it is applied here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_fp_writer_q <= '0;
    end else begin
      w_fp_writer_q <= w_fp_writer_next_i;
    end
  end

  mln_pipe_pkg::fp_writer_t w_fp_writer_slot[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_fp_writer
    assign w_fp_writer_slot[slot] = mln_pipe_pkg::fp_writer(
        w_i[slot].valid,
        w_i[slot].uop.unit,
        w_i[slot].uop.fpu_op,
        w_i[slot].uop.exception.valid,
        w_i[slot].uop.rd_fp,
        w_i[slot].uop.rd_write,
        w_i[slot].uop.rd,
        w_i[slot].behind,
        1'(slot)
    );
  end

  assign w_fp_writer_now = (w_i[0].valid && w_i[0].uop.rd_fp) ? w_fp_writer_slot[0] :
      w_fp_writer_slot[1];
  assign w_fp_slot = w_fp_writer_q.slot;
  assign w_fp_writer = w_fp_writer_q.writer && !shadow_i;
  assign w_fp_source = w_fp_writer_q.registered;
  assign w_fp_na = mln_pipe_pkg::result_na(
      w_i[w_fp_slot].na_a, w_i[w_fp_slot].na_b, w_i[w_fp_slot].na_c, w_i[w_fp_slot].deferred
  );
  assign w_fp_value = w_value_o[w_fp_slot];

  // The divider holds its response until the FP port takes it, and nothing
  // else may write the divide's rd meanwhile, so the response register already
  // has the value the register will get
  assign divide_result_ready = divide_rd_busy && divide_retired && fpu_div_rsp_valid_i;

  // An FP operand is taken from W or from the divide when that producer is of
  // the consumer's own thread. Any other FP writer in flight holds it, even one
  // of the other thread. The integer source of a move or conversion comes
  // through the integer bypass, from registered results only.
  logic [NumOperands-1:0] forward_w[NumSlots];
  logic [NumOperands-1:0] forward_divide[NumSlots];
  logic [NumOperands-1:0] match_w[NumSlots];
  logic [NumOperands-1:0] match_divide[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_ready
    uop_t uop;
    logic [NumOperands-1:0] uses_fp;
    logic [NumOperands-1:0] needs_read;
    logic [NumOperands-1:0] reads_fp;
    logic reads_int;
    reg_index_t source[NumOperands];
    logic blocked;

    assign uop = issue_uop_i[slot];
    assign fp_o[slot] = uop.valid && (uop.rs1_fp || uop.rs2_fp || uop.rs3_fp || uop.rd_fp);
    assign source[0] = uop.rs1;
    assign source[1] = uop.rs2;
    assign source[2] = uop.rs3;
    assign uses_fp[0] = uop.rs1_fp && uop.rs1_read;
    assign uses_fp[1] = uop.rs2_fp && uop.rs2_read;
    assign uses_fp[2] = uop.rs3_fp && uop.rs3_read;
    assign needs_read[0] = !behind_i || replay_entry_i.rs1_na;
    assign needs_read[1] = !behind_i || replay_entry_i.rs2_na;
    assign needs_read[2] = !behind_i || replay_entry_i.rs3_na;
    assign reads_fp = uses_fp & needs_read;
    assign reads_int = is_fpu(uop.unit, uop.exception.valid) && !uop.rs1_fp && uop.rs1_read && uop.rs1 != '0 &&
        (!behind_i || replay_entry_i.rs1_na);

    for (genvar operand = 0; operand < NumOperands; operand++) begin : gen_source
      assign match_w[slot][operand] = uses_fp[operand] && w_fp_writer &&
          w_fp_writer_q.rd == source[operand];
      assign match_divide[slot][operand] = uses_fp[operand] && divide_rd_busy &&
          divide_rd == source[operand];
      assign forward_w[slot][operand] = match_w[slot][operand] && needs_read[operand];
      assign forward_divide[slot][operand] = match_divide[slot][operand] && needs_read[operand];
    end

    // Nothing reads or writes the rd of a divide until its result is in
    always_comb begin
      blocked = 1'b0;
      for (int unsigned index = 0; index < 3 * NumSlots; index++) begin
        for (int unsigned operand = 0; operand < NumOperands; operand++) begin
          blocked = blocked || (reads_fp[operand] && writes_fp(in_flight[index], source[operand]));
        end
      end
      for (int unsigned operand = 0; operand < NumOperands; operand++) begin
        blocked = blocked || (forward_w[slot][operand] &&
            !(w_fp_source && w_fp_writer_q.behind == behind_i));
        blocked = blocked || (forward_divide[slot][operand] &&
            !(divide_result_ready && divide_behind == behind_i));
      end
      blocked = blocked || (uop.rd_fp && uop.rd_write && divide_rd_busy && divide_rd == uop.rd);
      blocked = blocked || (reads_int && !int_ready_i[slot]);
      if (is_fpu(uop.unit, uop.exception.valid) && is_divide(uop.fpu_op)) begin
        blocked = blocked || divide_outstanding || !fpu_div_ready_i;
      end
    end

    assign ready_o[slot] = !fp_o[slot] || !blocked;

    logic unused_uop;
    assign unused_uop = ^uop;
  end

  // The one FP instruction of the pair reads the FP file. A replay issues
  // alone with slot 1 empty, so the slot needs no thread.
  logic fp_slot;
  uop_t fp_uop;

  assign fp_slot = !fp_o[0];
  assign fp_uop = issue_uop_i[fp_slot];
  assign read_behind_o = behind_i;
  assign read_addr_o[0] = fp_uop.rs1;
  assign read_addr_o[1] = fp_uop.rs2;
  assign read_addr_o[2] = fp_uop.rs3;

  logic unused_fp_uop;
  assign unused_fp_uop = ^fp_uop;

  xlen_t fp_value[NumOperands];
  logic fp_na[NumOperands];
  logic [NumOperands-1:0] fp_used;
  logic [NumOperands-1:0] entry_ready;
  xlen_t entry_value[NumOperands];

  assign fp_used[0] = fp_uop.rs1_fp && fp_uop.rs1_read;
  assign fp_used[1] = fp_uop.rs2_fp && fp_uop.rs2_read;
  assign fp_used[2] = fp_uop.rs3_fp && fp_uop.rs3_read;
  assign entry_ready[0] = behind_i && !replay_entry_i.rs1_na;
  assign entry_ready[1] = behind_i && !replay_entry_i.rs2_na;
  assign entry_ready[2] = behind_i && !replay_entry_i.rs3_na;
  assign entry_value[0] = replay_entry_i.rs1_value;
  assign entry_value[1] = replay_entry_i.rs2_value;
  assign entry_value[2] = replay_entry_i.rs3_value;

  // Operand select: DQ entry, W, divide, register file
  for (genvar operand = 0; operand < NumOperands; operand++) begin : gen_operand
    logic from_w;
    logic from_divide;
    logic value_from_w;
    logic value_from_divide;
    xlen_t forward_value;

    assign from_w = forward_w[fp_slot][operand];
    assign from_divide = forward_divide[fp_slot][operand] && !from_w;

    // The DQ entry's operand is selected last and wins whenever the replay
    // has one, so the value select can leave the thread out of its compares
    assign value_from_w = match_w[fp_slot][operand];
    assign value_from_divide = match_divide[fp_slot][operand];
    assign forward_value = value_from_w ? w_fp_value :
        (value_from_divide ? fpu_div_rsp_i.result : read_data_i[operand]);
    assign fp_value[operand] = entry_ready[operand] ? entry_value[operand] : forward_value;

    assign fp_na[operand] = fp_used[operand] &&
        (from_w ? w_fp_na : (!from_divide && read_na_i[operand]));

    `MLN_ASSERT(forward_one_producer,
                take_i[fp_slot] && fp_o[fp_slot] |-> !(forward_w[fp_slot][operand] &&
                forward_divide[fp_slot][operand]),
                clk_i, rst_ni)
    `MLN_ASSERT(forward_from_result,
                take_i[fp_slot] && fp_o[fp_slot] && from_w && !w_fp_na &&
                w_fpu_o[w_fp_slot] |-> fpu_pipe_valid_i,
                clk_i, rst_ni)
  end

  // Operand a is the integer source for moves and conversions to FP
  xlen_t int_value;
  logic int_na;

  assign int_value = (behind_i && !replay_entry_i.rs1_na) ? replay_entry_i.rs1_value :
      int_value_i[fp_slot];
  assign int_na = fp_uop.rs1_read && fp_uop.rs1 != '0 && int_na_i[fp_slot];
  assign operand_o[0] = fp_uop.rs1_fp ? fp_value[0] : int_value;
  assign na_o[0] = fp_uop.rs1_fp ? fp_na[0] : int_na;
  assign operand_o[1] = fp_value[1];
  assign na_o[1] = fp_na[1];
  assign operand_o[2] = fp_value[2];
  assign na_o[2] = fp_na[2];

  fpu_req_t request;

  always_comb begin
    request = '0;
    request.op = fp_uop.fpu_op;
    request.fp_double = fp_uop.fp_double;
    request.int_word = fp_uop.word;
    request.int_unsigned = fp_uop.mem_unsigned;
    request.rm = fp_uop.fp_rm == RmDynamic ? frm_i : fp_uop.fp_rm;
    request.operand_a = operand_o[0];
    request.operand_b = operand_o[1];
    request.operand_c = operand_o[2];
  end

  logic issue_fpu;
  logic issue_na;

  assign issue_fpu = take_i[fp_slot] && is_fpu(fp_uop.unit, fp_uop.exception.valid);
  assign issue_na = na_o[0] || na_o[1] || na_o[2];

  // Pipelined ops enter stage 1 now, which runs alongside the E1 register
  assign fpu_hold_o = !advance_i;
  assign fpu_pipe_valid_o = issue_fpu && !is_divide(fp_uop.fpu_op) && !issue_na;
  assign fpu_pipe_req_o = request;

  // Divide and square root leave from E1, from a registered request
  fpu_req_t divide_request_q;

  always_ff @(posedge clk_i) begin
    if (issue_fpu && is_divide(fp_uop.fpu_op)) begin
      divide_request_q <= request;
    end
  end

  logic [NumSlots-1:0] e1_divide;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_e1_divide
    assign e1_divide[slot] = divide_at[slot] &&
        !(e1_i[slot].na_a || e1_i[slot].na_b || e1_i[slot].na_c);
  end

  assign fpu_div_valid_o = (|e1_divide) && advance_i;
  assign fpu_div_req_o = divide_request_q;

  // ---------------------------------------------------------------------------
  // W
  // ---------------------------------------------------------------------------

  fp_flags_t w_flags[NumSlots];

  // A single-format load is NaN-boxed here
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_w
    assign w_fpu_o[slot] = w_i[slot].valid &&
        is_fpu(w_i[slot].uop.unit, w_i[slot].uop.exception.valid);
    assign w_divide[slot] = w_fpu_o[slot] && is_divide(w_i[slot].uop.fpu_op);
    assign w_fp_load[slot] = w_i[slot].valid && w_i[slot].uop.unit == UnitLsu &&
        w_i[slot].uop.rd_fp;
    assign w_na[slot] = w_i[slot].na_a || w_i[slot].na_b || w_i[slot].na_c;
    assign w_fp_value_o[slot] = (w_fpu_o[slot] && !w_divide[slot]) || w_fp_load[slot];
    assign w_value_o[slot] = w_fp_load[slot] ? (w_i[slot].uop.mem_size == Size4 ?
        {32'hFFFF_FFFF, w_i[slot].result[31:0]} : w_i[slot].result) : fpu_pipe_rsp_i.result;
    assign w_flags[slot] = w_divide[slot] ? '0 : fpu_pipe_rsp_i.flags;
  end

  // The FP register port serves the one W slot with an FP destination, the
  // one the forward reads. A divide that retires leaves its rd to the
  // completion below.
  logic w_write;
  logic w_merge;

  assign w_write = rd_write_i[w_fp_slot] && w_i[w_fp_slot].uop.rd_fp &&
      !(w_divide[w_fp_slot] && !rd_na_i[w_fp_slot]);
  assign w_merge = merge_i[w_fp_slot] && w_i[w_fp_slot].uop.rd_fp && !w_divide[w_fp_slot];

  // ---------------------------------------------------------------------------
  // Divide completion
  // ---------------------------------------------------------------------------

  logic divide_issue;
  logic divide_drop;
  logic divide_retire;
  logic divide_slot;
  logic divide_write;
  logic unused_divide_port;
  logic divide_completing;
  logic divide_discarded;
  logic divide_recorded;

  assign divide_issue = issue_fpu && is_divide(fp_uop.fpu_op);

  // A divide behind a mispredicted branch dies in E1 or in E2
  logic divide_killed;

  always_comb begin
    divide_killed = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      divide_killed = divide_killed ||
          (e1_killed_i[slot] && is_fpu(e1_i[slot].uop.unit, e1_i[slot].uop.exception.valid) &&
           is_divide(e1_i[slot].uop.fpu_op)) ||
          (e2_killed_i[slot] && is_fpu(e2_i[slot].uop.unit, e2_i[slot].uop.exception.valid) &&
           is_divide(e2_i[slot].uop.fpu_op));
    end
  end
  assign divide_slot = !w_divide[0];
  assign divide_retire = retire_i[divide_slot] && w_divide[divide_slot];

  // A divide that read an NA operand was never sent and leaves W by deferring
  assign divide_drop = w_divide[divide_slot] && rd_write_i[divide_slot] && rd_na_i[divide_slot];

  logic   divide_speculative;
  epoch_t divide_epoch;

  // The integer divider writes its late value in the same cycle, so wait for
  // the one trace record
  mln_issue_scoreboard #(
      .HasZero(1'b0)
  ) u_divide_scoreboard (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .div_issue_i         (divide_issue),
      .issue_rd_i          (fp_uop.rd),
      .issue_rd_write_i    (fp_uop.rd_write),
      .issue_behind_i      (behind_i),
      .issue_tag_i         (replay_tag_i),
      .kill_e1_i           (divide_killed),
      .flush_i             (shadow_i),
      .drop_i              (divide_drop),
      .div_retire_i        (divide_retire),
      .retire_speculative_i(record_speculative_i[divide_slot]),
      .retire_epoch_i      (record_epoch_i[divide_slot]),
      .retire_seq_i        (w_i[divide_slot].seq),
      .retire_recorded_i   (record_i[divide_slot]),
      .spec_ctl_i          (spec_ctl_i),
      .rsp_valid_i         (fpu_div_rsp_valid_i),
      .rsp_ready_o         (fpu_div_rsp_ready_o),
      .port_busy_i         ({1'b1, w_write || w_merge || int_div_writing_i}),
      .write_valid_o       (divide_write),
      .write_port_o        (unused_divide_port),
      .outstanding_o       (divide_outstanding),
      .retired_o           (divide_retired),
      .rd_o                (divide_rd),
      .rd_write_o          (divide_rd_write),
      .behind_o            (divide_behind),
      .speculative_o       (divide_speculative),
      .epoch_o             (divide_epoch),
      .tag_o               (divide_tag_o),
      .seq_o               (divide_seq_o),
      .completing_o        (divide_completing),
      .discarded_o         (divide_discarded),
      .recorded_o          (divide_recorded),
      .divider_flush_o     (fpu_div_flush_o)
  );

  assign divide_rd_busy = divide_outstanding && divide_rd_write;
  assign divide_outstanding_o = divide_outstanding;
  assign divide_rd_o = divide_rd;
  assign divide_value_o = fpu_div_rsp_i.result;
  assign divide_complete_o = divide_write && divide_recorded;

  // A checkpoint waits for an older divide, and a replayed one holds the
  // commit of its epoch until it has merged
  assign divide_older_pending_o = divide_outstanding && !divide_behind &&
      (divide_retired || (w_divide[0] && !w_i[0].behind));
  assign divide_behind_pending_o = divide_outstanding && divide_behind && divide_retired &&
      !divide_discarded;

  // Register port: the W slot, or the divide result when W leaves it free
  always_comb begin
    write_valid_o = w_write;
    write_addr_o = w_i[w_fp_slot].uop.rd;
    write_data_o = w_value_o[w_fp_slot];
    write_na_o = rd_na_i[w_fp_slot];
    write_tag_o = rd_tag_i[w_fp_slot];
    take_include_o = take_include_i[w_fp_slot];
    merge_valid_o = w_merge;
    merge_addr_o = w_i[w_fp_slot].uop.rd;
    merge_data_o = w_value_o[w_fp_slot];
    merge_tag_o = w_i[w_fp_slot].tag;
    if (divide_write && !divide_behind) begin
      write_valid_o = 1'b1;
      write_addr_o = divide_rd;
      write_data_o = fpu_div_rsp_i.result;
      write_na_o = 1'b0;
      write_tag_o = '0;
      take_include_o = 1'b1;
    end
    if (divide_write && divide_behind) begin
      merge_valid_o = 1'b1;
      merge_addr_o = divide_rd;
      merge_data_o = fpu_div_rsp_i.result;
      merge_tag_o = divide_tag_o;
    end
  end

  // Flags of the divide go to the epoch it retired in, or straight to fflags
  // once that epoch has committed
  logic divide_flags;

  assign divide_flags = divide_completing && divide_recorded && !divide_discarded;

  // ---------------------------------------------------------------------------
  // Accrued flags and FS, per epoch while speculative
  // ---------------------------------------------------------------------------

  logic [NumSlots-1:0] slot_work;
  fp_flags_t slot_flags[NumSlots];
  logic now_valid;
  fp_flags_t now_flags;
  logic now_dirty;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_work
    logic flags_here;

    assign flags_here = retire_i[slot] && w_fpu_o[slot];
    assign slot_flags[slot] = flags_here ? w_flags[slot] : '0;
    // Any retired FPU op counts as FP work, as it does without speculation
    assign slot_work[slot] = record_i[slot] &&
        ((w_i[slot].uop.rd_fp && w_i[slot].uop.rd_write) || flags_here);
  end

  always_comb begin
    now_valid = 1'b0;
    now_flags = '0;
    now_dirty = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (record_i[slot] && !record_speculative_i[slot]) begin
        now_valid = now_valid || w_fpu_o[slot];
        now_flags = now_flags | slot_flags[slot];
        now_dirty = now_dirty || slot_work[slot];
      end
    end
    if (divide_flags && !divide_speculative) begin
      now_valid = 1'b1;
      now_flags = now_flags | fpu_div_rsp_i.flags;
      now_dirty = now_dirty || fpu_div_rsp_i.flags != '0;
    end
  end

  fp_flags_t epoch_flags_q[NumEpochs];
  fp_flags_t epoch_flags_next[NumEpochs];
  logic [NumEpochs-1:0] epoch_dirty_q;
  logic [NumEpochs-1:0] epoch_dirty_next;

  for (genvar epoch = 0; epoch < NumEpochs; epoch++) begin : gen_epoch
    always_comb begin
      epoch_flags_next[epoch] = epoch_flags_q[epoch];
      epoch_dirty_next[epoch] = epoch_dirty_q[epoch];
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (record_i[slot] && record_speculative_i[slot] &&
            record_epoch_i[slot] == epoch_t'(epoch)) begin
          epoch_flags_next[epoch] = epoch_flags_next[epoch] | slot_flags[slot];
          epoch_dirty_next[epoch] = epoch_dirty_next[epoch] || slot_work[slot];
        end
      end
      if (divide_flags && divide_speculative && divide_epoch == epoch_t'(epoch)) begin
        epoch_flags_next[epoch] = epoch_flags_next[epoch] | fpu_div_rsp_i.flags;
        epoch_dirty_next[epoch] = epoch_dirty_next[epoch] || fpu_div_rsp_i.flags != '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_flags_q[epoch] <= '0;
        epoch_dirty_q[epoch] <= 1'b0;
      end else if ((spec_ctl_i.fail && spec_ctl_i.fail_epochs[epoch]) ||
                   (spec_ctl_i.commit && spec_ctl_i.commit_epoch == epoch_t'(epoch))) begin
        epoch_flags_q[epoch] <= '0;
        epoch_dirty_q[epoch] <= 1'b0;
      end else begin
        epoch_flags_q[epoch] <= epoch_flags_next[epoch];
        epoch_dirty_q[epoch] <= epoch_dirty_next[epoch];
      end
    end
  end

  // The commit of an epoch reaches fflags one cycle later, long before a CSR
  // instruction behind it can read them. An epoch without FP flags sends
  // nothing, because most epochs run with FS off.
  logic commit_valid_q;
  fp_flags_t commit_flags_q;
  logic commit_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      commit_flags_q <= '0;
      commit_dirty_q <= 1'b0;
    end else begin
      commit_valid_q <= spec_ctl_i.commit && epoch_flags_next[spec_ctl_i.commit_epoch] != '0;
      commit_flags_q <= spec_ctl_i.commit ? epoch_flags_next[spec_ctl_i.commit_epoch] : '0;
      commit_dirty_q <= spec_ctl_i.commit && epoch_dirty_next[spec_ctl_i.commit_epoch];
    end
  end

  assign flags_valid_o = now_valid || commit_valid_q;
  assign flags_o = now_flags | commit_flags_q;
  assign fp_dirty_o = now_dirty || commit_dirty_q;

  // ---------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------

  // The divider's ready is a flop that is low exactly while it holds an
  // operation or its result, so the busy event needs no flop of its own
  logic fma_issue;

  assign fma_issue = fpu_pipe_valid_o && advance_i && !shadow_i &&
      fp_uop.fpu_op inside {FpuMadd, FpuMsub, FpuNmsub, FpuNmadd, FpuAdd, FpuSub, FpuMul, FpuCvtFF,
                            FpuCvtIF};

  always_comb begin
    hpm_o = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      hpm_o[HpmFpRetired] += HpmIncrementWidth'(record_i[slot] && w_fpu_o[slot]);
      hpm_o[HpmFpReplayed] += HpmIncrementWidth'(record_i[slot] && w_fpu_o[slot] && w_i[slot].behind);
    end
    hpm_o[HpmFpFmaIssued] = HpmIncrementWidth'(fma_issue);
    hpm_o[HpmFpDivBusy] = HpmIncrementWidth'(!fpu_div_ready_i);
  end

  // Only a few fields of the responses are needed here
  logic unused_fields;
  assign unused_fields = ^{fpu_pipe_rsp_i.tag, fpu_div_rsp_i.tag, replay_entry_i.uop,
                           replay_entry_i.sq_index, replay_entry_i.sq_age, replay_entry_i.poisoned,
                           replay_entry_i.poison_cause, replay_entry_i.seq,
                           replay_entry_i.mshr_wait, replay_entry_i.mshr_index};

  `MLN_ASSERT(w_fp_writer_mirrored,
              !shadow_i |-> w_fp_writer_q.writer == w_fp_writer_now.writer &&
              (!w_fp_writer_now.writer || w_fp_writer_q == w_fp_writer_now), clk_i, rst_ni)
  `MLN_ASSERT(one_fp_per_pair, !(fp_o[0] && fp_o[1] && take_i[1]), clk_i, rst_ni)
  `MLN_ASSERT(one_fp_writer_at_w, !(w_i[0].valid && w_i[0].uop.rd_fp && w_i[1].valid &&
              w_i[1].uop.rd_fp), clk_i, rst_ni)
  `MLN_ASSERT(divider_idle_at_send, fpu_div_valid_o |-> fpu_div_ready_i, clk_i, rst_ni)
  `MLN_ASSERT(replay_from_slot0, behind_i |-> !take_i[1], clk_i, rst_ni)
  `MLN_ASSERT(replay_alone, behind_i |-> !fp_o[1], clk_i, rst_ni)
  `MLN_COVER(cover_fp_divide_retire_at_commit,
             divide_retire && record_speculative_i[divide_slot] && spec_ctl_i.commit &&
             spec_ctl_i.commit_epoch == record_epoch_i[divide_slot], clk_i, rst_ni)
  `MLN_ASSERT(one_divide_retired, divide_retire |-> !(retire_i[0] && w_divide[0] && retire_i[1] &&
              w_divide[1]), clk_i, rst_ni)
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_result_check
    `MLN_ASSERT(pipe_result_at_w,
                w_fpu_o[slot] && !w_divide[slot] && !w_na[slot] |-> fpu_pipe_valid_i,
                clk_i, rst_ni)
  end

endmodule
