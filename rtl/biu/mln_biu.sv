// Bus interface unit: AXI4 master and snoop port

`include "mln_assert.svh"

// The read path owns AR and R with the eight read IDs, the write path owns
// AW, W and B with the write-back buffer, and the snoop control sequences
// invalidations through both L1 caches. The write-back buffer's pending lines
// hold back reads and snoop acknowledges of the same line.
module mln_biu (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 master
    output mln_pkg::axi_req_t axi_req_o,
    input  mln_pkg::axi_rsp_t axi_rsp_i,

    // Snoop port from the L2
    input  logic                snoop_valid_i,
    output logic                snoop_ready_o,
    input  mln_pkg::line_addr_t snoop_line_i,
    output logic                snoop_ack_o,

    // I-cache
    input  logic                ic_fill_req_valid_i,
    output logic                ic_fill_req_ready_o,
    input  mln_pkg::fill_req_t  ic_fill_req_i,
    output logic                ic_fill_beat_valid_o,
    output mln_pkg::fill_beat_t ic_fill_beat_o,
    output logic                ic_snoop_valid_o,
    input  logic                ic_snoop_ready_i,
    output mln_pkg::line_addr_t ic_snoop_line_o,
    input  logic                ic_snoop_done_i,

    // L1D
    input  logic                    dc_fill_req_valid_i,
    output logic                    dc_fill_req_ready_o,
    input  mln_pkg::fill_req_t      dc_fill_req_i,
    output logic                    dc_fill_beat_valid_o,
    output mln_pkg::fill_beat_t     dc_fill_beat_o,
    input  logic                    dc_writeback_valid_i,
    output logic                    dc_writeback_ready_o,
    input  mln_pkg::writeback_req_t dc_writeback_i,
    input  logic                    dc_uncached_req_valid_i,
    output logic                    dc_uncached_req_ready_o,
    input  mln_pkg::uncached_req_t  dc_uncached_req_i,
    output logic                    dc_uncached_rsp_valid_o,
    output mln_pkg::uncached_rsp_t  dc_uncached_rsp_o,
    output logic                    dc_snoop_valid_o,
    input  logic                    dc_snoop_ready_i,
    output mln_pkg::line_addr_t     dc_snoop_line_o,
    input  logic                    dc_snoop_done_i,

    // A write-back got an error response (pulse)
    output logic write_error_o
);

  import mln_pkg::*;

  localparam int unsigned NumWriteback = 4;

  logic [NumWriteback-1:0] wb_pending;
  line_addr_t [NumWriteback-1:0] wb_line;

  // A write-back entering the buffer in this cycle holds back reads of its
  // line too, and a write-back of a line whose read waits on AR is held back
  // until the read is accepted, so AR never carries a line that has a
  // write-back outstanding. A write-back held back behind a buffered fill of
  // its line does not hold back that fill, or each would wait on the other.
  logic [NumWriteback:0] read_block_valid;
  line_addr_t [NumWriteback:0] read_block_line;
  logic writeback_behind_read;
  logic writeback_valid;
  logic writeback_ready;

  // Fill requests of both caches wait in two-entry buffers, so that their
  // ready comes from a flop and not from the line compare behind it
  localparam int unsigned FillBufferDepth = 2;

  logic                            ic_valid;
  logic                            ic_ready;
  fill_req_t                       ic_head;
  logic      [FillBufferDepth-1:0] ic_entry_valid;
  fill_req_t [FillBufferDepth-1:0] ic_entry;
  logic                            dc_valid;
  logic                            dc_ready;
  fill_req_t                       dc_head;
  logic      [FillBufferDepth-1:0] dc_entry_valid;
  fill_req_t [FillBufferDepth-1:0] dc_entry;

  mln_biu_fill_buffer u_ic_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (ic_fill_req_valid_i),
      .req_ready_o   (ic_fill_req_ready_o),
      .req_i         (ic_fill_req_i),
      .buffer_valid_o(ic_valid),
      .buffer_ready_i(ic_ready),
      .buffer_o      (ic_head),
      .entry_valid_o (ic_entry_valid),
      .entry_o       (ic_entry)
  );

  mln_biu_fill_buffer u_dc_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (dc_fill_req_valid_i),
      .req_ready_o   (dc_fill_req_ready_o),
      .req_i         (dc_fill_req_i),
      .buffer_valid_o(dc_valid),
      .buffer_ready_i(dc_ready),
      .buffer_o      (dc_head),
      .entry_valid_o (dc_entry_valid),
      .entry_o       (dc_entry)
  );

  // Lines of buffered fills count as waiting on AR
  logic fill_buffered_line;

  always_comb begin
    fill_buffered_line = 1'b0;
    for (int i = 0; i < FillBufferDepth; i++) begin
      fill_buffered_line |= dc_entry_valid[i] && (dc_entry[i].line == dc_writeback_i.line);
      fill_buffered_line |= ic_entry_valid[i] && (ic_entry[i].line == dc_writeback_i.line);
    end
  end

  assign read_block_valid = {dc_writeback_valid_i && !fill_buffered_line, wb_pending};
  assign read_block_line = {dc_writeback_i.line, wb_line};
  assign writeback_behind_read = fill_buffered_line || (axi_req_o.ar_valid
      && (axi_req_o.ar.addr[PaWidth-1:LineOffsetWidth] == dc_writeback_i.line));
  assign writeback_valid = dc_writeback_valid_i && !writeback_behind_read;
  assign dc_writeback_ready_o = writeback_ready && !writeback_behind_read;

  // Uncached requests split by direction
  logic uc_read_ready;
  logic uc_write_ready;
  logic uc_read_rsp_valid;
  uncached_rsp_t uc_read_rsp;
  logic uc_write_rsp_valid;
  logic uc_write_rsp_error;

  assign dc_uncached_req_ready_o = dc_uncached_req_i.write ? uc_write_ready : uc_read_ready;

  mln_biu_read #(
      .NumWriteback(NumWriteback + 1)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ic_req_valid_i (ic_valid),
      .ic_req_ready_o (ic_ready),
      .ic_req_i       (ic_head),
      .ic_beat_valid_o(ic_fill_beat_valid_o),
      .ic_beat_o      (ic_fill_beat_o),
      .dc_req_valid_i (dc_valid),
      .dc_req_ready_o (dc_ready),
      .dc_req_i       (dc_head),
      .dc_beat_valid_o(dc_fill_beat_valid_o),
      .dc_beat_o      (dc_fill_beat_o),
      .uc_req_valid_i (dc_uncached_req_valid_i && !dc_uncached_req_i.write),
      .uc_req_ready_o (uc_read_ready),
      .uc_req_addr_i  (dc_uncached_req_i.addr),
      .uc_req_size_i  (dc_uncached_req_i.size),
      .uc_rsp_valid_o (uc_read_rsp_valid),
      .uc_rsp_o       (uc_read_rsp),
      .wb_pending_i   (read_block_valid),
      .wb_line_i      (read_block_line),
      .ar_valid_o     (axi_req_o.ar_valid),
      .ar_o           (axi_req_o.ar),
      .ar_ready_i     (axi_rsp_i.ar_ready),
      .r_valid_i      (axi_rsp_i.r_valid),
      .r_i            (axi_rsp_i.r),
      .r_ready_o      (axi_req_o.r_ready)
  );

  mln_biu_write #(
      .NumWriteback(NumWriteback)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wb_valid_i    (writeback_valid),
      .wb_ready_o    (writeback_ready),
      .wb_i          (dc_writeback_i),
      .uc_req_valid_i(dc_uncached_req_valid_i && dc_uncached_req_i.write),
      .uc_req_ready_o(uc_write_ready),
      .uc_req_addr_i (dc_uncached_req_i.addr),
      .uc_req_size_i (dc_uncached_req_i.size),
      .uc_req_wdata_i(dc_uncached_req_i.wdata),
      .uc_rsp_valid_o(uc_write_rsp_valid),
      .uc_rsp_error_o(uc_write_rsp_error),
      .wb_pending_o  (wb_pending),
      .wb_line_o     (wb_line),
      .write_error_o (write_error_o),
      .aw_valid_o    (axi_req_o.aw_valid),
      .aw_o          (axi_req_o.aw),
      .aw_ready_i    (axi_rsp_i.aw_ready),
      .w_valid_o     (axi_req_o.w_valid),
      .w_o           (axi_req_o.w),
      .w_ready_i     (axi_rsp_i.w_ready),
      .b_valid_i     (axi_rsp_i.b_valid),
      .b_i           (axi_rsp_i.b),
      .b_ready_o     (axi_req_o.b_ready)
  );

  // One uncached access is outstanding at a time, so the two responses never meet
  always_comb begin
    dc_uncached_rsp_valid_o = uc_read_rsp_valid || uc_write_rsp_valid;
    dc_uncached_rsp_o = uc_read_rsp;
    if (uc_write_rsp_valid) begin
      dc_uncached_rsp_o.rdata = '0;
      dc_uncached_rsp_o.error = uc_write_rsp_error;
    end
  end

  mln_biu_snoop #(
      .NumWriteback(NumWriteback)
  ) u_snoop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .snoop_valid_i   (snoop_valid_i),
      .snoop_ready_o   (snoop_ready_o),
      .snoop_line_i    (snoop_line_i),
      .snoop_ack_o     (snoop_ack_o),
      .ic_snoop_valid_o(ic_snoop_valid_o),
      .ic_snoop_ready_i(ic_snoop_ready_i),
      .ic_snoop_line_o (ic_snoop_line_o),
      .ic_snoop_done_i (ic_snoop_done_i),
      .dc_snoop_valid_o(dc_snoop_valid_o),
      .dc_snoop_ready_i(dc_snoop_ready_i),
      .dc_snoop_line_o (dc_snoop_line_o),
      .dc_snoop_done_i (dc_snoop_done_i),
      .wb_pending_i    (wb_pending),
      .wb_line_i       (wb_line)
  );

  `MLN_ASSERT(uncached_responses_apart, !(uc_read_rsp_valid && uc_write_rsp_valid), clk_i, rst_ni)
  `MLN_ASSERT(no_valid_in_reset_release,
              $rose(rst_ni) |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid && !axi_req_o.w_valid,
              clk_i, 1'b1)

endmodule
