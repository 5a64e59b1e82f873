// Privilege mode, mstatus and the trap CSRs

`include "mln_assert.svh"

// This block holds the current privilege, mstatus and the per-mode trap
// registers (tvec, scratch, epc, cause, tval) plus medeleg. A trap at W picks
// M or S through the delegation registers and returns its handler PC in the
// same cycle; the register updates land at the clock edge. A trap wins over an
// xret, and both win over a CSR write in the same cycle.
module mln_priv_status (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  mln_priv_pkg::csr_addr_t   csr_addr_i,
    input  mln_pkg::csr_op_e          csr_op_i,
    input  mln_pkg::xlen_t            csr_wdata_i,
    input  logic                      csr_write_i,
    output logic                      csr_hit_o,
    output mln_pkg::xlen_t            csr_rdata_o,
    input  mln_pkg::trap_req_t        trap_req_i,
    output mln_pkg::pc_t              trap_pc_o,
    input  logic                      mret_i,
    input  logic                      sret_i,
    output mln_pkg::pc_t              xret_pc_o,
    input  logic                      debug_enter_i,
    input  logic                      dret_i,
    input  mln_pkg::priv_e            dret_priv_i,
    input  mln_priv_pkg::irq_vector_t mideleg_i,
    output mln_pkg::priv_e            priv_o,
    output mln_pkg::priv_e            data_priv_o,
    output logic                      global_mie_o,
    output logic                      global_sie_o,
    output logic                      sum_o,
    output logic                      mxr_o,
    output logic                      tvm_o,
    output logic                      tw_o,
    output logic                      tsr_o
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  localparam int unsigned EpcWidth = XLen - 1;
  localparam int unsigned CausePad = XLen - 1 - CauseWidth;

  typedef logic [EpcWidth-1:0] epc_t;

  priv_e priv_q, priv_d;
  status_t status_q, status_d;
  exc_vector_t medeleg_q, medeleg_d;
  tvec_t mtvec_q, mtvec_d;
  tvec_t stvec_q, stvec_d;
  xlen_t mscratch_q, mscratch_d;
  xlen_t sscratch_q, sscratch_d;
  epc_t mepc_q, mepc_d;
  epc_t sepc_q, sepc_d;
  xlen_t mcause_q, mcause_d;
  xlen_t scause_q, scause_d;
  xlen_t mtval_q, mtval_d;
  xlen_t stval_q, stval_d;

  xlen_t csr_old;
  xlen_t csr_new;

  // CSR read
  always_comb begin
    csr_hit_o = 1'b1;
    csr_old   = '0;
    unique case (csr_addr_i)
      CsrMstatus:  csr_old = mstatus_value(status_q);
      CsrSstatus:  csr_old = mstatus_value(status_q) & SstatusMask;
      CsrMedeleg:  csr_old = XLen'(medeleg_q);
      CsrMtvec:    csr_old = {mtvec_q.base, 1'b0, mtvec_q.vector_mode};
      CsrStvec:    csr_old = {stvec_q.base, 1'b0, stvec_q.vector_mode};
      CsrMscratch: csr_old = mscratch_q;
      CsrSscratch: csr_old = sscratch_q;
      CsrMepc:     csr_old = {mepc_q, 1'b0};
      CsrSepc:     csr_old = {sepc_q, 1'b0};
      CsrMcause:   csr_old = mcause_q;
      CsrScause:   csr_old = scause_q;
      CsrMtval:    csr_old = mtval_q;
      CsrStval:    csr_old = stval_q;
      default:     csr_hit_o = 1'b0;
    endcase
  end

  assign csr_rdata_o = csr_old;
  assign csr_new = csr_apply(csr_op_i, csr_old, csr_wdata_i);

  // Trap target and handler
  logic [31:0] medeleg_wide;
  logic [31:0] mideleg_wide;
  logic trap_to_supervisor;
  logic [CauseWidth-1:0] machine_offset;
  logic [CauseWidth-1:0] supervisor_offset;
  pc_t machine_handler;
  pc_t supervisor_handler;

  assign medeleg_wide = 32'(medeleg_q);
  assign mideleg_wide = 32'(mideleg_i);
  assign trap_to_supervisor = (priv_q != PrivM) &&
      (trap_req_i.is_interrupt ? mideleg_wide[trap_req_i.cause] : medeleg_wide[trap_req_i.cause]);

  // Both handlers are formed in parallel so that the delegation decision only
  // drives the final select.
  assign machine_offset = (mtvec_q.vector_mode && trap_req_i.is_interrupt) ? trap_req_i.cause : '0;
  assign supervisor_offset = (stvec_q.vector_mode && trap_req_i.is_interrupt) ?
      trap_req_i.cause : '0;
  assign machine_handler = {mtvec_q.base + (XLen - 2)'(machine_offset), 2'b00};
  assign supervisor_handler = {stvec_q.base + (XLen - 2)'(supervisor_offset), 2'b00};
  assign trap_pc_o = trap_to_supervisor ? supervisor_handler : machine_handler;

  assign xret_pc_o = sret_i ? {sepc_q, 1'b0} : {mepc_q, 1'b0};

  // Whether the trap came from an ebreak matters only to debug mode
  logic unused_trap_ebreak;
  assign unused_trap_ebreak = trap_req_i.ebreak;
  logic unused_trap_access;
  assign unused_trap_access = trap_req_i.access_load ^ trap_req_i.access_store;

  // Next state
  always_comb begin
    priv_d     = priv_q;
    status_d   = status_q;
    medeleg_d  = medeleg_q;
    mtvec_d    = mtvec_q;
    stvec_d    = stvec_q;
    mscratch_d = mscratch_q;
    sscratch_d = sscratch_q;
    mepc_d     = mepc_q;
    sepc_d     = sepc_q;
    mcause_d   = mcause_q;
    scause_d   = scause_q;
    mtval_d    = mtval_q;
    stval_d    = stval_q;

    if (trap_req_i.valid) begin
      if (trap_to_supervisor) begin
        sepc_d        = trap_req_i.epc[XLen-1:1];
        scause_d      = {trap_req_i.is_interrupt, CausePad'(0), trap_req_i.cause};
        stval_d       = trap_req_i.tval;
        status_d.spie = status_q.sie;
        status_d.sie  = 1'b0;
        status_d.spp  = (priv_q == PrivS);
        priv_d        = PrivS;
      end else begin
        mepc_d        = trap_req_i.epc[XLen-1:1];
        mcause_d      = {trap_req_i.is_interrupt, CausePad'(0), trap_req_i.cause};
        mtval_d       = trap_req_i.tval;
        status_d.mpie = status_q.mie;
        status_d.mie  = 1'b0;
        status_d.mpp  = priv_q;
        priv_d        = PrivM;
      end
    end else if (debug_enter_i) begin
      priv_d = PrivM;
    end else if (dret_i) begin
      priv_d = dret_priv_i;
      if (dret_priv_i != PrivM) begin
        status_d.mprv = 1'b0;
      end
    end else if (mret_i) begin
      priv_d        = status_q.mpp;
      status_d.mie  = status_q.mpie;
      status_d.mpie = 1'b1;
      status_d.mpp  = PrivU;
      if (status_q.mpp != PrivM) begin
        status_d.mprv = 1'b0;
      end
    end else if (sret_i) begin
      priv_d        = status_q.spp ? PrivS : PrivU;
      status_d.sie  = status_q.spie;
      status_d.spie = 1'b1;
      status_d.spp  = 1'b0;
      status_d.mprv = 1'b0;
    end else if (csr_write_i) begin
      unique case (csr_addr_i)
        CsrMstatus: begin
          status_d.sie  = csr_new[MstatusSie];
          status_d.mie  = csr_new[MstatusMie];
          status_d.spie = csr_new[MstatusSpie];
          status_d.mpie = csr_new[MstatusMpie];
          status_d.spp  = csr_new[MstatusSpp];
          status_d.mprv = csr_new[MstatusMprv];
          status_d.sum  = csr_new[MstatusSum];
          status_d.mxr  = csr_new[MstatusMxr];
          status_d.tvm  = csr_new[MstatusTvm];
          status_d.tw   = csr_new[MstatusTw];
          status_d.tsr  = csr_new[MstatusTsr];
          // The reserved MPP encoding keeps the previous mode
          if (csr_new[MstatusMpp+:2] != PrivReserved) begin
            status_d.mpp = priv_e'(csr_new[MstatusMpp+:2]);
          end
        end
        CsrSstatus: begin
          status_d.sie  = csr_new[MstatusSie];
          status_d.spie = csr_new[MstatusSpie];
          status_d.spp  = csr_new[MstatusSpp];
          status_d.sum  = csr_new[MstatusSum];
          status_d.mxr  = csr_new[MstatusMxr];
        end
        CsrMedeleg:  medeleg_d = csr_new[NumExcCauses-1:0] & MedelegWritable;
        // A reserved vector mode drops the whole write
        CsrMtvec: begin
          if (!csr_new[1]) begin
            mtvec_d = '{base: csr_new[XLen-1:2], vector_mode: csr_new[0]};
          end
        end
        CsrStvec: begin
          if (!csr_new[1]) begin
            stvec_d = '{base: csr_new[XLen-1:2], vector_mode: csr_new[0]};
          end
        end
        CsrMscratch: mscratch_d = csr_new;
        CsrSscratch: sscratch_d = csr_new;
        CsrMepc:     mepc_d = csr_new[XLen-1:1];
        CsrSepc:     sepc_d = csr_new[XLen-1:1];
        CsrMcause:   mcause_d = csr_new;
        CsrScause:   scause_d = csr_new;
        CsrMtval:    mtval_d = csr_new;
        CsrStval:    stval_d = csr_new;
        default:     ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q     <= PrivM;
      status_q   <= '0;
      medeleg_q  <= '0;
      mtvec_q    <= '0;
      stvec_q    <= '0;
      mscratch_q <= '0;
      sscratch_q <= '0;
      mepc_q     <= '0;
      sepc_q     <= '0;
      mcause_q   <= '0;
      scause_q   <= '0;
      mtval_q    <= '0;
      stval_q    <= '0;
    end else begin
      priv_q     <= priv_d;
      status_q   <= status_d;
      medeleg_q  <= medeleg_d;
      mtvec_q    <= mtvec_d;
      stvec_q    <= stvec_d;
      mscratch_q <= mscratch_d;
      sscratch_q <= sscratch_d;
      mepc_q     <= mepc_d;
      sepc_q     <= sepc_d;
      mcause_q   <= mcause_d;
      scause_q   <= scause_d;
      mtval_q    <= mtval_d;
      stval_q    <= stval_d;
    end
  end

  // MPRV moves loads and stores to the MPP mode
  assign priv_o       = priv_q;
  assign data_priv_o  = status_q.mprv ? status_q.mpp : priv_q;
  assign global_mie_o = status_q.mie;
  assign global_sie_o = status_q.sie;
  assign sum_o        = status_q.sum;
  assign mxr_o        = status_q.mxr;
  assign tvm_o        = status_q.tvm;
  assign tw_o         = status_q.tw;
  assign tsr_o        = status_q.tsr;

  // Invariants
  `MLN_ASSERT(priv_legal, priv_q != PrivReserved, clk_i, rst_ni)
  `MLN_ASSERT(mpp_legal, status_q.mpp != PrivReserved, clk_i, rst_ni)
  `MLN_ASSERT(medeleg_legal, (medeleg_q & ~MedelegWritable) == '0, clk_i, rst_ni)
  `MLN_ASSERT(one_event_per_cycle,
              $onehot0({trap_req_i.valid, debug_enter_i, dret_i, mret_i, sret_i}), clk_i, rst_ni)
  `MLN_ASSERT(trap_epc_aligned, trap_req_i.valid |-> !trap_req_i.epc[0], clk_i, rst_ni)
  `MLN_ASSERT(trap_pc_aligned, trap_req_i.valid |-> trap_pc_o[1:0] == 2'b00, clk_i, rst_ni)
  `MLN_ASSERT(no_delegation_from_m, trap_to_supervisor |-> priv_q != PrivM, clk_i, rst_ni)
  `MLN_ASSERT(trap_to_m_masks,
              trap_req_i.valid && !trap_to_supervisor |=> priv_q == PrivM && !status_q.mie, clk_i,
              rst_ni)
  `MLN_ASSERT(trap_to_s_masks,
              trap_req_i.valid && trap_to_supervisor |=> priv_q == PrivS && !status_q.sie, clk_i,
              rst_ni)
  `MLN_ASSERT_KNOWN(trap_pc_known, trap_req_i.valid ? trap_pc_o : '0, clk_i, rst_ni)

endmodule
