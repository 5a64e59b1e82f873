// Port types of mln_core for the gate-level testbenches

// Icarus cannot read mln_pkg, so the port structs are written out again here
// without enums. make gls first has slang compare every field with mln_pkg.
package mln_gls_pkg;

  localparam int unsigned XLen = 64;
  localparam int unsigned PaWidth = 40;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = PaWidth - LineOffsetWidth;
  localparam int unsigned EpochWidth = 1;
  localparam int unsigned NumEpochs = 2;
  localparam int unsigned SeqWidth = 16;

  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiUserWidth = 1;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  typedef logic [XLen-1:0] xlen_t;
  typedef logic [PaWidth-1:0] paddr_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [NumEpochs-1:0] epoch_mask_t;

  // AXI4
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [PaWidth-1:0]      addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [AxiUserWidth-1:0] user;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    logic    aw_valid;
    axi_ax_t aw;
    logic    w_valid;
    axi_w_t  w;
    logic    b_ready;
    logic    ar_valid;
    axi_ax_t ar;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // Retire trace
  typedef struct packed {
    logic        valid;
    logic        speculative;
    logic        behind;
    epoch_t      epoch;
    seq_t        seq;
    xlen_t       pc;
    logic [31:0] insn;
    logic [1:0]  priv;
    logic        rd_write;
    logic        rd_late;
    logic        rd_fp;
    logic [4:0]  rd;
    xlen_t       rd_wdata;
    logic        mem_write;
    xlen_t       mem_vaddr;
    paddr_t      mem_paddr;
    logic [1:0]  mem_size;
    xlen_t       mem_wdata;
    logic        trap;
    logic        is_interrupt;
    logic [4:0]  cause;
    xlen_t       tval;
    logic        debug;
  } trace_retire_t;

  typedef struct packed {
    logic       valid;
    paddr_t     paddr;
    logic [7:0] byte_mask;
    xlen_t      data;
  } trace_drain_t;

  typedef struct packed {
    logic        commit;
    logic        fail;
    epoch_t      epoch;
    epoch_mask_t fail_epochs;
    logic [3:0]  fail_cause;
  } trace_event_t;

  typedef struct packed {
    logic       valid;
    seq_t       seq;
    logic       rd_fp;
    logic [4:0] rd;
    xlen_t      wdata;
  } trace_late_t;

  typedef struct packed {
    trace_retire_t [1:0] retire;
    trace_late_t         late;
    trace_drain_t        drain;
    trace_event_t        spec_event;
  } trace_t;

endpackage
