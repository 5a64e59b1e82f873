// Cycle-level rules of the core's AXI and snoop ports

`include "mln_assert.svh"

module mln_tb_axi_assert (
    input logic                clk_i,
    input logic                rst_ni,
    input mln_pkg::axi_req_t   axi_req_i,
    input mln_pkg::axi_rsp_t   axi_rsp_i,
    input logic                snoop_valid_i,
    input logic                snoop_ready_i,
    input mln_pkg::line_addr_t snoop_line_i,
    input logic                snoop_ack_i
);
  timeunit 1ns; timeprecision 10ps;

  import mln_pkg::*;

  localparam int unsigned QuietCycles = 2;

  logic [1:0] release_count_d;
  logic [1:0] release_count_q;
  logic       quiet;
  logic       core_handshake_active;

  // Cycles since reset was released, saturating
  always_comb begin
    release_count_d = release_count_q;
    if (release_count_q != 2'd3) release_count_d = release_count_q + 2'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_count_q <= '0;
    else release_count_q <= release_count_d;
  end

  assign quiet = !rst_ni || release_count_q < 2'(QuietCycles);
  assign core_handshake_active = axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.ar_valid
      || axi_req_i.b_ready || axi_req_i.r_ready || snoop_ready_i || snoop_ack_i;

  function automatic logic fill_shape(axi_ax_t ax);
    return ax.len == 8'd3 && ax.size == 3'd4 && ax.burst == AxiBurstIncr && ax.addr[5:0] == '0;
  endfunction

  function automatic logic single_shape(axi_ax_t ax);
    return ax.len == 8'd0 && ax.size <= 3'd3 && (ax.addr & ((40'd1 << ax.size) - 40'd1)) == '0;
  endfunction

  // Flops start at random values, and one with an asynchronous reset takes its reset value only at an
  // edge of its reset or of the clock. The first reset after time zero is therefore checked from its
  // first clock edge; a reset asserted while the core runs is checked 0.1 ns after it falls.
  bit reset_settled = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni && !reset_settled) begin
      #0.1;
      reset_settled = 1'b1;
      if (!rst_ni) begin
        reset_quiet_first_edge :
        assert (!core_handshake_active)
        else $error("assertion %m.reset_quiet_first_edge failed");
      end
    end
  end

  // No valid or ready of the core while reset is asserted and at the first two
  // rising edges after its release
  `MLN_ASSERT(reset_quiet, quiet |-> !core_handshake_active, clk_i, reset_settled)

  always @(negedge rst_ni) begin
    if (reset_settled) begin
      #0.1;
      if (!rst_ni) begin
        reset_quiet_asynchronous :
        assert (!core_handshake_active)
        else $error("assertion %m.reset_quiet_asynchronous failed");
      end
    end
  end

  always @(negedge clk_i) begin
    if (!rst_ni && reset_settled) begin
      reset_quiet_falling :
      assert (!core_handshake_active)
      else $error("assertion %m.reset_quiet_falling failed");
    end
  end

  // Valid held until ready, payload stable
  `MLN_ASSERT_HANDSHAKE(ar_channel, axi_req_i.ar_valid, axi_rsp_i.ar_ready, axi_req_i.ar, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(aw_channel, axi_req_i.aw_valid, axi_rsp_i.aw_ready, axi_req_i.aw, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(w_channel, axi_req_i.w_valid, axi_rsp_i.w_ready, axi_req_i.w, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(r_channel, axi_rsp_i.r_valid, axi_req_i.r_ready, axi_rsp_i.r, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(b_channel, axi_rsp_i.b_valid, axi_req_i.b_ready, axi_rsp_i.b, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(snoop_channel, snoop_valid_i, snoop_ready_i, snoop_line_i, clk_i, rst_ni)

  // Known control outside reset
  `MLN_ASSERT_KNOWN(core_controls_known, core_handshake_active, clk_i, rst_ni)

  // Burst shapes and ID ranges
  `MLN_ASSERT(ar_shape, axi_req_i.ar_valid |-> fill_shape(axi_req_i.ar) || single_shape(axi_req_i.ar), clk_i,
              rst_ni)
  `MLN_ASSERT(aw_shape, axi_req_i.aw_valid |-> fill_shape(axi_req_i.aw) || single_shape(axi_req_i.aw), clk_i,
              rst_ni)
  `MLN_ASSERT(ar_id_range, axi_req_i.ar_valid |-> axi_req_i.ar.id < 4'(NumReadIds), clk_i, rst_ni)
  `MLN_ASSERT(aw_id_range, axi_req_i.aw_valid |-> axi_req_i.aw.id >= 4'(NumReadIds), clk_i, rst_ni)
  `MLN_ASSERT(ar_not_locked, axi_req_i.ar_valid |-> !axi_req_i.ar.lock, clk_i, rst_ni)
  `MLN_ASSERT(aw_not_locked, axi_req_i.aw_valid |-> !axi_req_i.aw.lock, clk_i, rst_ni)
endmodule
