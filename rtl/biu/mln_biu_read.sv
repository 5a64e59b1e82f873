// Bus interface read path: AR arbitration, read-ID pool and R routing

`include "mln_assert.svh"

// Every read takes one of eight IDs for its lifetime, so responses may come
// back in any order across IDs. Uncached loads go first, then I-cache and L1D
// fills alternate. A fill whose line still waits in the write-back buffer, or
// has not received its B response, is held back because AXI does not order a
// read behind a write. R beats are routed by ID through one register stage.
module mln_biu_read #(
    parameter int unsigned NumWriteback = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // I-cache fills
    input  logic                ic_req_valid_i,
    output logic                ic_req_ready_o,
    input  mln_pkg::fill_req_t  ic_req_i,
    output logic                ic_beat_valid_o,
    output mln_pkg::fill_beat_t ic_beat_o,

    // L1D fills
    input  logic                dc_req_valid_i,
    output logic                dc_req_ready_o,
    input  mln_pkg::fill_req_t  dc_req_i,
    output logic                dc_beat_valid_o,
    output mln_pkg::fill_beat_t dc_beat_o,

    // Uncached loads
    input  logic                   uc_req_valid_i,
    output logic                   uc_req_ready_o,
    input  mln_pkg::paddr_t        uc_req_addr_i,
    input  mln_pkg::mem_size_e     uc_req_size_i,
    output logic                   uc_rsp_valid_o,
    output mln_pkg::uncached_rsp_t uc_rsp_o,

    // Lines not yet written back
    input logic                [NumWriteback-1:0] wb_pending_i,
    input mln_pkg::line_addr_t [NumWriteback-1:0] wb_line_i,

    // AXI read channels
    output logic             ar_valid_o,
    output mln_pkg::axi_ax_t ar_o,
    input  logic             ar_ready_i,
    input  logic             r_valid_i,
    input  mln_pkg::axi_r_t  r_i,
    output logic             r_ready_o
);

  import mln_pkg::*;

  localparam int unsigned IdIndexWidth = $clog2(NumReadIds);

  typedef enum logic [1:0] {
    ClientIcache,
    ClientDcache,
    ClientUncached
  } client_e;

  typedef struct packed {
    client_e                 client;
    logic [FillTagWidth-1:0] tag;
    logic [3:0]              byte_offset;
    logic [1:0]              beat;
  } read_slot_t;

  // ID pool
  logic       [  NumReadIds-1:0] id_busy_q;
  read_slot_t [  NumReadIds-1:0] id_slot_q;
  logic                          id_free;
  logic       [IdIndexWidth-1:0] id_free_index;

  always_comb begin
    id_free = 1'b0;
    id_free_index = '0;
    for (int i = NumReadIds - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_free = 1'b1;
        id_free_index = IdIndexWidth'(i);
      end
    end
  end

  // Prefetch marks matter only to the caches
  logic unused_request_bits;
  assign unused_request_bits = ^{ic_req_i.unique_copy, ic_req_i.prefetch, dc_req_i.prefetch};

  // Write-back hazard
  function automatic logic line_pending(line_addr_t line, logic [NumWriteback-1:0] pending,
                                        line_addr_t [NumWriteback-1:0] lines);
    logic match;
    match = 1'b0;
    for (int i = 0; i < NumWriteback; i++) begin
      match |= pending[i] && (lines[i] == line);
    end
    return match;
  endfunction

  logic ic_blocked;
  logic dc_blocked;

  assign ic_blocked = line_pending(ic_req_i.line, wb_pending_i, wb_line_i);
  assign dc_blocked = line_pending(dc_req_i.line, wb_pending_i, wb_line_i);

  // Arbitration
  logic ar_valid_q;
  axi_ax_t ar_q;
  logic ar_load;
  logic prefer_icache_q;
  logic grant_uc;
  logic grant_ic;
  logic grant_dc;
  logic ic_eligible;
  logic dc_eligible;

  assign ar_load = (!ar_valid_q || ar_ready_i) && id_free;
  assign ic_eligible = ic_req_valid_i && !ic_blocked;
  assign dc_eligible = dc_req_valid_i && !dc_blocked;

  always_comb begin
    grant_uc = 1'b0;
    grant_ic = 1'b0;
    grant_dc = 1'b0;
    if (ar_load) begin
      if (uc_req_valid_i) begin
        grant_uc = 1'b1;
      end else if (ic_eligible && (prefer_icache_q || !dc_eligible)) begin
        grant_ic = 1'b1;
      end else if (dc_eligible) begin
        grant_dc = 1'b1;
      end
    end
  end

  assign uc_req_ready_o = grant_uc;
  assign ic_req_ready_o = grant_ic;
  assign dc_req_ready_o = grant_dc;

  // AR register
  axi_ax_t ar_d;
  read_slot_t slot_d;

  always_comb begin
    ar_d = '0;
    ar_d.id = AxiIdWidth'(id_free_index);
    ar_d.burst = AxiBurstIncr;
    slot_d = '0;
    if (grant_uc) begin
      ar_d.addr = uc_req_addr_i;
      ar_d.len = 8'd0;
      ar_d.size = {1'b0, uc_req_size_i};
      ar_d.cache = 4'b0000;
      slot_d.client = ClientUncached;
      slot_d.byte_offset = uc_req_addr_i[3:0];
    end else begin
      ar_d.len   = 8'(BeatsPerLine - 1);
      ar_d.size  = 3'd4;
      ar_d.cache = 4'b0011;
      if (grant_ic) begin
        ar_d.addr = {ic_req_i.line, LineOffsetWidth'(0)};
        ar_d.prot = 3'b100;
        slot_d.client = ClientIcache;
        slot_d.tag = ic_req_i.tag;
      end else begin
        ar_d.addr = {dc_req_i.line, LineOffsetWidth'(0)};
        ar_d.user = AxiUserWidth'(dc_req_i.unique_copy);
        slot_d.client = ClientDcache;
        slot_d.tag = dc_req_i.tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      prefer_icache_q <= 1'b0;
    end else begin
      if (grant_uc || grant_ic || grant_dc) begin
        ar_valid_q <= 1'b1;
        ar_q <= ar_d;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
      if (grant_ic) begin
        prefer_icache_q <= 1'b0;
      end else if (grant_dc) begin
        prefer_icache_q <= 1'b1;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // R routing
  logic r_ready_q;
  logic [IdIndexWidth-1:0] r_id;
  read_slot_t r_slot;
  logic r_fire;

  assign r_ready_o = r_ready_q;
  assign r_fire = r_valid_i && r_ready_q;
  assign r_id = r_i.id[IdIndexWidth-1:0];
  assign r_slot = id_slot_q[r_id];

  logic ic_beat_valid_q;
  logic dc_beat_valid_q;
  logic uc_rsp_valid_q;
  fill_beat_t beat_q;
  uncached_rsp_t uc_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      id_busy_q <= '0;
      id_slot_q <= '0;
      ic_beat_valid_q <= 1'b0;
      dc_beat_valid_q <= 1'b0;
      uc_rsp_valid_q <= 1'b0;
      beat_q <= '0;
      uc_rsp_q <= '0;
    end else begin
      r_ready_q <= 1'b1;
      ic_beat_valid_q <= r_fire && (r_slot.client == ClientIcache);
      dc_beat_valid_q <= r_fire && (r_slot.client == ClientDcache);
      uc_rsp_valid_q <= r_fire && (r_slot.client == ClientUncached);

      if (r_fire) begin
        beat_q.tag <= r_slot.tag;
        beat_q.beat <= r_slot.beat;
        beat_q.data <= r_i.data;
        beat_q.error <= r_i.resp[1];
        beat_q.last <= r_i.last;
        uc_rsp_q.rdata <= XLen'(r_i.data >> {r_slot.byte_offset, 3'b000});
        uc_rsp_q.error <= r_i.resp[1];
        id_slot_q[r_id].beat <= r_slot.beat + 2'd1;
      end

      // Allocate on AR load, free on the last beat
      for (int i = 0; i < NumReadIds; i++) begin
        if (r_fire && r_i.last && (r_id == IdIndexWidth'(i))) begin
          id_busy_q[i] <= 1'b0;
        end
        if ((grant_uc || grant_ic || grant_dc) && (id_free_index == IdIndexWidth'(i))) begin
          id_busy_q[i] <= 1'b1;
          id_slot_q[i] <= slot_d;
        end
      end
    end
  end

  assign ic_beat_valid_o = ic_beat_valid_q;
  assign dc_beat_valid_o = dc_beat_valid_q;
  assign ic_beat_o = beat_q;
  assign dc_beat_o = beat_q;
  assign uc_rsp_valid_o = uc_rsp_valid_q;
  assign uc_rsp_o = uc_rsp_q;

  // Protocol checks
  `MLN_ASSERT_HANDSHAKE(ar_stable, ar_valid_o, ar_ready_i, ar_o, clk_i, rst_ni)
  `MLN_ASSERT(r_id_in_use, r_fire |-> id_busy_q[r_id], clk_i, rst_ni)
  `MLN_ASSERT(r_id_in_range, r_valid_i |-> (r_i.id < AxiIdWidth'(NumReadIds)), clk_i, rst_ni)
  `MLN_ASSERT(r_last_on_fourth,
              r_fire && (r_slot.client != ClientUncached) |-> (r_i.last == (r_slot.beat == 2'd3)),
              clk_i, rst_ni)
  `MLN_ASSERT(r_single_uncached, r_fire && (r_slot.client == ClientUncached) |-> r_i.last, clk_i,
              rst_ni)
  `MLN_ASSERT_ONEHOT0(one_grant, {grant_uc, grant_ic, grant_dc}, clk_i, rst_ni)
  `MLN_ASSERT(no_read_behind_writeback, grant_ic || grant_dc |-> !line_pending(
                                        grant_ic ? ic_req_i.line : dc_req_i.line, wb_pending_i,
                                        wb_line_i), clk_i, rst_ni)

endmodule
