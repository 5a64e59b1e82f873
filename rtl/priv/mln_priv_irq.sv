// Interrupt enables, pending bits, delegation and selection

`include "mln_assert.svh"

// This block owns mie, mip, mideleg and mlnerr, and picks the interrupt to
// take. Interrupts for M are served before those delegated to S, each group in
// the order MEI, MSI, MTI, SEI, SSI, STI, bus error. Bit 16 (bus error) is
// delegable like the standard S-level interrupts, so sie and sip show it only
// while mideleg delegates it. We make the pick one cycle ahead, from the next
// values of our own registers and the lines with the mode and global enables
// of the current cycle, and the debug block registers it.
module mln_priv_irq (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  mln_priv_pkg::csr_addr_t          csr_addr_i,
    input  mln_pkg::csr_op_e                 csr_op_i,
    input  mln_pkg::xlen_t                   csr_wdata_i,
    input  logic                             csr_write_i,
    output logic                             csr_hit_o,
    output mln_pkg::xlen_t                   csr_rdata_o,
    input  logic                             irq_mtimer_i,
    input  logic                             irq_msoft_i,
    input  logic                             irq_mext_i,
    input  logic                             irq_sext_i,
    input  logic                       [1:0] bus_error_i,
    input  mln_pkg::priv_e                   priv_i,
    input  logic                             global_mie_i,
    input  logic                             global_sie_i,
    output mln_priv_pkg::irq_vector_t        mideleg_o,
    output mln_priv_pkg::irq_request_t       irq_next_o,
    output logic                             wfi_wake_o
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  irq_vector_t mie_q, mie_d;
  irq_vector_t mideleg_q, mideleg_d;
  logic ssip_q, ssip_d;
  logic stip_q, stip_d;
  logic seip_q, seip_d;
  logic [MlnerrWidth-1:0] mlnerr_q, mlnerr_d;

  // Interrupt lines
  // The lines are registered where they enter the core. Their only other
  // load is the pick for the next cycle, which is registered too, so they
  // start no path into W.
  logic mtimer_q;
  logic msoft_q;
  logic mext_q;
  logic sext_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtimer_q <= 1'b0;
      msoft_q  <= 1'b0;
      mext_q   <= 1'b0;
      sext_q   <= 1'b0;
    end else begin
      mtimer_q <= irq_mtimer_i;
      msoft_q  <= irq_msoft_i;
      mext_q   <= irq_mext_i;
      sext_q   <= irq_sext_i;
    end
  end

  // Pending bits as software reads them, and as they read next cycle
  irq_vector_t mip_value;
  irq_vector_t mip_next;
  irq_vector_t mip_software_view;

  always_comb begin
    mip_value              = '0;
    mip_value[IrqSSoft]    = ssip_q;
    mip_value[IrqMSoft]    = msoft_q;
    mip_value[IrqSTimer]   = stip_q;
    mip_value[IrqMTimer]   = mtimer_q;
    mip_value[IrqSExt]     = seip_q | sext_q;
    mip_value[IrqMExt]     = mext_q;
    mip_value[IrqBusError] = |mlnerr_q;
  end

  always_comb begin
    mip_next              = '0;
    mip_next[IrqSSoft]    = ssip_d;
    mip_next[IrqMSoft]    = irq_msoft_i;
    mip_next[IrqSTimer]   = stip_d;
    mip_next[IrqMTimer]   = irq_mtimer_i;
    mip_next[IrqSExt]     = seip_d | irq_sext_i;
    mip_next[IrqMExt]     = irq_mext_i;
    mip_next[IrqBusError] = |mlnerr_d;
  end

  // csrrs and csrrc on mip modify the software SEIP bit alone, so their old
  // value leaves out the external line.
  always_comb begin
    mip_software_view          = mip_value;
    mip_software_view[IrqSExt] = seip_q;
  end

  // CSR read
  xlen_t csr_old;

  always_comb begin
    csr_hit_o   = 1'b1;
    csr_old     = '0;
    csr_rdata_o = '0;
    unique case (csr_addr_i)
      CsrMie: begin
        csr_old     = XLen'(mie_q);
        csr_rdata_o = csr_old;
      end
      CsrSie: begin
        csr_old     = XLen'(mie_q & mideleg_q);
        csr_rdata_o = csr_old;
      end
      CsrMip: begin
        csr_old     = XLen'(mip_software_view);
        csr_rdata_o = XLen'(mip_value);
      end
      CsrSip: begin
        csr_old     = XLen'(mip_value & mideleg_q);
        csr_rdata_o = csr_old;
      end
      CsrMideleg: begin
        csr_old     = XLen'(mideleg_q);
        csr_rdata_o = csr_old;
      end
      mln_pkg::CsrMlnerr: begin
        csr_old     = XLen'(mlnerr_q);
        csr_rdata_o = csr_old;
      end
      default: csr_hit_o = 1'b0;
    endcase
  end

  irq_vector_t irq_written;

  assign irq_written = irq_vector_t'(csr_apply(csr_op_i, csr_old, csr_wdata_i));

  // CSR write
  always_comb begin
    mie_d     = mie_q;
    mideleg_d = mideleg_q;
    ssip_d    = ssip_q;
    stip_d    = stip_q;
    seip_d    = seip_q;
    mlnerr_d  = mlnerr_q;

    if (csr_write_i) begin
      unique case (csr_addr_i)
        CsrMie: mie_d = irq_written & MieWritable;
        CsrSie: mie_d = (mie_q & ~mideleg_q) | (irq_written & mideleg_q);
        CsrMip: begin
          ssip_d = irq_written[IrqSSoft];
          stip_d = irq_written[IrqSTimer];
          seip_d = irq_written[IrqSExt];
        end
        CsrSip: begin
          if (mideleg_q[IrqSSoft]) begin
            ssip_d = irq_written[IrqSSoft];
          end
        end
        CsrMideleg: mideleg_d = irq_written & MidelegWritable;
        mln_pkg::CsrMlnerr: mlnerr_d = mlnerr_q & ~irq_written[MlnerrWidth-1:0];
        default: ;
      endcase
    end

    // A bus error in the cycle of a clearing write must not be lost
    mlnerr_d = mlnerr_d | bus_error_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mie_q     <= '0;
      mideleg_q <= '0;
      ssip_q    <= 1'b0;
      stip_q    <= 1'b0;
      seip_q    <= 1'b0;
      mlnerr_q  <= '0;
    end else begin
      mie_q     <= mie_d;
      mideleg_q <= mideleg_d;
      ssip_q    <= ssip_d;
      stip_q    <= stip_d;
      seip_q    <= seip_d;
      mlnerr_q  <= mlnerr_d;
    end
  end

  assign mideleg_o = mideleg_q;

  // Selection for the next cycle
  // The mode and the global enables change only at a W decision, and every
  // such decision flushes. We take them from this cycle, not from their next
  // values, to keep the trap and return decisions of W off the request flop.
  // The pick is then behind them only in the shadow cycle, when W takes
  // nothing.
  irq_vector_t pending;
  irq_vector_t pending_next;

  assign pending = mip_value & mie_q;
  assign pending_next = mip_next & mie_d;
  assign irq_next_o = irq_select(pending_next, mideleg_d, priv_i, global_mie_i, global_sie_i);
  assign wfi_wake_o = |pending;

  // Invariants
  logic [31:0] pending_next_wide;
  logic [31:0] mideleg_next_wide;

  assign pending_next_wide = 32'(pending_next);
  assign mideleg_next_wide = 32'(mideleg_d);

  `MLN_ASSERT(mie_legal, (mie_q & ~MieWritable) == '0, clk_i, rst_ni)
  `MLN_ASSERT(mideleg_legal, (mideleg_q & ~MidelegWritable) == '0, clk_i, rst_ni)
  `MLN_ASSERT(pick_one_ahead, $past(irq_next_o) == irq_select(pending, mideleg_q, $past(priv_i),
                                                              $past(global_mie_i),
                                                              $past(global_sie_i)), clk_i, rst_ni)
  `MLN_ASSERT(next_pick_pending, irq_next_o.valid |-> |pending_next, clk_i, rst_ni)
  `MLN_ASSERT(next_cause_pending, irq_next_o.valid |-> pending_next_wide[irq_next_o.cause], clk_i,
              rst_ni)
  `MLN_ASSERT(m_keeps_own,
              irq_next_o.valid && (priv_i == PrivM) |-> !mideleg_next_wide[irq_next_o.cause],
              clk_i, rst_ni)
  `MLN_ASSERT(bus_error_recorded, |bus_error_i |=> |mlnerr_q, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(next_pick_known, irq_next_o, clk_i, rst_ni)

endmodule
