// Debug mode: dcsr, dpc, dscratch and the entry and exit decisions

`include "mln_assert.svh"

// A halt request and the end of a single step are raised as an interrupt with
// cause DebugHaltCause, so they fail speculation and reach W like any other
// interrupt. At W this block decides from the trap request whether the trap
// enters debug mode (halt, step, ebreak with dcsr.ebreak*, trigger action 1)
// or, once in debug mode, only redirects to the debug module; in both cases
// the status CSRs are left alone. dret leaves debug mode and arms the step.
// The request to W comes from our own flops. It is made a cycle ahead from
// the next halt request, step state and interrupt pick, with the debug mode
// and step masks of the current cycle, which change only at a W decision
// that flushes. dcsr.mprven reads 0, so loads and stores in debug mode
// ignore MPRV. With MPRV applied, a halt taken while M-mode code runs with
// MPRV and a lower MPP would translate the ROM's accesses to the debug module
// and fault for good.
module mln_priv_debug (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  mln_priv_pkg::csr_addr_t csr_addr_i,
    input  mln_pkg::csr_op_e        csr_op_i,
    input  mln_pkg::xlen_t          csr_wdata_i,
    input  logic                    csr_write_i,
    output logic                    csr_hit_o,
    output mln_pkg::xlen_t          csr_rdata_o,
    output logic                    csr_blocked_o,

    input logic           debug_req_i,
    input mln_pkg::xlen_t dm_halt_addr_i,
    input mln_pkg::xlen_t dm_exception_addr_i,

    input mln_pkg::trap_req_t trap_req_i,
    input mln_pkg::priv_e     priv_i,
    input logic               dret_i,
    input logic               retired_i,

    // Interrupt for the next cycle as the other blocks pick it, and as W sees it
    input  logic       irq_next_pending_i,
    input  logic [4:0] irq_next_cause_i,
    input  logic       irq_wake_i,
    output logic       irq_pending_o,
    output logic [4:0] irq_cause_o,
    output logic       wfi_wake_o,

    output logic                   takes_trap_o,
    output logic                   target_o,
    output logic                   enter_o,
    output mln_pkg::debug_cause_e  cause_o,
    output mln_pkg::pc_t           trap_pc_o,
    output mln_pkg::pc_t           dpc_o,
    output mln_pkg::priv_e         resume_priv_o,
    output logic                   debug_mode_o,
    output logic                   step_o,
    output logic                   stop_counters_o
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  localparam int unsigned DpcWidth = XLen - 1;

  typedef logic [DpcWidth-1:0] dpc_t;

  localparam dcsr_t DcsrReset = '{prv: PrivM, cause: DebugCauseNone, default: '0};

  dcsr_t dcsr_q, dcsr_d;
  dpc_t dpc_q, dpc_d;
  xlen_t dscratch0_q, dscratch0_d;
  xlen_t dscratch1_q, dscratch1_d;
  logic debug_mode_q, debug_mode_d;
  logic step_active_q, step_active_d;
  logic step_done_q, step_done_d;

  // The request is registered where it enters, like the interrupt lines
  logic halt_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_request_q <= 1'b0;
    end else begin
      halt_request_q <= debug_req_i;
    end
  end

  // CSR read
  xlen_t csr_old;
  xlen_t csr_new;

  always_comb begin
    csr_hit_o = 1'b1;
    csr_old   = '0;
    unique case (csr_addr_i)
      CsrDcsr:      csr_old = dcsr_value(dcsr_q);
      CsrDpc:       csr_old = {dpc_q, 1'b0};
      CsrDscratch0: csr_old = dscratch0_q;
      CsrDscratch1: csr_old = dscratch1_q;
      default:      csr_hit_o = 1'b0;
    endcase
  end

  assign csr_rdata_o = csr_old;
  assign csr_new = csr_apply(csr_op_i, csr_old, csr_wdata_i);
  assign csr_blocked_o = csr_hit_o && !debug_mode_q;

  // Trap classes
  logic is_halt;
  logic is_trigger;
  logic is_ebreak;
  logic ebreak_enabled;

  always_comb begin
    unique case (priv_i)
      PrivM:   ebreak_enabled = dcsr_q.ebreakm;
      PrivS:   ebreak_enabled = dcsr_q.ebreaks;
      default: ebreak_enabled = dcsr_q.ebreaku;
    endcase
  end

  assign is_halt = trap_req_i.is_interrupt && (trap_req_i.cause == DebugHaltCause);
  assign is_trigger = !trap_req_i.is_interrupt && (trap_req_i.cause == 5'(ExcTriggerDebug));
  assign is_ebreak = !trap_req_i.is_interrupt && trap_req_i.ebreak && ebreak_enabled;

  logic unused_trap_fields;
  assign unused_trap_fields = ^{trap_req_i.tval, trap_req_i.access_load, trap_req_i.access_store};

  assign enter_o = trap_req_i.valid && !debug_mode_q && (is_halt || is_trigger || is_ebreak);
  assign takes_trap_o = enter_o || (trap_req_i.valid && debug_mode_q);

  // A halt request goes in front of the instruction at W, so it wins over an
  // ebreak or trigger hit of that instruction, and over a finished step
  always_comb begin
    if (is_trigger) begin
      cause_o = DebugCauseTrigger;
    end else if (is_ebreak) begin
      cause_o = DebugCauseEbreak;
    end else if (halt_request_q) begin
      cause_o = DebugCauseHaltReq;
    end else begin
      cause_o = DebugCauseStep;
    end
  end

  // In debug mode an ebreak goes back to the halt address and any other
  // exception to the exception address. The target leaves out the valid bit of
  // the request, so that the W decision does not reach the redirect through it.
  logic debug_target;

  assign debug_target = debug_mode_q || is_halt || is_trigger || is_ebreak;
  assign trap_pc_o = (!debug_mode_q || trap_req_i.ebreak) ? dm_halt_addr_i : dm_exception_addr_i;

  // Request to W, registered
  logic debug_pending_next;
  logic interrupts_enabled;
  logic irq_pending_q, irq_pending_d;
  logic [4:0] irq_cause_q, irq_cause_d;

  assign debug_pending_next = (debug_req_i && !debug_mode_q) || step_done_d;
  assign interrupts_enabled = !debug_mode_q && !(step_active_q && !dcsr_q.stepie);
  assign irq_pending_d = debug_pending_next || (irq_next_pending_i && interrupts_enabled);
  assign irq_cause_d = debug_pending_next ? DebugHaltCause : irq_next_cause_i;

  // wfi completes at once while a halt is requested, in debug mode and in a step
  assign wfi_wake_o = irq_wake_i || halt_request_q || debug_mode_q || step_active_q;

  // dcsr.prv keeps its value on a write of the reserved mode
  priv_e prv_written;

  assign prv_written = priv_e'(csr_new[DcsrPrv+:2]);

  // Next state
  always_comb begin
    dcsr_d        = dcsr_q;
    dpc_d         = dpc_q;
    dscratch0_d   = dscratch0_q;
    dscratch1_d   = dscratch1_q;
    debug_mode_d  = debug_mode_q;
    step_active_d = step_active_q;
    step_done_d   = step_done_q;

    // One instruction retired or trapped during the step
    if (step_active_q && (retired_i || (trap_req_i.valid && !takes_trap_o))) begin
      step_done_d = 1'b1;
    end

    if (enter_o) begin
      dpc_d         = trap_req_i.epc[XLen-1:1];
      dcsr_d.cause  = cause_o;
      dcsr_d.prv    = priv_i;
      debug_mode_d  = 1'b1;
      step_active_d = 1'b0;
      step_done_d   = 1'b0;
    end else if (dret_i) begin
      debug_mode_d  = 1'b0;
      step_active_d = dcsr_q.step;
    end else if (csr_write_i) begin
      unique case (csr_addr_i)
        CsrDcsr: begin
          dcsr_d.ebreakm   = csr_new[DcsrEbreakm];
          dcsr_d.ebreaks   = csr_new[DcsrEbreaks];
          dcsr_d.ebreaku   = csr_new[DcsrEbreaku];
          dcsr_d.stepie    = csr_new[DcsrStepie];
          dcsr_d.stopcount = csr_new[DcsrStopcount];
          dcsr_d.step      = csr_new[DcsrStep];
          if (csr_new[DcsrPrv+:2] != PrivReserved) begin
            dcsr_d.prv = prv_written;
          end
        end
        CsrDpc:       dpc_d = csr_new[XLen-1:1];
        CsrDscratch0: dscratch0_d = csr_new;
        CsrDscratch1: dscratch1_d = csr_new;
        default:      ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dcsr_q        <= DcsrReset;
      dpc_q         <= '0;
      dscratch0_q   <= '0;
      dscratch1_q   <= '0;
      debug_mode_q  <= 1'b0;
      step_active_q <= 1'b0;
      step_done_q   <= 1'b0;
      irq_pending_q <= 1'b0;
      irq_cause_q   <= '0;
    end else begin
      dcsr_q        <= dcsr_d;
      dpc_q         <= dpc_d;
      dscratch0_q   <= dscratch0_d;
      dscratch1_q   <= dscratch1_d;
      debug_mode_q  <= debug_mode_d;
      step_active_q <= step_active_d;
      step_done_q   <= step_done_d;
      irq_pending_q <= irq_pending_d;
      irq_cause_q   <= irq_cause_d;
    end
  end

  assign irq_pending_o   = irq_pending_q;
  assign irq_cause_o     = irq_cause_q;
  assign target_o        = debug_target;
  assign dpc_o           = {dpc_q, 1'b0};
  assign resume_priv_o   = dcsr_q.prv;
  assign debug_mode_o    = debug_mode_q;
  assign step_o          = step_active_q;
  assign stop_counters_o = debug_mode_q && dcsr_q.stopcount;

  // Invariants
  `MLN_ASSERT(prv_legal, dcsr_q.prv != PrivReserved, clk_i, rst_ni)
  `MLN_ASSERT(dret_in_debug_mode, dret_i |-> debug_mode_q, clk_i, rst_ni)
  `MLN_ASSERT(no_interrupt_in_debug_mode,
              trap_req_i.valid && debug_mode_q |-> !trap_req_i.is_interrupt, clk_i, rst_ni)
  `MLN_ASSERT(step_outside_debug_mode, !(step_active_q && debug_mode_q), clk_i, rst_ni)
  `MLN_ASSERT(step_done_in_step, step_done_q |-> step_active_q, clk_i, rst_ni)
  `MLN_ASSERT(dret_not_with_trap, dret_i |-> !trap_req_i.valid, clk_i, rst_ni)
  `MLN_ASSERT(entry_sets_mode, enter_o |=> debug_mode_q, clk_i, rst_ni)
  `MLN_ASSERT(target_when_taken, takes_trap_o |-> debug_target, clk_i, rst_ni)
  `MLN_ASSERT(entry_pc_aligned, enter_o |-> !trap_req_i.epc[0], clk_i, rst_ni)
  `MLN_ASSERT(step_cause_after_step, enter_o && cause_o == DebugCauseStep |-> step_done_q, clk_i,
              rst_ni)
  `MLN_ASSERT_KNOWN(debug_mode_known, debug_mode_q, clk_i, rst_ni)
  `MLN_ASSERT(halt_shown, (halt_request_q && !debug_mode_q) || step_done_q |-> irq_pending_o &&
              (irq_cause_o == DebugHaltCause) || $past(debug_mode_q) != debug_mode_q, clk_i, rst_ni)
  `MLN_COVER(halt_and_step_together, halt_request_q && step_done_q, clk_i, rst_ni)

endmodule
