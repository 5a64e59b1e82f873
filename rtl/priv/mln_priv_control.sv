// satp, counter enables, identification and the speculation policy CSR

`include "mln_assert.svh"

module mln_priv_control #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  mln_priv_pkg::csr_addr_t       csr_addr_i,
    input  mln_pkg::csr_op_e              csr_op_i,
    input  mln_pkg::xlen_t                csr_wdata_i,
    input  logic                          csr_write_i,
    output logic                          csr_hit_o,
    output mln_pkg::xlen_t                csr_rdata_o,
    output logic                          csr_tvm_trap_o,
    input  mln_pkg::xlen_t                hart_id_i,
    input  mln_pkg::priv_e                priv_i,
    input  logic                          tvm_i,
    output mln_pkg::satp_t                satp_o,
    output mln_pkg::spec_policy_e         policy_o,
    output mln_priv_pkg::counter_vector_t mcounteren_o,
    output mln_priv_pkg::counter_vector_t scounteren_o
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  satp_t satp_q, satp_d;
  counter_vector_t mcounteren_q, mcounteren_d;
  counter_vector_t scounteren_q, scounteren_d;
  spec_policy_e policy_q, policy_d;

  xlen_t csr_old;
  xlen_t csr_new;

  // CSR read
  always_comb begin
    csr_hit_o = 1'b1;
    csr_old   = '0;
    unique case (csr_addr_i)
      CsrSatp: csr_old = satp_q;
      CsrMcounteren: csr_old = XLen'(mcounteren_q);
      CsrScounteren: csr_old = XLen'(scounteren_q);
      CsrMisa: csr_old = MisaValue;
      CsrMhartid: csr_old = hart_id_i;
      mln_pkg::CsrMlnspec: csr_old = XLen'(policy_q);
      CsrMvendorid, CsrMarchid, CsrMimpid, CsrMconfigptr, CsrMenvcfg, CsrSenvcfg: csr_old = '0;
      default: csr_hit_o = 1'b0;
    endcase
  end

  assign csr_rdata_o = csr_old;
  assign csr_new = csr_apply(csr_op_i, csr_old, csr_wdata_i);

  assign csr_tvm_trap_o = (csr_addr_i == CsrSatp) && (priv_i == PrivS) && tvm_i;

  // satp takes Bare and Sv39 only; any other mode leaves it unchanged
  logic  satp_mode_legal;
  satp_t satp_written;

  assign satp_written = satp_t'(csr_new);
  assign satp_mode_legal = (satp_written.mode == SatpBare) || (satp_written.mode == SatpSv39);

  // The small build has no simultaneous policy and records it as exclusive
  spec_policy_e policy_written;

  always_comb begin
    policy_written = spec_policy_e'(csr_new[1:0]);
    if (!Cfg.has_simultaneous && (policy_written == PolicySimultaneous)) begin
      policy_written = PolicyExclusive;
    end
  end

  // CSR write
  always_comb begin
    satp_d       = satp_q;
    mcounteren_d = mcounteren_q;
    scounteren_d = scounteren_q;
    policy_d     = policy_q;

    if (csr_write_i) begin
      unique case (csr_addr_i)
        CsrSatp: begin
          if (satp_mode_legal) begin
            satp_d = satp_written;
          end
        end
        CsrMcounteren: mcounteren_d = csr_new[NumCounters-1:0] & CountersImplemented;
        CsrScounteren: scounteren_d = csr_new[NumCounters-1:0] & CountersImplemented;
        mln_pkg::CsrMlnspec: begin
          if (csr_new[1:0] != PolicyReserved) begin
            policy_d = policy_written;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satp_q       <= '0;
      mcounteren_q <= '0;
      scounteren_q <= '0;
      policy_q     <= PolicyOff;
    end else begin
      satp_q       <= satp_d;
      mcounteren_q <= mcounteren_d;
      scounteren_q <= scounteren_d;
      policy_q     <= policy_d;
    end
  end

  assign satp_o       = satp_q;
  assign policy_o     = policy_q;
  assign mcounteren_o = mcounteren_q;
  assign scounteren_o = scounteren_q;

  // Invariants
  `MLN_ASSERT(satp_mode_legal_q, satp_q.mode == SatpBare || satp_q.mode == SatpSv39, clk_i, rst_ni)
  `MLN_ASSERT(policy_legal, policy_q != PolicyReserved, clk_i, rst_ni)
  `MLN_ASSERT(policy_in_build, Cfg.has_simultaneous || policy_q != PolicySimultaneous, clk_i,
              rst_ni)
  `MLN_ASSERT(counteren_legal, ((mcounteren_q | scounteren_q) & ~CountersImplemented) == '0, clk_i,
              rst_ni)

endmodule
