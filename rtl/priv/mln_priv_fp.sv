// FP control and status: fflags, frm, fcsr and mstatus.FS

`include "mln_assert.svh"

// fflags, frm and fcsr are decoded here like in any CSR block. mstatus.FS is
// kept here too and read, with SD, as extra bits on mstatus and sstatus (and
// F and D on misa) that are ORed into the owning block's value without a hit.
// Retired FP work accrues flags and sets FS to Dirty, and a CSR write in the
// same cycle wins because it is younger. Without Present nothing hits and
// everything reads 0.
module mln_priv_fp #(
    parameter bit Present = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  mln_priv_pkg::csr_addr_t       csr_addr_i,
    input  mln_pkg::csr_op_e              csr_op_i,
    input  mln_pkg::xlen_t                csr_wdata_i,
    input  logic                          csr_write_i,
    output logic                          csr_hit_o,
    output logic                          csr_blocked_o,
    output mln_pkg::xlen_t                csr_rdata_o,
    input  logic                          fp_dirty_i,
    input  logic                          flags_valid_i,
    input  mln_pkg::fp_flags_t            flags_i,
    output logic                    [1:0] fs_o,
    output logic                    [2:0] frm_o
);

  import mln_pkg::*;
  import mln_priv_pkg::*;

  localparam csr_addr_t CsrFflags = 12'h001;
  localparam csr_addr_t CsrFrm = 12'h002;
  localparam csr_addr_t CsrFcsr = 12'h003;

  localparam int unsigned MstatusFs = 13;
  localparam int unsigned MstatusSd = XLen - 1;
  localparam int unsigned MisaD = 3;
  localparam int unsigned MisaF = 5;
  localparam int unsigned FrmShift = 5;

  typedef enum logic [1:0] {
    FsOff     = 2'd0,
    FsInitial = 2'd1,
    FsClean   = 2'd2,
    FsDirty   = 2'd3
  } fs_e;

  fs_e fs_q, fs_d;
  logic [2:0] frm_q, frm_d;
  fp_flags_t fflags_q, fflags_d;

  // CSR read
  logic  hit;
  xlen_t csr_old;

  always_comb begin
    hit = 1'b1;
    csr_old = '0;
    unique case (csr_addr_i)
      CsrFflags: csr_old = XLen'(fflags_q);
      CsrFrm: csr_old = XLen'(frm_q);
      CsrFcsr: csr_old = XLen'({frm_q, fflags_q});
      CsrMstatus, CsrSstatus: begin
        hit = 1'b0;
        csr_old[MstatusFs+:2] = fs_q;
        csr_old[MstatusSd] = (fs_q == FsDirty);
      end
      CsrMisa: begin
        hit = 1'b0;
        csr_old[MisaD] = 1'b1;
        csr_old[MisaF] = 1'b1;
      end
      default: hit = 1'b0;
    endcase
  end

  assign csr_hit_o = Present && hit;
  assign csr_blocked_o = csr_hit_o && (fs_q == FsOff);
  assign csr_rdata_o = Present ? csr_old : '0;

  // Next state
  xlen_t csr_new;

  logic  unused_csr_new;

  assign csr_new = csr_apply(csr_op_i, csr_old, csr_wdata_i);
  assign unused_csr_new = ^{csr_new[XLen-1:MstatusFs+2], csr_new[MstatusFs-1:FrmShift+3]};

  always_comb begin
    fs_d = fs_q;
    frm_d = frm_q;
    fflags_d = fflags_q;

    if (flags_valid_i) begin
      fflags_d = fflags_q | flags_i;
    end
    if (fp_dirty_i || flags_valid_i) begin
      fs_d = FsDirty;
    end

    if (csr_write_i) begin
      unique case (csr_addr_i)
        CsrFflags: begin
          fflags_d = csr_new[$bits(fp_flags_t)-1:0];
          fs_d = FsDirty;
        end
        CsrFrm: begin
          frm_d = csr_new[2:0];
          fs_d  = FsDirty;
        end
        CsrFcsr: begin
          fflags_d = csr_new[$bits(fp_flags_t)-1:0];
          frm_d = csr_new[FrmShift+:3];
          fs_d = FsDirty;
        end
        CsrMstatus, CsrSstatus: fs_d = fs_e'(csr_new[MstatusFs+:2]);
        default: ;
      endcase
    end

    if (!Present) begin
      fs_d = FsOff;
      frm_d = '0;
      fflags_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_q     <= FsOff;
      frm_q    <= '0;
      fflags_q <= '0;
    end else begin
      fs_q     <= fs_d;
      frm_q    <= frm_d;
      fflags_q <= fflags_d;
    end
  end

  assign fs_o  = fs_q;
  assign frm_o = frm_q;

  // FP work retires only while FS is on; the write that turns FS off is a
  // serializing CSR instruction and retires alone
  `MLN_ASSERT(dirty_needs_fs, (fp_dirty_i || flags_valid_i) |-> !Present || fs_q != FsOff, clk_i,
              rst_ni)
  `MLN_ASSERT(blocked_needs_hit, csr_blocked_o |-> csr_hit_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(fs_known, fs_q, clk_i, rst_ni)

endmodule
