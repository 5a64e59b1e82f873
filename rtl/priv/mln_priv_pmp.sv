// PMP configuration and address registers

`include "mln_assert.svh"

// pmpcfg0 and pmpcfg2 hold the 16 configuration bytes and pmpaddr0..15 the
// region addresses (4-byte granularity). Every byte of a pmpcfg write is
// legalized on its own: a locked entry keeps its byte, the reserved W=1 R=0
// combination keeps the previous byte, and the two reserved bits read zero.
// The other even pmpcfg registers and pmpaddr16..63 exist and read zero.
module mln_priv_pmp (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  mln_priv_pkg::csr_addr_t csr_addr_i,
    input  mln_pkg::csr_op_e        csr_op_i,
    input  mln_pkg::xlen_t          csr_wdata_i,
    input  logic                    csr_write_i,
    output logic                    csr_hit_o,
    output mln_pkg::xlen_t          csr_rdata_o,
    output mln_pkg::pmp_state_t     pmp_o
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  localparam int unsigned EntryIndexWidth = $clog2(NumPmpEntries);
  localparam int unsigned GroupIndexWidth = 3;

  typedef logic [PmpAddrWidth-1:0] pmp_addr_t;

  pmp_cfg_t [NumPmpEntries-1:0] cfg_q, cfg_d;
  pmp_addr_t [NumPmpEntries-1:0] addr_q, addr_d;

  // Address decode
  logic cfg_access;
  logic [GroupIndexWidth-1:0] cfg_group;
  logic addr_access;
  logic addr_high_access;
  logic [EntryIndexWidth-1:0] entry;

  assign cfg_access = (csr_addr_i[11:4] == CsrPmpcfgBlock) && !csr_addr_i[0];
  assign cfg_group = csr_addr_i[GroupIndexWidth:1];
  assign addr_access = csr_addr_i[11:4] == CsrPmpaddrBlock;
  assign addr_high_access = (csr_addr_i[11:4] >= CsrPmpaddrHighFirst) &&
      (csr_addr_i[11:4] <= CsrPmpaddrHighLast);
  assign entry = csr_addr_i[EntryIndexWidth-1:0];
  assign csr_hit_o = cfg_access || addr_access || addr_high_access;

  // CSR read
  xlen_t csr_old;
  xlen_t csr_new;

  always_comb begin
    csr_old = '0;
    if (cfg_access) begin
      for (int group = 0; group < PmpCfgGroups; group++) begin
        if (cfg_group == GroupIndexWidth'(group)) begin
          csr_old = cfg_q[group*PmpEntriesPerCfg+:PmpEntriesPerCfg];
        end
      end
    end else if (addr_access) begin
      csr_old = XLen'(addr_q[entry]);
    end
  end

  assign csr_rdata_o = csr_old;
  assign csr_new = csr_apply(csr_op_i, csr_old, csr_wdata_i);

  // Per-entry legalization, independent of the write enable
  pmp_cfg_t [NumPmpEntries-1:0] cfg_written;
  logic [NumPmpEntries-1:0] cfg_writable;
  logic [NumPmpEntries-1:0] addr_writable;
  logic [NumPmpEntries-1:0] tor_locked;

  always_comb begin
    for (int group = 0; group < PmpCfgGroups; group++) begin
      for (int slot = 0; slot < PmpEntriesPerCfg; slot++) begin
        cfg_written[group*PmpEntriesPerCfg+slot] = pmp_cfg_t'(csr_new[slot*PmpCfgWidth+:PmpCfgWidth]);
        cfg_written[group*PmpEntriesPerCfg+slot].reserved = '0;
        cfg_writable[group*PmpEntriesPerCfg+slot] = cfg_access &&
            (cfg_group == GroupIndexWidth'(group)) && !cfg_q[group*PmpEntriesPerCfg+slot].lock &&
            !(cfg_written[group*PmpEntriesPerCfg+slot].write &&
              !cfg_written[group*PmpEntriesPerCfg+slot].read);
      end
    end
  end

  // A locked TOR entry also locks the address below it
  always_comb begin
    tor_locked = '0;
    for (int i = 0; i < NumPmpEntries - 1; i++) begin
      tor_locked[i] = cfg_q[i+1].lock && (cfg_q[i+1].mode == PmpTor);
    end
    for (int i = 0; i < NumPmpEntries; i++) begin
      addr_writable[i] = addr_access && (entry == EntryIndexWidth'(i)) && !cfg_q[i].lock &&
          !tor_locked[i];
    end
  end

  always_comb begin
    cfg_d = cfg_q;
    addr_d = addr_q;
    for (int i = 0; i < NumPmpEntries; i++) begin
      if (cfg_writable[i] && csr_write_i) begin
        cfg_d[i] = cfg_written[i];
      end
      if (addr_writable[i] && csr_write_i) begin
        addr_d[i] = csr_new[PmpAddrWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q  <= '0;
      addr_q <= '0;
    end else begin
      cfg_q  <= cfg_d;
      addr_q <= addr_d;
    end
  end

  assign pmp_o = '{cfg: cfg_q, addr: addr_q};

  // Invariants
  for (genvar i = 0; i < NumPmpEntries; i++) begin : gen_entry_checks
    `MLN_ASSERT(locked_cfg_stable, cfg_q[i].lock |=> $stable(cfg_q[i]), clk_i, rst_ni)
    `MLN_ASSERT(locked_addr_stable, cfg_q[i].lock |=> $stable(addr_q[i]), clk_i, rst_ni)
    `MLN_ASSERT(no_reserved_rw, !(cfg_q[i].write && !cfg_q[i].read), clk_i, rst_ni)
    `MLN_ASSERT(reserved_zero, cfg_q[i].reserved == '0, clk_i, rst_ni)
  end

endmodule
