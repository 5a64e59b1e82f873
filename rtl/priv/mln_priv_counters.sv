// Cycle, retired-instruction and hpm counters with their event selectors

`include "mln_assert.svh"

// mcycle counts every cycle, minstret the committed instructions, and each of
// mhpmcounter3..10 the increment of the event its mhpmevent selects. Counters
// 11..31 and their events read zero. A CSR write to a counter replaces that
// cycle's increment, and mcountinhibit stops a counter without blocking writes.
// In debug mode with dcsr.stopcount set every counter stops the same way.
// The event increments are registered first, because they come from every
// unit of the core, so an hpm counter runs one cycle behind its event.
module mln_priv_counters (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  mln_priv_pkg::csr_addr_t             csr_addr_i,
    input  mln_pkg::csr_op_e                    csr_op_i,
    input  mln_pkg::xlen_t                      csr_wdata_i,
    input  logic                                csr_write_i,
    output logic                                csr_hit_o,
    output mln_pkg::xlen_t                      csr_rdata_o,
    output logic                                csr_blocked_o,
    input  mln_pkg::priv_e                      priv_i,
    input  mln_priv_pkg::counter_vector_t       mcounteren_i,
    input  mln_priv_pkg::counter_vector_t       scounteren_i,
    input  mln_priv_pkg::instret_t              instret_i,
    input  mln_pkg::hpm_increments_t            hpm_i,
    input  logic                                stop_i
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  localparam int unsigned HpmEventWidth = $clog2(NumHpmEvents);

  xlen_t mcycle_q, mcycle_d;
  xlen_t minstret_q, minstret_d;
  xlen_t [LastHpmCounter:FirstHpmCounter] hpm_counter_q, hpm_counter_d;
  hpm_event_e [LastHpmCounter:FirstHpmCounter] hpm_event_q, hpm_event_d;
  counter_vector_t inhibit_q, inhibit_d;

  // Address decode
  counter_index_t index;
  logic in_user_block;
  logic in_machine_block;
  logic in_event_block;
  logic counter_access;
  logic inhibit_access;
  logic event_access;

  assign index = csr_addr_i[CounterIndexWidth-1:0];
  assign in_user_block = csr_addr_i[11:CounterIndexWidth] == CsrUserCounterBlock;
  assign in_machine_block = csr_addr_i[11:CounterIndexWidth] == CsrMachineCounterBlock;
  assign in_event_block = csr_addr_i[11:CounterIndexWidth] == CsrEventBlock;

  // time has no source in the core, so it does not exist here
  assign counter_access = (in_user_block || in_machine_block) && (index != CounterTime);
  assign inhibit_access = in_event_block && (index == CounterCycle);
  assign event_access = in_event_block && (index >= FirstHpmIndex);
  assign csr_hit_o = counter_access || inhibit_access || event_access;

  // User mirrors are gated by mcounteren in S and by both enables in U
  always_comb begin
    csr_blocked_o = 1'b0;
    if (in_user_block) begin
      unique case (priv_i)
        PrivS:   csr_blocked_o = !mcounteren_i[index];
        PrivU:   csr_blocked_o = !(mcounteren_i[index] && scounteren_i[index]);
        default: csr_blocked_o = 1'b0;
      endcase
    end
  end

  // Views over the whole counter index space
  xlen_t [NumCounters-1:0] counter_view;
  hpm_event_e [NumCounters-1:0] event_view;

  always_comb begin
    counter_view                 = '0;
    event_view                   = '{default: HpmNone};
    counter_view[CounterCycle]   = mcycle_q;
    counter_view[CounterInstret] = minstret_q;
    for (int i = FirstHpmCounter; i <= LastHpmCounter; i++) begin
      counter_view[i] = hpm_counter_q[i];
      event_view[i]   = hpm_event_q[i];
    end
  end

  // CSR read
  xlen_t csr_old;
  xlen_t csr_new;

  always_comb begin
    csr_old = '0;
    if (counter_access) begin
      csr_old = counter_view[index];
    end else if (inhibit_access) begin
      csr_old = XLen'(inhibit_q);
    end else if (event_access) begin
      csr_old = XLen'(event_view[index]);
    end
  end

  assign csr_rdata_o = csr_old;
  assign csr_new = csr_apply(csr_op_i, csr_old, csr_wdata_i);

  // Event values past the last event are not kept
  hpm_event_e event_written;

  assign event_written = (csr_new < XLen'(NumHpmEvents)) ?
      hpm_event_e'(csr_new[HpmEventWidth-1:0]) : HpmNone;

  // Write strobes
  logic write_counter;
  logic write_inhibit;
  logic write_event;

  assign write_counter = csr_write_i && in_machine_block && (index != CounterTime);
  assign write_inhibit = csr_write_i && inhibit_access;
  assign write_event   = csr_write_i && event_access;

  // Event selection; HpmNone counts nothing whatever its increment slot holds
  logic [LastHpmCounter:FirstHpmCounter][HpmIncrementWidth-1:0] hpm_increment;

  hpm_increments_t hpm_q;

  // The debug stop is delayed with the increments, so that an hpm counter
  // stops on the same events as mcycle and minstret
  logic hpm_stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hpm_q      <= '0;
      hpm_stop_q <= 1'b0;
    end else begin
      hpm_q      <= hpm_i;
      hpm_stop_q <= stop_i;
    end
  end

  always_comb begin
    for (int i = FirstHpmCounter; i <= LastHpmCounter; i++) begin
      hpm_increment[i] = (hpm_event_q[i] == HpmNone) ? '0 :
          hpm_q[hpm_event_q[i][HpmEventWidth-1:0]];
    end
  end

  // Increments and writes
  always_comb begin
    inhibit_d = write_inhibit ? (csr_new[NumCounters-1:0] & CountersImplemented) : inhibit_q;

    if (write_counter && (index == CounterCycle)) begin
      mcycle_d = csr_new;
    end else if (!inhibit_q[CounterCycle] && !stop_i) begin
      mcycle_d = mcycle_q + 1'b1;
    end else begin
      mcycle_d = mcycle_q;
    end

    if (write_counter && (index == CounterInstret)) begin
      minstret_d = csr_new;
    end else if (!inhibit_q[CounterInstret] && !stop_i) begin
      minstret_d = minstret_q + XLen'(instret_i);
    end else begin
      minstret_d = minstret_q;
    end

    for (int i = FirstHpmCounter; i <= LastHpmCounter; i++) begin
      if (write_counter && (index == counter_index_t'(i))) begin
        hpm_counter_d[i] = csr_new;
      end else if (!inhibit_q[i] && !hpm_stop_q) begin
        hpm_counter_d[i] = hpm_counter_q[i] + XLen'(hpm_increment[i]);
      end else begin
        hpm_counter_d[i] = hpm_counter_q[i];
      end

      if (write_event && (index == counter_index_t'(i))) begin
        hpm_event_d[i] = event_written;
      end else begin
        hpm_event_d[i] = hpm_event_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcycle_q      <= '0;
      minstret_q    <= '0;
      hpm_counter_q <= '0;
      hpm_event_q   <= '{default: HpmNone};
      inhibit_q     <= '0;
    end else begin
      mcycle_q      <= mcycle_d;
      minstret_q    <= minstret_d;
      hpm_counter_q <= hpm_counter_d;
      hpm_event_q   <= hpm_event_d;
      inhibit_q     <= inhibit_d;
    end
  end

  // Invariants
  `MLN_ASSERT(inhibit_legal, (inhibit_q & ~CountersImplemented) == '0, clk_i, rst_ni)
  `MLN_ASSERT(cycle_inhibited, inhibit_q[CounterCycle] && !write_counter |=> $stable(mcycle_q),
              clk_i, rst_ni)

  for (genvar i = FirstHpmCounter; i <= LastHpmCounter; i++) begin : gen_event_checks
    `MLN_ASSERT(event_legal, 32'(hpm_event_q[i]) < NumHpmEvents, clk_i, rst_ni)
  end

endmodule
