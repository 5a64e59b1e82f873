// Privilege and trap unit

`include "mln_assert.svh"

// The CSRs live in seven blocks (status and trap registers, interrupts,
// control, counters, PMP, FP, debug), each of which decodes its own addresses and
// returns a hit and an old value. Here we merge the read values, apply the
// generic checks (unknown CSR, privilege in address bits [9:8], write to a
// read-only CSR) and the block-specific ones, and let a write land at the
// clock edge only when it is legal and no trap is taken in the same cycle. The
// address is registered from the CSR op in E3, so the read starts from our own
// flops in the cycle the op reaches W. In the shadow cycle after a W decision,
// which the registered flush marks, no request from a slot is acted on and no
// slot event is counted.
module mln_priv #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge,
    parameter bit FpuPresent = 1'b0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  mln_pkg::xlen_t                 hart_id_i,
    input  logic                           irq_mtimer_i,
    input  logic                           irq_msoft_i,
    input  logic                           irq_mext_i,
    input  logic                           irq_sext_i,
    input  logic                           debug_req_i,
    input  mln_pkg::xlen_t                 dm_halt_addr_i,
    input  mln_pkg::xlen_t                 dm_exception_addr_i,
    output mln_pkg::csr_ctx_t              csr_ctx_o,
    input  logic                           csr_next_valid_i,
    input  logic                     [11:0] csr_next_addr_i,
    input  mln_pkg::csr_req_t              csr_req_i,
    output mln_pkg::xlen_t                 csr_rdata_o,
    output logic                           csr_illegal_o,
    output logic                           csr_tlb_flush_o,
    input  mln_pkg::trap_req_t             trap_req_i,
    output mln_pkg::pc_t                   trap_pc_o,
    input  logic                           mret_i,
    input  logic                           sret_i,
    input  logic                           dret_i,
    output mln_pkg::pc_t                   xret_pc_o,
    output logic                           debug_entry_o,
    output mln_pkg::debug_cause_e          debug_cause_o,
    output logic                           debug_step_o,
    output logic                           irq_pending_o,
    output logic                     [4:0] irq_cause_o,
    output logic                           wfi_wake_o,
    input  mln_priv_pkg::instret_t         instret_i,
    input  mln_pkg::hpm_increments_t       hpm_i,
    input  logic                     [1:0] bus_error_i,
    input  logic                           fp_dirty_i,
    input  logic                           fp_flags_valid_i,
    input  mln_pkg::fp_flags_t             fp_flags_i,
    output logic                     [2:0] frm_o,
    output mln_pkg::trigger_cfg_t          trigger_cfg_o
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  // Requests from W, dropped in a shadow cycle
  trap_req_t       trap_w;
  logic            mret;
  logic            sret;
  logic            dret;
  logic            csr_valid;
  hpm_increments_t hpm;

  always_comb begin
    trap_w = trap_req_i;
    trap_w.valid = trap_req_i.valid && !flush_i;
    for (int event_index = 0; event_index < NumHpmEvents; event_index++) begin
      hpm[event_index] = (flush_i && HpmSlotEvents[event_index]) ? '0 : hpm_i[event_index];
    end
  end

  assign mret = mret_i && !flush_i;
  assign sret = sret_i && !flush_i;
  assign dret = dret_i && !flush_i;
  assign csr_valid = csr_req_i.valid && !flush_i;

  // Block results
  logic status_hit;
  logic irq_hit;
  logic control_hit;
  logic counter_hit;
  logic pmp_hit;
  logic fp_hit;
  logic fp_blocked;
  logic debug_hit;
  logic debug_blocked;
  xlen_t debug_rdata;
  logic trigger_hit;
  xlen_t trigger_rdata;
  xlen_t status_rdata;
  xlen_t irq_rdata;
  xlen_t control_rdata;
  xlen_t counter_rdata;
  xlen_t pmp_rdata;
  xlen_t fp_rdata;
  logic tvm_trap;
  logic counter_blocked;

  // Shared state
  priv_e priv;
  priv_e data_priv;
  logic global_mie;
  logic global_sie;
  logic sum;
  logic mxr;
  logic tvm;
  logic tw;
  logic tsr;
  irq_vector_t mideleg;
  satp_t satp;
  spec_policy_e policy;
  counter_vector_t mcounteren;
  counter_vector_t scounteren;
  pmp_state_t pmp;

  // Address of the CSR op that reaches W next. Only one CSR op is in the
  // pipeline at a time, so the register holds while E3 has none.
  logic [11:0] csr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_addr_q <= '0;
    end else if (csr_next_valid_i) begin
      csr_addr_q <= csr_next_addr_i;
    end
  end

  // Access checks
  logic csr_unknown;
  logic csr_privilege_low;
  logic csr_read_only;
  logic csr_illegal;
  logic csr_write;

  assign csr_unknown = !(status_hit || irq_hit || control_hit || counter_hit || pmp_hit || fp_hit ||
                        debug_hit || trigger_hit);
  assign csr_privilege_low = csr_addr_q[CsrPrivField+:2] > priv;
  assign csr_read_only = csr_req_i.write && (csr_addr_q[CsrAccessField+:2] == CsrAccessReadOnly);
  assign csr_illegal = csr_unknown || csr_privilege_low || csr_read_only || tvm_trap ||
      counter_blocked || fp_blocked || debug_blocked;
  assign csr_write = csr_valid && csr_req_i.write && !csr_illegal && !trap_w.valid;

  assign csr_illegal_o = csr_req_i.valid && csr_illegal;
  assign csr_rdata_o = status_rdata | irq_rdata | control_rdata | counter_rdata | pmp_rdata |
      fp_rdata | debug_rdata | trigger_rdata;
  // Every write to satp or a PMP register flushes the TLBs, whether or not it
  // changes them. Deciding the change takes the read, the CSR operation and a
  // compare, which is more than fits between the two port budgets. The
  // retire stage uses the flush only for a CSR write that retires.
  assign csr_tlb_flush_o = csr_valid && csr_req_i.write &&
      ((csr_addr_q == CsrSatp) || pmp_hit);

  // No CSR here has a read side effect, so the read flag is not needed
  logic unused_csr_read;
  assign unused_csr_read = csr_req_i.read;

  // Triggers
  logic count_fire;
  logic count_fire_debug;
  logic count_fire_next;
  logic count_active;
  logic status_trap;
  trap_req_t trap_req;

  mln_priv_trigger u_trigger (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .csr_addr_i        (csr_addr_q),
      .csr_op_i          (csr_req_i.op),
      .csr_wdata_i       (csr_req_i.wdata),
      .csr_write_i       (csr_write),
      .csr_hit_o         (trigger_hit),
      .csr_rdata_o       (trigger_rdata),
      .priv_i            (priv),
      .debug_mode_i      (csr_ctx_o.debug_mode),
      .trap_req_i        (trap_w),
      .status_trap_i     (status_trap),
      .mret_i            (mret),
      .instret_i         (instret_i),
      .cfg_o             (trigger_cfg_o),
      .count_fire_o      (count_fire),
      .count_fire_debug_o(count_fire_debug),
      .count_fire_next_o (count_fire_next),
      .count_active_o    (count_active)
  );

  // An icount request taken at W becomes the exception it stands for
  always_comb begin
    trap_req = trap_w;
    if (trap_req_i.is_interrupt && (trap_req_i.cause == TriggerCountCause)) begin
      trap_req.is_interrupt = 1'b0;
      trap_req.cause = count_fire_debug ? 5'(ExcTriggerDebug) : 5'(ExcBreakpoint);
      trap_req.tval = '0;
    end
  end

  // Debug mode
  logic debug_takes_trap;
  logic debug_target;
  logic debug_enter;
  logic debug_mode;
  logic debug_step;
  logic stop_counters;
  pc_t debug_trap_pc;
  pc_t status_trap_pc;
  pc_t dpc;
  pc_t status_xret_pc;
  priv_e resume_priv;
  irq_request_t irq_next;
  logic irq_block_wake;
  trap_req_t status_trap_req;

  mln_priv_debug u_debug (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_addr_i         (csr_addr_q),
      .csr_op_i           (csr_req_i.op),
      .csr_wdata_i        (csr_req_i.wdata),
      .csr_write_i        (csr_write),
      .csr_hit_o          (debug_hit),
      .csr_rdata_o        (debug_rdata),
      .csr_blocked_o      (debug_blocked),
      .debug_req_i        (debug_req_i),
      .dm_halt_addr_i     (dm_halt_addr_i),
      .dm_exception_addr_i(dm_exception_addr_i),
      .trap_req_i         (trap_req),
      .priv_i             (priv),
      .dret_i             (dret),
      .retired_i          (instret_i != '0),
      .irq_next_pending_i (irq_next.valid || count_fire_next),
      .irq_next_cause_i   (count_fire_next ? TriggerCountCause : irq_next.cause),
      .irq_wake_i         (irq_block_wake),
      .irq_pending_o      (irq_pending_o),
      .irq_cause_o        (irq_cause_o),
      .wfi_wake_o         (wfi_wake_o),
      .takes_trap_o       (debug_takes_trap),
      .target_o           (debug_target),
      .enter_o            (debug_enter),
      .cause_o            (debug_cause_o),
      .trap_pc_o          (debug_trap_pc),
      .dpc_o              (dpc),
      .resume_priv_o      (resume_priv),
      .debug_mode_o       (debug_mode),
      .step_o             (debug_step),
      .stop_counters_o    (stop_counters)
  );

  // The status block sees only the traps that debug mode leaves to it
  always_comb begin
    status_trap_req       = trap_req;
    status_trap_req.valid = trap_w.valid && !debug_takes_trap;
  end

  assign status_trap = status_trap_req.valid;

  assign trap_pc_o = debug_target ? debug_trap_pc : status_trap_pc;
  assign xret_pc_o = dret_i ? dpc : status_xret_pc;
  assign debug_entry_o = debug_enter;
  assign debug_step_o = debug_step;

  // Blocks
  mln_priv_status u_status (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr_addr_i  (csr_addr_q),
      .csr_op_i    (csr_req_i.op),
      .csr_wdata_i (csr_req_i.wdata),
      .csr_write_i (csr_write),
      .csr_hit_o   (status_hit),
      .csr_rdata_o (status_rdata),
      .trap_req_i  (status_trap_req),
      .trap_pc_o   (status_trap_pc),
      .mret_i      (mret),
      .sret_i      (sret),
      .xret_pc_o   (status_xret_pc),
      .debug_enter_i(debug_enter),
      .dret_i      (dret),
      .dret_priv_i (resume_priv),
      .mideleg_i   (mideleg),
      .priv_o      (priv),
      .data_priv_o (data_priv),
      .global_mie_o(global_mie),
      .global_sie_o(global_sie),
      .sum_o       (sum),
      .mxr_o       (mxr),
      .tvm_o       (tvm),
      .tw_o        (tw),
      .tsr_o       (tsr)
  );

  mln_priv_irq u_irq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr_addr_i   (csr_addr_q),
      .csr_op_i     (csr_req_i.op),
      .csr_wdata_i  (csr_req_i.wdata),
      .csr_write_i  (csr_write),
      .csr_hit_o    (irq_hit),
      .csr_rdata_o  (irq_rdata),
      .irq_mtimer_i (irq_mtimer_i),
      .irq_msoft_i  (irq_msoft_i),
      .irq_mext_i   (irq_mext_i),
      .irq_sext_i   (irq_sext_i),
      .bus_error_i  (bus_error_i),
      .priv_i       (priv),
      .global_mie_i (global_mie),
      .global_sie_i (global_sie),
      .mideleg_o    (mideleg),
      .irq_next_o   (irq_next),
      .wfi_wake_o   (irq_block_wake)
  );

  mln_priv_control #(
      .Cfg(Cfg)
  ) u_control (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .csr_addr_i    (csr_addr_q),
      .csr_op_i      (csr_req_i.op),
      .csr_wdata_i   (csr_req_i.wdata),
      .csr_write_i   (csr_write),
      .csr_hit_o     (control_hit),
      .csr_rdata_o   (control_rdata),
      .csr_tvm_trap_o(tvm_trap),
      .hart_id_i     (hart_id_i),
      .priv_i        (priv),
      .tvm_i         (tvm),
      .satp_o        (satp),
      .policy_o      (policy),
      .mcounteren_o  (mcounteren),
      .scounteren_o  (scounteren)
  );

  mln_priv_counters u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .csr_addr_i    (csr_addr_q),
      .csr_op_i      (csr_req_i.op),
      .csr_wdata_i   (csr_req_i.wdata),
      .csr_write_i   (csr_write),
      .csr_hit_o     (counter_hit),
      .csr_rdata_o   (counter_rdata),
      .csr_blocked_o (counter_blocked),
      .priv_i        (priv),
      .mcounteren_i  (mcounteren),
      .scounteren_i  (scounteren),
      .instret_i     (instret_i),
      .hpm_i         (hpm),
      .stop_i        (stop_counters)
  );

  mln_priv_pmp u_pmp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr_addr_i  (csr_addr_q),
      .csr_op_i    (csr_req_i.op),
      .csr_wdata_i (csr_req_i.wdata),
      .csr_write_i (csr_write),
      .csr_hit_o   (pmp_hit),
      .csr_rdata_o (pmp_rdata),
      .pmp_o       (pmp)
  );

  // FP flags, dirty state and rounding mode
  logic [1:0] fs;

  mln_priv_fp #(
      .Present(FpuPresent)
  ) u_fp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr_addr_i   (csr_addr_q),
      .csr_op_i     (csr_req_i.op),
      .csr_wdata_i  (csr_req_i.wdata),
      .csr_write_i  (csr_write),
      .csr_hit_o    (fp_hit),
      .csr_blocked_o(fp_blocked),
      .csr_rdata_o  (fp_rdata),
      .fp_dirty_i   (fp_dirty_i),
      .flags_valid_i(fp_flags_valid_i),
      .flags_i      (fp_flags_i),
      .fs_o         (fs),
      .frm_o        (frm_o)
  );

  // Context for the other units
  assign csr_ctx_o = '{
          priv: priv,
          data_priv: debug_mode ? PrivM : data_priv,
          satp: satp,
          sum: sum,
          mxr: mxr,
          tvm: tvm,
          tw: tw,
          tsr: tsr,
          fs: fs,
          policy: (debug_mode || debug_step || count_active) ? PolicyOff : policy,
          debug_mode: debug_mode,
          single_issue: count_active,
          pmp: pmp
      };

  // Interface checks
  `MLN_ASSERT_ONEHOT0(csr_one_block, {status_hit, irq_hit, control_hit, counter_hit, pmp_hit, fp_hit,
                                      debug_hit, trigger_hit}, clk_i, rst_ni)
  `MLN_ASSERT(xret_exclusive, $onehot0({mret_i, sret_i, dret_i}), clk_i, rst_ni)
  `MLN_ASSERT(xret_not_with_csr, (mret_i || sret_i || dret_i) |-> !csr_req_i.valid, clk_i, rst_ni)
  `MLN_ASSERT(no_speculation_in_debug_mode, debug_mode || debug_step |-> csr_ctx_o.policy == PolicyOff,
              clk_i, rst_ni)
  `MLN_ASSERT(flush_needs_write, csr_tlb_flush_o |-> csr_req_i.valid && csr_req_i.write, clk_i,
              rst_ni)
  `MLN_ASSERT(csr_address_ahead, csr_req_i.valid |-> csr_req_i.addr == csr_addr_q, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(csr_illegal_known, csr_illegal_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(ctx_known, csr_ctx_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(trap_valid_known, trap_req_i.valid, clk_i, rst_ni)
  `MLN_COVER(write_beaten_by_trap,
             csr_req_i.valid && csr_req_i.write && !csr_illegal && trap_req_i.valid, clk_i, rst_ni)

  // Shadow cycle: W is empty, nothing changes the privilege state, and an
  // interrupt or halt request that is pending stays pending for the next W
  logic slot_event_counted;

  always_comb begin
    slot_event_counted = 1'b0;
    for (int event_index = 0; event_index < NumHpmEvents; event_index++) begin
      if (HpmSlotEvents[event_index] && (hpm[event_index] != '0)) begin
        slot_event_counted = 1'b1;
      end
    end
  end

  `MLN_ASSERT(no_request_in_shadow, flush_i |-> !trap_req_i.valid && !mret_i && !sret_i && !dret_i &&
              !csr_req_i.valid, clk_i, rst_ni)
  `MLN_ASSERT(no_csr_write_in_shadow, flush_i |-> !csr_write && !csr_tlb_flush_o, clk_i, rst_ni)
  `MLN_ASSERT(no_trap_in_shadow, flush_i |-> !debug_enter && !status_trap, clk_i, rst_ni)
  `MLN_ASSERT(no_slot_event_in_shadow, flush_i |-> !slot_event_counted, clk_i, rst_ni)
  `MLN_ASSERT(shadow_keeps_state, flush_i |=> $stable(
              {csr_ctx_o.priv, csr_ctx_o.satp, csr_ctx_o.pmp, csr_ctx_o.debug_mode}), clk_i, rst_ni)
  `MLN_ASSERT(shadow_keeps_halt, flush_i && irq_pending_o && (irq_cause_o == DebugHaltCause) &&
              debug_req_i && !debug_mode && $stable(debug_mode) |=> irq_pending_o &&
              (irq_cause_o == DebugHaltCause), clk_i, rst_ni)
  `MLN_ASSERT(shadow_keeps_interrupt, flush_i && irq_pending_o && $stable(
              {irq_mtimer_i, irq_msoft_i, irq_mext_i, irq_sext_i, bus_error_i}) && $stable(
              {priv, global_mie, global_sie, debug_mode, debug_step}) |=> irq_pending_o, clk_i,
              rst_ni)
  `MLN_COVER(cover_shadow_irq_arrives, flush_i && irq_pending_o && !$past(irq_pending_o), clk_i,
             rst_ni)

  // Registered request
  // The interrupt pick, the icount request and the halt request are made a
  // cycle ahead with the mode of that cycle. They are exact whenever W can
  // take them, because only a W decision changes the mode and every W
  // decision that does so flushes.
  `MLN_ASSERT(mode_changes_flush, !flush_i |-> $stable(
              {priv, global_mie, global_sie, debug_mode, debug_step}), clk_i, rst_ni)
  `MLN_ASSERT(count_request_exact, !flush_i |-> $past(count_fire_next) == count_fire, clk_i, rst_ni)
  `MLN_COVER(cover_shadow_stale_request, flush_i && irq_pending_o && !$stable(
             {priv, global_mie, global_sie}), clk_i, rst_ni)
  `MLN_COVER(cover_shadow_halt_arrives, flush_i && debug_req_i && !$past(debug_req_i), clk_i, rst_ni)

endmodule
