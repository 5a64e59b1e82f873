// Register read and operand bypass for the issuing pair

`include "mln_assert.svh"

// Lists every in-flight result, youngest first, with the point at which a
// consumer can read it, and runs the bypass select for the four source
// operands of the pair. Slot 1 also sees slot 0 of its own pair, whose ALU
// result it can only take on the late ALU (the cascade). The integer source of
// an FPU op has a select of its own that sees registered results only.
module mln_issue_operands (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::uop_t             uop_i[mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t e1_i [mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t e2_i [mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t e3_i [mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t w_i  [mln_pipe_pkg::NumSlots],

    input mln_pkg::xlen_t e1_result_i  [mln_pipe_pkg::NumSlots],
    input mln_pkg::xlen_t late_result_i,

    // FPU ops in W with an integer destination, and the FPU output register
    input logic           [mln_pipe_pkg::NumSlots-1:0] w_fpu_i,
    input mln_pkg::xlen_t                              fpu_result_i,

    // Thread of the issuing pair, and the NA flags of the E1 and E2 results
    // after their own operand pickup
    input logic behind_i,
    input logic e1_na_i[mln_pipe_pkg::NumSlots],
    input logic e2_na_i[mln_pipe_pkg::NumSlots],

    input logic                div_outstanding_i,
    input mln_pkg::reg_index_t div_rd_i,
    input logic                div_rd_write_i,
    input logic                div_completing_i,
    input mln_pkg::xlen_t      div_result_i,
    input logic                div_behind_i,

    output mln_pkg::reg_index_t [mln_pipe_pkg::NumReadPorts-1:0] rf_read_addr_o,
    input  mln_pkg::xlen_t      [mln_pipe_pkg::NumReadPorts-1:0] rf_read_data_i,
    input  logic                [mln_pipe_pkg::NumReadPorts-1:0] rf_read_na_i,

    output mln_pkg::xlen_t             value_o      [mln_pipe_pkg::NumSlots][2],
    output logic                       na_o         [mln_pipe_pkg::NumSlots][2],
    output mln_pipe_pkg::operand_src_e source_o     [mln_pipe_pkg::NumSlots][2],
    output logic                       ready_now_o  [mln_pipe_pkg::NumSlots],
    output logic                       ready_e1_o   [mln_pipe_pkg::NumSlots],
    output logic                       ready_e2_o   [mln_pipe_pkg::NumSlots],
    output logic                       cascade_o,
    output logic                       memory_wait_o,

    // Operand a for an FPU op, which starts on it in the issue cycle
    output mln_pkg::xlen_t fpu_value_o[mln_pipe_pkg::NumSlots],
    output logic           fpu_na_o   [mln_pipe_pkg::NumSlots],
    output logic           fpu_ready_o[mln_pipe_pkg::NumSlots]
);

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  // Bypass producers, youngest first
  mln_pipe_pkg::producer_t producers[mln_pipe_pkg::NumProducers];
  mln_pkg::xlen_t producer_values[mln_pipe_pkg::NumProducers];

  // The eight stage slots, youngest first, with when their result can be read
  localparam int unsigned NumInFlight = 4 * NumSlots;

  mln_pipe_pkg::pipe_entry_t in_flight[NumInFlight];
  mln_pkg::xlen_t in_flight_value[NumInFlight];
  logic in_flight_ready[NumInFlight];
  logic in_flight_na[NumInFlight];
  mln_pipe_pkg::operand_src_e in_flight_source[NumInFlight];
  logic in_flight_registered[NumInFlight];
  mln_pkg::xlen_t registered_value[NumInFlight];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_in_flight
    localparam int unsigned Index = NumSlots - 1 - slot;
    localparam mln_pipe_pkg::operand_src_e FromE3 =
        (Index == 0) ? mln_pipe_pkg::OperandE2FromE3Slot0 : mln_pipe_pkg::OperandE2FromE3Slot1;
    localparam mln_pipe_pkg::operand_src_e FromWInE2 =
        (Index == 0) ? mln_pipe_pkg::OperandE2FromW0 : mln_pipe_pkg::OperandE2FromW1;
    localparam mln_pipe_pkg::operand_src_e FromWInE1 =
        (Index == 0) ? mln_pipe_pkg::OperandE1FromW0 : mln_pipe_pkg::OperandE1FromW1;

    // E1 holds early results, and a late consumer takes a late result from E3
    assign in_flight[slot] = e1_i[Index];
    assign in_flight_value[slot] = e1_result_i[Index];
    assign in_flight_na[slot] = e1_na_i[Index];
    assign in_flight_ready[slot] = e1_i[Index].kind == mln_pipe_pkg::ResultEarly;
    assign in_flight_source[slot] =
        (e1_i[Index].kind == mln_pipe_pkg::ResultLate) ? FromE3 : mln_pipe_pkg::OperandReady;

    // E2 results, load and multiply only for a late consumer from W
    assign in_flight[NumSlots+slot] = e2_i[Index];
    assign in_flight_value[NumSlots+slot] = e2_i[Index].late ? late_result_i : e2_i[Index].result;
    assign in_flight_na[NumSlots+slot] = e2_na_i[Index];
    assign in_flight_ready[NumSlots+slot] =
        e2_i[Index].kind inside {mln_pipe_pkg::ResultEarly, mln_pipe_pkg::ResultLate};
    assign in_flight_source[NumSlots+slot] =
        (e2_i[Index].kind == mln_pipe_pkg::ResultLong) ? FromWInE2 : mln_pipe_pkg::OperandReady;

    // E3 results, load and multiply picked up from W in E1
    assign in_flight[2*NumSlots+slot] = e3_i[Index];
    assign in_flight_value[2*NumSlots+slot] = e3_i[Index].result;
    assign in_flight_na[2*NumSlots+slot] = mln_pipe_pkg::result_na(
        e3_i[Index].na_a, e3_i[Index].na_b, e3_i[Index].na_c, e3_i[Index].deferred
    );
    assign in_flight_ready[2*NumSlots+slot] =
        e3_i[Index].kind inside {mln_pipe_pkg::ResultEarly, mln_pipe_pkg::ResultLate};
    assign in_flight_source[2*NumSlots+slot] =
        (e3_i[Index].kind == mln_pipe_pkg::ResultLong) ? FromWInE1 : mln_pipe_pkg::OperandReady;

    // W results except CSR reads. An FPU op with an integer destination
    // (moves, compares, fclass, conversions) has its result in the FPU output
    // register while it is in W and is readable there, though not before.
    logic w_fpu_result;

    assign w_fpu_result = w_fpu_i[Index] &&
        !(w_i[Index].uop.fpu_op inside {mln_pkg::FpuDiv, mln_pkg::FpuSqrt});
    assign in_flight[3*NumSlots+slot] = w_i[Index];
    assign in_flight_value[3*NumSlots+slot] = w_fpu_result ? fpu_result_i : w_i[Index].result;
    assign in_flight_na[3*NumSlots+slot] = mln_pipe_pkg::result_na(
        w_i[Index].na_a, w_i[Index].na_b, w_i[Index].na_c, w_i[Index].deferred
    );
    assign in_flight_ready[3*NumSlots+slot] =
        w_i[Index].kind != mln_pipe_pkg::ResultNone || w_fpu_result;
    assign in_flight_source[3*NumSlots+slot] = mln_pipe_pkg::OperandReady;

    // Registered results: E2 unless it ran on the late ALU, E3 and W
    assign in_flight_registered[slot] = 1'b0;
    assign in_flight_registered[NumSlots+slot] = !e2_i[Index].late;
    assign in_flight_registered[2*NumSlots+slot] = 1'b1;
    assign in_flight_registered[3*NumSlots+slot] = 1'b1;
    assign registered_value[slot] = '0;
    assign registered_value[NumSlots+slot] = e2_i[Index].result;
    assign registered_value[2*NumSlots+slot] = in_flight_value[2*NumSlots+slot];
    assign registered_value[3*NumSlots+slot] = in_flight_value[3*NumSlots+slot];
  end

  always_comb begin
    // Slot 0 of the issuing pair, for slot 1 only
    producers[mln_pipe_pkg::ProducerIssue] = '{
        write: uop_i[0].valid && uop_i[0].rd_write && !uop_i[0].rd_fp && uop_i[0].rd != '0,
        rd: uop_i[0].rd,
        ready: 1'b0,
        source:
        (
        uop_i[0].unit == mln_pkg::UnitAlu && !uop_i[0].exception.valid
        ) ?
        mln_pipe_pkg::OperandE2Cascade
        :
        mln_pipe_pkg::OperandReady,
        memory: mln_pipe_pkg::is_memory(uop_i[0].unit, uop_i[0].exception.valid),
        behind: behind_i,
        na: 1'b0
    };
    producer_values[mln_pipe_pkg::ProducerIssue] = '0;

    for (int unsigned position = 0; position < NumInFlight; position++) begin
      producers[mln_pipe_pkg::ProducerInFlight+position] = '{
          write:
          in_flight[position].valid
          &&
          in_flight[position].uop.rd_write
          &&
          !in_flight[position].uop.rd_fp
          &&
          in_flight[position].uop.rd
          != '0,
          rd: in_flight[position].uop.rd,
          ready: in_flight_ready[position],
          source:
          in_flight_ready[position]
          ?
          mln_pipe_pkg::OperandReady
          :
          in_flight_source[position],
          memory:
          mln_pipe_pkg::is_memory
          (
            in_flight[position].uop.unit, in_flight[position].uop.exception.valid
          ),
          behind: in_flight[position].behind,
          na: in_flight_na[position]
      };
      producer_values[mln_pipe_pkg::ProducerInFlight+position] = in_flight_value[position];
    end

    // Divide result, readable in the cycle it is written
    producers[mln_pipe_pkg::ProducerDivide] = '{
        write: div_outstanding_i && div_rd_write_i,
        rd: div_rd_i,
        ready: div_completing_i,
        source: mln_pipe_pkg::OperandReady,
        memory: 1'b0,
        behind: div_behind_i,
        na: 1'b0
    };
    producer_values[mln_pipe_pkg::ProducerDivide] = div_result_i;
  end

  // Bypass select for operands a and b of both slots
  mln_pipe_pkg::producer_t slot_producers[NumSlots][mln_pipe_pkg::NumProducers];
  logic operand_now[NumSlots][2];
  logic operand_e1[NumSlots][2];
  logic operand_e2[NumSlots][2];
  logic operand_memory_wait[NumSlots][2];

  // Slot 0 has no older slot in its pair
  always_comb begin
    slot_producers[0] = producers;
    slot_producers[0][mln_pipe_pkg::ProducerIssue].write = 1'b0;
    slot_producers[1] = producers;
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_operand
    assign rf_read_addr_o[2*slot]   = uop_i[slot].rs1;
    assign rf_read_addr_o[2*slot+1] = uop_i[slot].rs2;

    for (genvar operand = 0; operand < 2; operand++) begin : gen_bypass
      mln_issue_bypass u_bypass (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .rs_i         (operand == 0 ? uop_i[slot].rs1 : uop_i[slot].rs2),
          .rs_read_i    (operand == 0 ? uop_i[slot].rs1_read : uop_i[slot].rs2_read),
          .producers_i  (slot_producers[slot]),
          .values_i     (producer_values),
          .rf_value_i   (rf_read_data_i[2*slot+operand]),
          .rf_na_i      (rf_read_na_i[2*slot+operand]),
          .behind_i     (behind_i),
          .value_o      (value_o[slot][operand]),
          .na_o         (na_o[slot][operand]),
          .source_o     (source_o[slot][operand]),
          .ready_now_o  (operand_now[slot][operand]),
          .ready_e1_o   (operand_e1[slot][operand]),
          .ready_e2_o   (operand_e2[slot][operand]),
          .memory_wait_o(operand_memory_wait[slot][operand])
      );
    end
  end

  // The same select for operand a over registered results only. A youngest
  // producer whose value is not in a register yet (E1, the late ALU, slot 0
  // of the pair) is not ready, so the FPU op waits for it instead of putting
  // an ALU behind the FPU's first stage.
  mln_pipe_pkg::producer_t fpu_producers[NumSlots][mln_pipe_pkg::NumProducers];
  mln_pkg::xlen_t fpu_producer_values[mln_pipe_pkg::NumProducers];

  always_comb begin
    fpu_producer_values = producer_values;
    fpu_producer_values[mln_pipe_pkg::ProducerIssue] = '0;
    for (int unsigned position = 0; position < NumInFlight; position++) begin
      fpu_producer_values[mln_pipe_pkg::ProducerInFlight+position] = registered_value[position];
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      fpu_producers[slot] = slot_producers[slot];
      fpu_producers[slot][mln_pipe_pkg::ProducerIssue].ready = 1'b0;
      fpu_producers[slot][mln_pipe_pkg::ProducerIssue].source = mln_pipe_pkg::OperandReady;
      for (int unsigned position = 0; position < NumInFlight; position++) begin
        if (!in_flight_registered[position]) begin
          fpu_producers[slot][mln_pipe_pkg::ProducerInFlight+position].ready = 1'b0;
          fpu_producers[slot][mln_pipe_pkg::ProducerInFlight+position].source =
              mln_pipe_pkg::OperandReady;
        end
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_fpu_source
    mln_pipe_pkg::operand_src_e unused_source;
    logic unused_e1;
    logic unused_e2;
    logic unused_memory_wait;

    mln_issue_bypass u_bypass (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rs_i         (uop_i[slot].rs1),
        .rs_read_i    (uop_i[slot].rs1_read),
        .producers_i  (fpu_producers[slot]),
        .values_i     (fpu_producer_values),
        .rf_value_i   (rf_read_data_i[2*slot]),
        .rf_na_i      (rf_read_na_i[2*slot]),
        .behind_i     (behind_i),
        .value_o      (fpu_value_o[slot]),
        .na_o         (fpu_na_o[slot]),
        .source_o     (unused_source),
        .ready_now_o  (fpu_ready_o[slot]),
        .ready_e1_o   (unused_e1),
        .ready_e2_o   (unused_e2),
        .memory_wait_o(unused_memory_wait)
    );

    `MLN_ASSERT(fpu_source_ready_nests, fpu_ready_o[slot] |-> operand_now[slot][0], clk_i, rst_ni)
  end

  // Both operands of a slot together
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_ready
    assign ready_now_o[slot] = operand_now[slot][0] && operand_now[slot][1];
    assign ready_e1_o[slot]  = operand_e1[slot][0] && operand_e1[slot][1];
    assign ready_e2_o[slot]  = operand_e2[slot][0] && operand_e2[slot][1];
  end

  assign cascade_o = source_o[1][0] == mln_pipe_pkg::OperandE2Cascade ||
      source_o[1][1] == mln_pipe_pkg::OperandE2Cascade;
  assign memory_wait_o = operand_memory_wait[0][0] || operand_memory_wait[0][1];

  `MLN_ASSERT(
      no_cascade_into_slot0,
      source_o[0][0] != mln_pipe_pkg::OperandE2Cascade && source_o[0][1] != mln_pipe_pkg::OperandE2Cascade,
      clk_i, rst_ni)

endmodule
