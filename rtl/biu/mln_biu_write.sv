// Bus interface write path: write-back buffer and uncached stores

`include "mln_assert.svh"

// Dirty lines wait in a four-line buffer until their B response, so that a
// read of the same line can be held back and a snoop can wait for the data to
// reach the L2. One write at a time is sent: AW with its W beats, oldest
// buffered line first, an uncached store ahead of buffered lines because its
// instruction waits for it. B responses free entries by ID.
module mln_biu_write #(
    parameter int unsigned NumWriteback = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Write-backs from the L1D
    input  logic                    wb_valid_i,
    output logic                    wb_ready_o,
    input  mln_pkg::writeback_req_t wb_i,

    // Uncached stores
    input  logic               uc_req_valid_i,
    output logic               uc_req_ready_o,
    input  mln_pkg::paddr_t    uc_req_addr_i,
    input  mln_pkg::mem_size_e uc_req_size_i,
    input  mln_pkg::xlen_t     uc_req_wdata_i,
    output logic               uc_rsp_valid_o,
    output logic               uc_rsp_error_o,

    // Lines not yet written back, for reads and snoops
    output logic                [NumWriteback-1:0] wb_pending_o,
    output mln_pkg::line_addr_t [NumWriteback-1:0] wb_line_o,

    output logic write_error_o,

    // AXI write channels
    output logic             aw_valid_o,
    output mln_pkg::axi_ax_t aw_o,
    input  logic             aw_ready_i,
    output logic             w_valid_o,
    output mln_pkg::axi_w_t  w_o,
    input  logic             w_ready_i,
    input  logic             b_valid_i,
    input  mln_pkg::axi_b_t  b_i,
    output logic             b_ready_o
);

  import mln_pkg::*;

  localparam int unsigned EntryIndexWidth = $clog2(NumWriteback);
  localparam logic [AxiIdWidth-1:0] WritebackIdBase = AxiIdWidth'(NumReadIds);
  localparam logic [AxiIdWidth-1:0] UncachedId = AxiIdWidth'(NumReadIds + NumWriteback);

  // Buffer entries: valid until B, sent once AW and W are out
  logic       [   NumWriteback-1:0]                      entry_valid_q;
  logic       [   NumWriteback-1:0]                      entry_sent_q;
  line_addr_t [   NumWriteback-1:0]                      entry_line_q;
  logic       [   NumWriteback-1:0][      LineWidth-1:0] entry_data_q;

  // Allocation order, so lines leave oldest first
  logic       [   NumWriteback-1:0][EntryIndexWidth-1:0] order_q;
  logic       [  EntryIndexWidth:0]                      order_count_q;

  logic                                                  entry_free;
  logic       [EntryIndexWidth-1:0]                      entry_free_index;

  always_comb begin
    entry_free = 1'b0;
    entry_free_index = '0;
    for (int i = NumWriteback - 1; i >= 0; i--) begin
      if (!entry_valid_q[i]) begin
        entry_free = 1'b1;
        entry_free_index = EntryIndexWidth'(i);
      end
    end
  end

  assign wb_ready_o = entry_free;
  assign wb_pending_o = entry_valid_q;
  assign wb_line_o = entry_line_q;

  // Uncached store holding register
  logic uc_valid_q;
  logic uc_sent_q;
  paddr_t uc_addr_q;
  mem_size_e uc_size_q;
  xlen_t uc_wdata_q;

  assign uc_req_ready_o = !uc_valid_q;

  // Send engine
  typedef enum logic [1:0] {
    SendIdle,
    SendWriteback,
    SendUncached
  } send_state_e;

  send_state_e send_state_q;
  logic [EntryIndexWidth-1:0] send_entry_q;
  logic [1:0] send_beat_q;
  logic aw_valid_q;
  axi_ax_t aw_q;
  logic w_valid_q;
  axi_w_t w_q;

  logic start_uncached;
  logic start_writeback;
  logic [EntryIndexWidth-1:0] next_entry;

  assign next_entry = order_q[0];
  assign start_uncached = (send_state_q == SendIdle) && uc_valid_q && !uc_sent_q;
  assign start_writeback = (send_state_q == SendIdle) && !start_uncached && (order_count_q != '0);

  logic w_fire;
  logic aw_fire;
  logic b_fire;

  assign aw_fire = aw_valid_q && aw_ready_i;
  assign w_fire  = w_valid_q && w_ready_i;
  assign b_fire  = b_valid_i && b_ready_o;

  // Uncached data in its byte lanes
  logic [AxiStrbWidth-1:0] uc_strb;
  logic [AxiDataWidth-1:0] uc_lanes;

  always_comb begin
    unique case (uc_size_q)
      Size1:   uc_strb = AxiStrbWidth'(16'h0001) << uc_addr_q[3:0];
      Size2:   uc_strb = AxiStrbWidth'(16'h0003) << uc_addr_q[3:0];
      Size4:   uc_strb = AxiStrbWidth'(16'h000F) << uc_addr_q[3:0];
      default: uc_strb = AxiStrbWidth'(16'h00FF) << uc_addr_q[3:0];
    endcase
    uc_lanes = AxiDataWidth'(uc_wdata_q) << {uc_addr_q[3:0], 3'b000};
  end

  logic b_for_uncached;
  logic [EntryIndexWidth-1:0] b_entry;

  assign b_for_uncached = (b_i.id == UncachedId);
  assign b_entry = EntryIndexWidth'(b_i.id - WritebackIdBase);

  logic wb_accept;
  assign wb_accept = wb_valid_i && entry_free;

  // Order queue: pop when a write-back starts, push on accept
  logic [NumWriteback-1:0][EntryIndexWidth-1:0] order_next;
  logic [EntryIndexWidth:0] count_next;

  always_comb begin
    order_next = order_q;
    count_next = order_count_q;
    if (start_writeback) begin
      for (int i = 0; i < NumWriteback - 1; i++) begin
        order_next[i] = order_q[i+1];
      end
      count_next = count_next - 1'b1;
    end
    if (wb_accept) begin
      order_next[count_next[EntryIndexWidth-1:0]] = entry_free_index;
      count_next = count_next + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_sent_q <= '0;
      entry_line_q <= '0;
      order_q <= '0;
      order_count_q <= '0;
      uc_valid_q <= 1'b0;
      uc_sent_q <= 1'b0;
      uc_addr_q <= '0;
      uc_size_q <= Size1;
      uc_wdata_q <= '0;
      send_state_q <= SendIdle;
      send_entry_q <= '0;
      send_beat_q <= '0;
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      w_valid_q <= 1'b0;
      w_q <= '0;
    end else begin
      // Fill a free entry
      if (wb_accept) begin
        entry_valid_q[entry_free_index] <= 1'b1;
        entry_sent_q[entry_free_index]  <= 1'b0;
        entry_line_q[entry_free_index]  <= wb_i.line;
      end

      order_q <= order_next;
      order_count_q <= count_next;

      // Uncached store
      if (uc_req_valid_i && uc_req_ready_o) begin
        uc_valid_q <= 1'b1;
        uc_sent_q  <= 1'b0;
        uc_addr_q  <= uc_req_addr_i;
        uc_size_q  <= uc_req_size_i;
        uc_wdata_q <= uc_req_wdata_i;
      end

      // Start a write
      if (start_uncached) begin
        send_state_q <= SendUncached;
        uc_sent_q <= 1'b1;
        aw_valid_q <= 1'b1;
        aw_q <= '0;
        aw_q.id <= UncachedId;
        aw_q.addr <= uc_addr_q;
        aw_q.size <= {1'b0, uc_size_q};
        aw_q.burst <= AxiBurstIncr;
        w_valid_q <= 1'b1;
        w_q.data <= uc_lanes;
        w_q.strb <= uc_strb;
        w_q.last <= 1'b1;
      end else if (start_writeback) begin
        send_state_q <= SendWriteback;
        send_entry_q <= next_entry;
        send_beat_q <= 2'd0;
        aw_valid_q <= 1'b1;
        aw_q <= '0;
        aw_q.id <= WritebackIdBase + AxiIdWidth'(next_entry);
        aw_q.addr <= {entry_line_q[next_entry], LineOffsetWidth'(0)};
        aw_q.len <= 8'(BeatsPerLine - 1);
        aw_q.size <= 3'd4;
        aw_q.burst <= AxiBurstIncr;
        aw_q.cache <= 4'b0011;
        w_valid_q <= 1'b1;
        w_q.data <= entry_data_q[next_entry][AxiDataWidth-1:0];
        w_q.strb <= '1;
        w_q.last <= 1'b0;
      end else begin
        if (aw_fire) begin
          aw_valid_q <= 1'b0;
        end
        if (w_fire) begin
          if (w_q.last) begin
            w_valid_q <= 1'b0;
          end else begin
            w_q.data <= entry_data_q[send_entry_q][AxiDataWidth*(32'(send_beat_q)+1)+:AxiDataWidth];
            w_q.last <= (send_beat_q == 2'(BeatsPerLine - 2));
            send_beat_q <= send_beat_q + 2'd1;
          end
        end
        // The engine is free once AW and the last W beat are out
        if ((send_state_q != SendIdle) && (!aw_valid_q || aw_fire)
            && (!w_valid_q || (w_fire && w_q.last))) begin
          send_state_q <= SendIdle;
          if (send_state_q == SendWriteback) begin
            entry_sent_q[send_entry_q] <= 1'b1;
          end
        end
      end

      // B responses
      if (b_fire) begin
        if (b_for_uncached) begin
          uc_valid_q <= 1'b0;
        end else begin
          entry_valid_q[b_entry] <= 1'b0;
        end
      end
    end
  end

  // Line data, no reset
  always_ff @(posedge clk_i) begin
    if (wb_accept) begin
      entry_data_q[entry_free_index] <= wb_i.data;
    end
  end

  logic b_ready_q;
  logic uc_rsp_valid_q;
  logic uc_rsp_error_q;
  logic write_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      uc_rsp_valid_q <= 1'b0;
      uc_rsp_error_q <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
      uc_rsp_valid_q <= b_fire && b_for_uncached;
      uc_rsp_error_q <= b_i.resp[1];
      write_error_q <= b_fire && !b_for_uncached && b_i.resp[1];
    end
  end

  assign b_ready_o = b_ready_q;
  assign uc_rsp_valid_o = uc_rsp_valid_q;
  assign uc_rsp_error_o = uc_rsp_error_q;
  assign write_error_o = write_error_q;
  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;
  assign w_valid_o = w_valid_q;
  assign w_o = w_q;

  // Protocol checks
  `MLN_ASSERT_HANDSHAKE(aw_stable, aw_valid_o, aw_ready_i, aw_o, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(w_stable, w_valid_o, w_ready_i, w_o, clk_i, rst_ni)
  `MLN_ASSERT(
      b_for_sent_write,
      b_fire |-> (b_for_uncached ? (uc_valid_q && uc_sent_q) : (entry_valid_q[b_entry] && entry_sent_q[b_entry])),
      clk_i, rst_ni)
  `MLN_ASSERT(b_id_in_range, b_valid_i |-> (b_i.id >= WritebackIdBase) && (b_i.id <= UncachedId),
              clk_i, rst_ni)
  `MLN_ASSERT(order_count_bound, order_count_q <= (EntryIndexWidth + 1)'(NumWriteback), clk_i,
              rst_ni)

endmodule
