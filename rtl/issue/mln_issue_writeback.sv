// Register-state writes of W and the divide completion

`include "mln_assert.svh"

// Drives the register-state ports from the W decisions: ahead-thread results
// into the WRF and replayed ones as merges. The one divide in flight is
// tracked from issue to its late write, which borrows a write port that W
// leaves free, and is dropped when it dies before it retires.
module mln_issue_writeback (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline
    input logic                      advance_i,
    input logic                      flush_i,
    input logic                      shadow_i,
    input logic          [mln_pipe_pkg::NumSlots-1:0] take_i,
    input mln_pkg::uop_t                              uop_i[mln_pipe_pkg::NumSlots],
    input logic                      behind_i,
    input mln_pkg::na_tag_t          tag_i,
    input mln_pipe_pkg::pipe_entry_t e1_i      [mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t e2_i      [mln_pipe_pkg::NumSlots],
    input mln_pipe_pkg::pipe_entry_t w_i       [mln_pipe_pkg::NumSlots],
    input logic                      e1_na_i   [mln_pipe_pkg::NumSlots],
    input logic                      w_na_i    [mln_pipe_pkg::NumSlots],
    input logic                      e1_killed_i[mln_pipe_pkg::NumSlots],
    input logic                      e2_killed_i[mln_pipe_pkg::NumSlots],
    input mln_pkg::spec_ctl_t        spec_ctl_i,

    // W decisions
    input logic             [mln_pipe_pkg::NumSlots-1:0] w_keep_i,
    input logic             [mln_pipe_pkg::NumSlots-1:0] retire_i,
    input logic             [mln_pipe_pkg::NumSlots-1:0] rd_write_i,
    input mln_pkg::xlen_t   [mln_pipe_pkg::NumSlots-1:0] rd_value_i,
    input logic             [mln_pipe_pkg::NumSlots-1:0] rd_na_i,
    input mln_pkg::na_tag_t [mln_pipe_pkg::NumSlots-1:0] rd_tag_i,
    input logic             [mln_pipe_pkg::NumSlots-1:0] merge_i,
    input logic             [mln_pipe_pkg::NumSlots-1:0] take_include_i,
    input logic             [mln_pipe_pkg::NumSlots-1:0] record_i,
    input logic             [mln_pipe_pkg::NumSlots-1:0] record_speculative_i,
    input mln_pkg::epoch_t  [mln_pipe_pkg::NumSlots-1:0] record_epoch_i,
    input logic             [mln_pipe_pkg::NumSlots-1:0] fp_w_fpu_i,
    input mln_pkg::xlen_t   [mln_pipe_pkg::NumSlots-1:0] fp_w_value_i,

    // FP divide
    input  logic             fp_divide_older_pending_i,
    input  logic             fp_divide_behind_pending_i,
    input  mln_pkg::na_tag_t fp_divide_tag_i,
    output logic             div_older_pending_o,
    output logic             behind_div_pending_o,
    output mln_pkg::na_tag_t behind_div_tag_o,

    // Divider
    output logic           exu_div_send_o,
    output logic           exu_div_flush_o,
    input  logic           exu_div_rsp_valid_i,
    output logic           exu_div_rsp_ready_o,
    input  mln_pkg::xlen_t exu_div_result_i,

    // Divide in flight
    output logic                div_write_valid_o,
    output logic                div_outstanding_o,
    output mln_pkg::reg_index_t div_rd_o,
    output logic                div_rd_write_o,
    output logic                div_behind_o,
    output mln_pkg::seq_t       div_seq_o,
    output logic                div_completing_o,
    output logic                div_recorded_o,

    // Register state
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_write_valid_o,
    output mln_pkg::reg_index_t [mln_pipe_pkg::NumWritePorts-1:0] rf_write_addr_o,
    output mln_pkg::xlen_t      [mln_pipe_pkg::NumWritePorts-1:0] rf_write_data_o,
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_write_na_o,
    output mln_pkg::na_tag_t    [mln_pipe_pkg::NumWritePorts-1:0] rf_write_tag_o,
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_valid_o,
    output mln_pkg::reg_index_t [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_addr_o,
    output mln_pkg::xlen_t      [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_data_o,
    output mln_pkg::na_tag_t    [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_tag_o,
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_take_include_o
);

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  logic div_write_valid;
  logic div_outstanding;
  logic div_retired;
  mln_pkg::reg_index_t div_rd;
  logic div_rd_write;
  logic div_behind;
  mln_pkg::na_tag_t div_tag;
  logic div_discarded;
  logic [NumSlots-1:0] w_div;

  // A checkpoint waits for an older divide still to write its result
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_w_div
    assign w_div[slot] = w_i[slot].valid && !w_i[slot].behind &&
        w_i[slot].uop.unit == mln_pkg::UnitDiv && !w_i[slot].uop.exception.valid;
  end

  // The flag leaves out a divide completing now, which would close a loop
  // through the write-port choice; the take then waits one cycle longer.
  assign div_older_pending_o = (div_outstanding && !div_behind && (div_retired || w_div[0])) ||
      fp_divide_older_pending_i;

  // ---------------------------------------------------------------------------
  // Divide tracking and completion
  // ---------------------------------------------------------------------------

  logic [NumSlots-1:0] div_issue;
  logic [NumSlots-1:0] div_retire;
  logic [NumSlots-1:0] div_drop;
  logic div_write_port;
  logic [NumSlots-1:0] e1_div;
  logic div_retire_slot;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_div
    assign div_issue[slot] = take_i[slot] && uop_i[slot].unit == mln_pkg::UnitDiv &&
        !uop_i[slot].exception.valid;
    assign div_retire[slot] = retire_i[slot] && w_i[slot].uop.unit == mln_pkg::UnitDiv;
    assign div_drop[slot] = w_div[slot] && w_na_i[slot] && !retire_i[slot] && !w_keep_i[slot] && !flush_i;
    assign e1_div[slot] = e1_i[slot].valid && e1_i[slot].uop.unit == mln_pkg::UnitDiv &&
        !e1_i[slot].uop.exception.valid && !e1_na_i[slot];
  end

  assign div_retire_slot = !div_retire[0];

  // A divide behind a mispredicted branch dies in E1 or in E2
  logic div_killed;

  always_comb begin
    div_killed = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      div_killed = div_killed ||
          (e1_killed_i[slot] && e1_i[slot].uop.unit == mln_pkg::UnitDiv) ||
          (e2_killed_i[slot] && e2_i[slot].uop.unit == mln_pkg::UnitDiv);
    end
  end
  assign exu_div_send_o = advance_i && (e1_div[0] || e1_div[1]);

  logic unused_div_speculative;
  mln_pkg::epoch_t unused_div_epoch;

  mln_issue_scoreboard u_scoreboard (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .div_issue_i         (|div_issue),
      .issue_rd_i          (uop_i[div_issue[1]].rd),
      .issue_rd_write_i    (uop_i[div_issue[1]].rd_write),
      .issue_behind_i    (behind_i),
      .issue_tag_i         (tag_i),
      .kill_e1_i           (div_killed),
      .flush_i             (shadow_i),
      .drop_i              (|div_drop),
      .div_retire_i        (|div_retire),
      .retire_speculative_i(record_speculative_i[div_retire_slot]),
      .retire_epoch_i      (record_epoch_i[div_retire_slot]),
      .retire_seq_i        (w_i[div_retire_slot].seq),
      .retire_recorded_i   (record_i[div_retire_slot]),
      .spec_ctl_i          (spec_ctl_i),
      .rsp_valid_i         (exu_div_rsp_valid_i),
      .rsp_ready_o         (exu_div_rsp_ready_o),
      .port_busy_i         (rd_write_i | merge_i),
      .write_valid_o       (div_write_valid),
      .write_port_o        (div_write_port),
      .outstanding_o       (div_outstanding),
      .retired_o           (div_retired),
      .rd_o                (div_rd),
      .rd_write_o          (div_rd_write),
      .behind_o            (div_behind),
      .speculative_o       (unused_div_speculative),
      .epoch_o             (unused_div_epoch),
      .tag_o               (div_tag),
      .seq_o               (div_seq_o),
      .completing_o        (div_completing_o),
      .discarded_o         (div_discarded),
      .recorded_o          (div_recorded_o),
      .divider_flush_o     (exu_div_flush_o)
  );

  // Register state writes: the ahead thread into the WRF, replays as merges
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      rf_write_valid_o[slot]  = rd_write_i[slot] && !w_i[slot].uop.rd_fp;
      rf_write_addr_o[slot]   = w_i[slot].uop.rd;
      rf_write_data_o[slot]   = fp_w_fpu_i[slot] ? fp_w_value_i[slot] : rd_value_i[slot];
      rf_write_na_o[slot]     = rd_na_i[slot];
      rf_write_tag_o[slot]    = rd_tag_i[slot];
      rf_merge_valid_o[slot]  = merge_i[slot] && !w_i[slot].uop.rd_fp;
      rf_merge_addr_o[slot]   = w_i[slot].uop.rd;
      rf_merge_data_o[slot]   = fp_w_fpu_i[slot] ? fp_w_value_i[slot] : rd_value_i[slot];
      rf_merge_tag_o[slot]    = w_i[slot].tag;
      rf_take_include_o[slot] = take_include_i[slot];
    end
    if (div_write_valid && !div_behind) begin
      rf_write_valid_o[div_write_port]  = 1'b1;
      rf_write_addr_o[div_write_port]   = div_rd;
      rf_write_data_o[div_write_port]   = exu_div_result_i;
      rf_write_na_o[div_write_port]     = 1'b0;
      rf_take_include_o[div_write_port] = 1'b1;
    end
    if (div_write_valid && div_behind) begin
      rf_merge_valid_o[div_write_port] = 1'b1;
      rf_merge_addr_o[div_write_port]  = div_rd;
      rf_merge_data_o[div_write_port]  = exu_div_result_i;
      rf_merge_tag_o[div_write_port]   = div_tag;
    end
  end

  // A replayed divide that has left its DQ still owes its result, which
  // holds the commit of its epoch
  logic int_behind_div_pending;

  assign int_behind_div_pending = div_outstanding && div_behind && div_retired && !div_discarded;
  assign behind_div_pending_o = int_behind_div_pending || fp_divide_behind_pending_i;
  assign behind_div_tag_o = int_behind_div_pending ? div_tag : fp_divide_tag_i;


  assign div_write_valid_o = div_write_valid;
  assign div_outstanding_o = div_outstanding;
  assign div_rd_o = div_rd;
  assign div_rd_write_o = div_rd_write;
  assign div_behind_o = div_behind;

  `MLN_ASSERT(no_send_after_flush, shadow_i |-> !exu_div_send_o, clk_i, rst_ni)
  `MLN_COVER(cover_int_divide_retire_at_commit,
             (|div_retire) && record_speculative_i[div_retire_slot] && spec_ctl_i.commit &&
             spec_ctl_i.commit_epoch == record_epoch_i[div_retire_slot], clk_i, rst_ni)

endmodule
