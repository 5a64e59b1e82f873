// Physical memory protection checker

`include "mln_assert.svh"

// Every entry turns its address register into an inclusive granule range
// [low, high] and compares it with the first and last granule of the access.
// The lowest-numbered entry that overlaps the access decides: it must cover
// every byte and, unless it is an unlocked entry seen from M mode, grant the
// access type. An empty TOR range never matches.
module mln_pmp (
    input  mln_pkg::pmp_state_t       pmp_i,
    input  mln_pkg::paddr_t           addr_i,
    input  logic                [4:0] size_bytes_i,
    input  mln_pkg::access_e          access_i,
    input  mln_pkg::priv_e            priv_i,
    output logic                      allow_o
);

  import mln_pkg::*;

  localparam int unsigned GranuleWidth = PaWidth - 2;

  typedef logic [GranuleWidth-1:0] granule_t;

  // Access span in granules
  logic [GranuleWidth:0] first_granule;
  logic [GranuleWidth:0] last_granule;
  logic [           2:0] extra_granules;
  logic [           1:0] unused_end_offset;

  assign {extra_granules, unused_end_offset} = 5'(addr_i[1:0]) + size_bytes_i - 5'd1;
  assign first_granule = {1'b0, addr_i[PaWidth-1:2]};
  assign last_granule = first_granule + (GranuleWidth + 1)'(extra_granules);

  // Per-entry range and match
  granule_t [NumPmpEntries-1:0] low;
  granule_t [NumPmpEntries-1:0] high;
  logic     [NumPmpEntries-1:0] range_valid;
  logic     [NumPmpEntries-1:0] overlap;
  logic     [NumPmpEntries-1:0] contained;
  logic     [NumPmpEntries-1:0] grant;

  always_comb begin
    for (int i = 0; i < NumPmpEntries; i++) begin
      granule_t region_base;
      granule_t napot_span;
      granule_t previous;

      region_base = pmp_i.addr[i];
      previous = (i == 0) ? '0 : pmp_i.addr[i-1];

      // Trailing ones and the zero above them are the NAPOT don't-care bits
      napot_span = region_base ^ (region_base + granule_t'(1));

      unique case (pmp_i.cfg[i].mode)
        PmpTor: begin
          low[i] = previous;
          high[i] = region_base - granule_t'(1);
          range_valid[i] = region_base > previous;
        end
        PmpNa4: begin
          low[i] = region_base;
          high[i] = region_base;
          range_valid[i] = 1'b1;
        end
        PmpNapot: begin
          low[i] = region_base & ~napot_span;
          high[i] = region_base | napot_span;
          range_valid[i] = 1'b1;
        end
        default: begin
          low[i] = '0;
          high[i] = '0;
          range_valid[i] = 1'b0;
        end
      endcase

      overlap[i] = range_valid[i] && (first_granule <= {1'b0, high[i]}) &&
          (last_granule >= {1'b0, low[i]});
      contained[i] = (first_granule >= {1'b0, low[i]}) && (last_granule <= {1'b0, high[i]});

      unique case (access_i)
        AccessRead: grant[i] = pmp_i.cfg[i].read;
        AccessWrite: grant[i] = pmp_i.cfg[i].write;
        AccessExecute: grant[i] = pmp_i.cfg[i].execute;
        default: grant[i] = 1'b0;
      endcase
      if (priv_i == PrivM && !pmp_i.cfg[i].lock) begin
        grant[i] = 1'b1;
      end
    end
  end

  // Lowest-numbered overlapping entry decides
  always_comb begin
    allow_o = (priv_i == PrivM);
    for (int i = NumPmpEntries - 1; i >= 0; i--) begin
      if (overlap[i]) begin
        allow_o = contained[i] && grant[i];
      end
    end
  end

`ifndef SYNTHESIS
  // No clock here, so the size check is a deferred immediate assertion
  always_comb begin
    size_legal :
    assert final ($onehot0(size_bytes_i))
    else $error("mln_pmp: access size %0d is not a power of two", size_bytes_i);
  end
`endif

endmodule
