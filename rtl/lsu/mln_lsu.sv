// Load-store unit and L1 data cache

`include "mln_assert.svh"

// The pipeline, the parked load, the store queue drain and the walker port
// share the L1D arrays through one arbiter, and every line movement (fills,
// synonym probes, snoops) runs in the line sequencer. Misses of any of them go
// to the MSHRs, which fetch the line and hand it to the sequencer for
// allocation. Speculative loads mark the lines they read per epoch; losing a
// marked line, or a deferred store landing on one a younger load has read,
// fails the epoch through spec_fail_o.
module mln_lsu #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline
    input  mln_pkg::lsu_req_t lsu_req_i,
    input  logic              exec_hold_i,
    input  logic              kill_e1_i,
    input  logic              kill_e2_i,
    output logic              lsu_stall_o,
    output mln_pkg::lsu_rsp_t lsu_rsp_o,
    input  logic              lsu_oldest_i,
    input  logic              flush_i,
    output logic              lsu_irrevocable_o,
    input  mln_pkg::csr_ctx_t csr_ctx_i,
    input  mln_pkg::trigger_cfg_t trigger_cfg_i,

    // Speculation
    input  mln_pkg::spec_ctl_t                  spec_ctl_i,
    output mln_pkg::spec_fail_req_t             spec_fail_o,
    input  mln_pkg::sq_retire_t                 sq_retire_i,
    output logic                [mln_pkg::MaxMshrs-1:0] mshr_pending_o,
    output mln_pkg::lsu_park_t                  park_o,
    input  logic                                park_release_i,

    // MMU
    output logic               dtlb_req_valid_o,
    output mln_pkg::xlen_t     dtlb_req_vaddr_o,
    output mln_pkg::access_e   dtlb_req_access_o,
    output logic               dtlb_req_ad_allowed_o,
    input  mln_pkg::dtlb_rsp_t dtlb_rsp_i,
    input  logic               dtlb_retry_i,
    input  logic               ptw_req_valid_i,
    output logic               ptw_req_ready_o,
    input  mln_pkg::ptw_req_t  ptw_req_i,
    output logic               ptw_rsp_valid_o,
    output mln_pkg::ptw_rsp_t  ptw_rsp_o,

    // Bus interface
    output logic                     fill_req_valid_o,
    input  logic                     fill_req_ready_i,
    output mln_pkg::fill_req_t       fill_req_o,
    input  logic                     fill_beat_valid_i,
    input  mln_pkg::fill_beat_t      fill_beat_i,
    output logic                     writeback_valid_o,
    input  logic                     writeback_ready_i,
    output mln_pkg::writeback_req_t  writeback_o,
    output logic                     uncached_req_valid_o,
    input  logic                     uncached_req_ready_i,
    output mln_pkg::uncached_req_t   uncached_req_o,
    input  logic                     uncached_rsp_valid_i,
    input  mln_pkg::uncached_rsp_t   uncached_rsp_i,
    input  logic                     snoop_valid_i,
    output logic                     snoop_ready_o,
    input  mln_pkg::line_addr_t      snoop_line_i,
    output logic                     snoop_done_o,
    output logic                     fill_store_error_o,
    output mln_pkg::trace_drain_t    drain_o,
    output mln_pkg::hpm_increments_t hpm_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned NumGuards = 4;
  localparam int unsigned SqIndexBits = $clog2(Cfg.sq_entries);

  // Array port
  logic                             seq_high_req;
  logic                             seq_low_req;
  logic                             seq_lock;
  array_cmd_t                       seq_cmd;
  state_update_t                    seq_update;
  logic                             seq_grant;
  set_t                             seq_set;
  tag_row_t                         tag_row;
  data_rows_t                       data_rows;
  way_mask_t                        seq_valid;
  way_mask_t                        seq_dirty;
  plru_t                            seq_plru;
  logic                             e2_req;
  word_access_t                     e2_access;
  logic                             e2_grant;
  logic                             park_req;
  word_access_t                     park_access;
  logic                             park_grant;
  logic                             e3_req;
  logic                             e3_lock;
  word_access_t                     e3_access;
  logic                             e3_grant;
  logic                             ptw_req;
  logic                             ptw_lock;
  word_access_t                     ptw_access;
  logic                             ptw_grant;
  logic                             drain_req;
  logic                             drain_lock;
  logic                             drain_urgent;
  word_access_t                     drain_access;
  logic                             drain_grant;
  lookup_t                          lookup;

  // Store queue
  logic                             sq_write;
  sq_entry_t                        sq_write_entry;
  logic                             sq_write_virtual_bit;
  logic                             sq_full;
  logic                             sq_empty;
  logic                             sq_urgent;
  sq_pointer_t                      sq_tail;
  logic                             sq_update;
  sq_index_t                        sq_update_index;
  sq_update_t                       sq_update_data;
  logic                             sq_update_addr_known;
  word_addr_t                       pipe_search_word;
  byte_mask_t                       pipe_search_mask;
  sq_pointer_t                      pipe_search_limit;
  word_addr_t                       park_search_word;
  byte_mask_t                       park_search_mask;
  sq_pointer_t                      park_search_limit;
  word_addr_t                       sq_search_word;
  byte_mask_t                       sq_search_mask;
  sq_pointer_t                      sq_search_limit;
  logic                             sq_bypass_valid;
  sq_forward_t                      sq_search;
  sq_index_t                        pipe_forward_index;
  sq_index_t                        park_forward_index;
  sq_index_t                        sq_forward_index;
  word_t                            sq_forward_data;
  logic          [MaxSqEntries-1:0] sq_entry_valid;
  logic                             sq_head_valid;
  sq_entry_t                        sq_head;
  logic                             sq_head_virtual_bit;
  logic                             sq_pop;
  sq_index_t                        sq_head_index;
  sq_index_t                        sq_ahead_index;
  logic                             sq_ahead_valid;
  sq_entry_t                        sq_ahead;
  logic                             sq_ahead_virtual_bit;
  logic                             sq_data_write;
  logic          [SqIndexBits-1:0]  sq_data_write_index;
  logic          [SqIndexBits-1:0]  sq_data_update_index;
  logic          [SqIndexBits-1:0]  sq_data_head_index;
  word_t                            sq_head_data;
  logic                             pipe_sq_wanted;
  logic                             ptw_sq_wanted;
  logic                             park_sq_wanted;
  logic                             park_search;

  // MSHRs
  mshr_alloc_t                      pipe_alloc;
  mshr_alloc_t                      drain_alloc;
  mshr_alloc_t                      ptw_alloc;
  mshr_alloc_t                      park_alloc;
  mshr_alloc_t                      mshr_alloc;
  mshr_join_t                       pipe_join;
  mshr_join_t                       park_join;
  mshr_join_t                       mshr_join;
  logic                             mshr_free;
  mshr_index_t                      mshr_alloc_index;
  line_addr_t                       pipe_lookup_line;
  line_addr_t                       drain_lookup_line;
  line_addr_t                       ptw_lookup_line;
  line_addr_t                       park_lookup_line;
  line_addr_t                       lookup_line;
  logic                             mshr_match;
  mshr_index_t                      mshr_match_index;
  line_addr_t                       snoop_query_line;
  logic                             snoop_no_data;
  logic                             snoop_busy;
  logic                             probe_valid;
  mshr_index_t                      probe_index;
  line_addr_t                       probe_line;
  set_t                             probe_set;
  logic                             probe_done;
  mshr_index_t                      probe_done_index;
  logic                             full_valid;
  mshr_index_t                      full_index;
  line_addr_t                       full_line;
  set_t                             full_set;
  logic                             full_prefetch;
  logic                             alloc_done;
  mshr_index_t                      alloc_done_index;
  logic                             buffer_read;
  mshr_index_t                      buffer_index;
  logic                             buffer_half;
  half_line_t                       buffer_data;
  mshr_done_t                       mshr_done;
  logic          [MshrIndexWidth:0] mshr_busy_count;
  logic                             mshr_miss;

  // Parked load, marks and fails
  park_entry_t                      park_enter;
  logic                             park_stalled;
  logic                             park_probe_valid;
  line_addr_t                       park_probe_line;
  mark_req_t                        pipe_mark;
  mark_req_t                        park_mark;
  mark_req_t                        pipe_mark_candidate;
  mark_req_t                        park_mark_candidate;
  mark_req_t                        late_mark;
  mark_req_t                        mark;
  logic                             e3_leave;
  set_t                             alias_probe_set;
  epoch_mask_t                      alias_probe_epochs;
  logic                             alias_probe;
  set_marks_t                       seq_marks;
  spec_fail_req_t                   pipe_fail;
  spec_fail_req_t                   park_fail;
  spec_fail_req_t                   seq_fail;

  // Lines that must stay
  line_guard_t   [NumGuards-1:0]    guards;
  logic                             reservation_hold;
  line_addr_t                       reservation_line;
  logic                             line_removed;
  line_addr_t                       line_removed_line;
  logic                             evict_valid;
  line_addr_t                       evict_line;

  // Completion records and events
  logic                             fill_store_error;
  hpm_increments_t                  hpm_d;
  trace_drain_t                     pipe_drain;
  trace_drain_t                     sq_drain;
  trace_drain_t                     ptw_drain;
  logic                             pipe_irrevocable;
  logic                             ptw_irrevocable;

  // PMP check, a layout sub-unit of its own
  paddr_t                           pmp_addr;
  logic                       [4:0] pmp_size_bytes;
  access_e                          pmp_access;
  logic                             pmp_match_allow;
  logic                             pmp_allow;

  mln_pmp u_pmp (
      .pmp_i       (csr_ctx_i.pmp),
      .addr_i      (pmp_addr),
      .size_bytes_i(pmp_size_bytes),
      .access_i    (pmp_access),
      .priv_i      (csr_ctx_i.data_priv),
      .allow_o     (pmp_match_allow)
  );

  // PMP does not apply in debug mode
  assign pmp_allow = pmp_match_allow || csr_ctx_i.debug_mode;

  mln_lsu_pipe #(
      .Cfg(Cfg)
  ) u_pipe (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .lsu_req_i             (lsu_req_i),
      .exec_hold_i           (exec_hold_i),
      .kill_e1_i             (kill_e1_i),
      .kill_e2_i             (kill_e2_i),
      .lsu_stall_o           (lsu_stall_o),
      .lsu_rsp_o             (lsu_rsp_o),
      .lsu_oldest_i          (lsu_oldest_i),
      .flush_i               (flush_i),
      .irrevocable_o         (pipe_irrevocable),
      .spec_ctl_i            (spec_ctl_i),
      .trigger_cfg_i         (trigger_cfg_i),
      .pmp_addr_o            (pmp_addr),
      .pmp_size_bytes_o      (pmp_size_bytes),
      .pmp_access_o          (pmp_access),
      .pmp_allow_i           (pmp_allow),
      .dtlb_req_valid_o      (dtlb_req_valid_o),
      .dtlb_req_vaddr_o      (dtlb_req_vaddr_o),
      .dtlb_req_access_o     (dtlb_req_access_o),
      .dtlb_req_ad_allowed_o (dtlb_req_ad_allowed_o),
      .dtlb_rsp_i            (dtlb_rsp_i),
      .dtlb_retry_i          (dtlb_retry_i),
      .uncached_req_valid_o  (uncached_req_valid_o),
      .uncached_req_ready_i  (uncached_req_ready_i),
      .uncached_req_o        (uncached_req_o),
      .uncached_rsp_valid_i  (uncached_rsp_valid_i),
      .uncached_rsp_i        (uncached_rsp_i),
      .e2_req_o              (e2_req),
      .e2_access_o           (e2_access),
      .e2_grant_i            (e2_grant),
      .e3_req_o              (e3_req),
      .e3_lock_o             (e3_lock),
      .e3_access_o           (e3_access),
      .e3_grant_i            (e3_grant),
      .lookup_i              (lookup),
      .lookup_line_o         (pipe_lookup_line),
      .sq_write_o            (sq_write),
      .sq_write_entry_o      (sq_write_entry),
      .sq_write_virtual_bit_o(sq_write_virtual_bit),
      .sq_full_i             (sq_full),
      .sq_empty_i            (sq_empty),
      .sq_tail_i             (sq_tail),
      .sq_update_o           (sq_update),
      .sq_update_index_o     (sq_update_index),
      .sq_update_data_o      (sq_update_data),
      .sq_update_addr_known_i(sq_update_addr_known),
      .sq_search_word_o      (pipe_search_word),
      .sq_search_mask_o      (pipe_search_mask),
      .sq_search_limit_o     (pipe_search_limit),
      .sq_bypass_valid_o     (sq_bypass_valid),
      .sq_search_i           (sq_search),
      .sq_forward_index_o    (pipe_forward_index),
      .sq_forward_data_i     (sq_forward_data),
      .sq_wanted_o           (pipe_sq_wanted),
      .mshr_alloc_o          (pipe_alloc),
      .mshr_join_o           (pipe_join),
      .mshr_free_i           (mshr_free),
      .mshr_alloc_index_i    (mshr_alloc_index),
      .mshr_match_i          (mshr_match),
      .mshr_match_index_i    (mshr_match_index),
      .mshr_done_i           (mshr_done),
      .park_enter_o          (park_enter),
      .park_stalled_i        (park_stalled),
      .park_probe_valid_i    (park_probe_valid),
      .park_probe_line_i     (park_probe_line),
      .mark_o                (pipe_mark),
      .mark_candidate_o      (pipe_mark_candidate),
      .e3_leave_o            (e3_leave),
      .alias_probe_set_o     (alias_probe_set),
      .alias_probe_epochs_o  (alias_probe_epochs),
      .alias_probe_i         (alias_probe),
      .fail_o                (pipe_fail),
      .guard_o               (guards[0]),
      .reservation_hold_o    (reservation_hold),
      .reservation_line_o    (reservation_line),
      .line_removed_i        (line_removed),
      .line_removed_line_i   (line_removed_line),
      .drain_busy_i          (sq_drain.valid || ptw_drain.valid),
      .drain_o               (pipe_drain)
  );

  mln_lsu_sq #(
      .Cfg(Cfg)
  ) u_sq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (sq_write),
      .write_entry_i      (sq_write_entry),
      .write_virtual_bit_i(sq_write_virtual_bit),
      .full_o             (sq_full),
      .empty_o            (sq_empty),
      .urgent_o           (sq_urgent),
      .tail_o             (sq_tail),
      .update_i           (sq_update),
      .update_index_i     (sq_update_index),
      .update_data_i      (sq_update_data),
      .update_addr_known_o(sq_update_addr_known),
      .retire_i           (sq_retire_i),
      .commit_i           (spec_ctl_i.commit),
      .commit_epoch_i     (spec_ctl_i.commit_epoch),
      .fail_i             (spec_ctl_i.fail),
      .fail_epochs_i      (spec_ctl_i.fail_epochs),
      .flush_i            (flush_i),
      .open_epochs_i      (open_epochs(
          spec_ctl_i.mode, spec_ctl_i.oldest_epoch, spec_ctl_i.current_epoch
      )),
      .search_word_i      (sq_search_word),
      .search_mask_i      (sq_search_mask),
      .search_limit_i     (sq_search_limit),
      .bypass_valid_i     (sq_bypass_valid && !park_search),
      .search_o           (sq_search),
      .entry_valid_o      (sq_entry_valid),
      .data_write_o       (sq_data_write),
      .data_write_index_o (sq_data_write_index),
      .data_update_index_o(sq_data_update_index),
      .data_head_index_o  (sq_data_head_index),
      .head_data_i        (sq_head_data),
      .head_valid_o       (sq_head_valid),
      .head_o             (sq_head),
      .head_virtual_bit_o (sq_head_virtual_bit),
      .pop_i              (sq_pop),
      .head_index_o       (sq_head_index),
      .ahead_index_i      (sq_ahead_index),
      .ahead_valid_o      (sq_ahead_valid),
      .ahead_o            (sq_ahead),
      .ahead_virtual_bit_o(sq_ahead_virtual_bit)
  );

  mln_lsu_sq_data #(
      .Cfg(Cfg)
  ) u_sq_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (sq_data_write),
      .write_index_i  (sq_data_write_index),
      .write_data_i   (sq_write_entry.data),
      .update_i       (sq_update),
      .update_index_i (sq_data_update_index),
      .update_data_i  (sq_update_data.data),
      .forward_index_i(sq_forward_index),
      .forward_data_o (sq_forward_data),
      .head_index_i   (sq_data_head_index),
      .head_data_o    (sq_head_data)
  );

  // The parked load searches in the cycle it is granted the arrays, which no
  // pipeline stage is then. The select is taken from the requests rather than
  // the grant, which waits on the lookups of the drain and the walker: when
  // the parked load asks and E3 does not read, E2 cannot win the arrays
  // either, so nobody else needs the search.
  assign park_search = park_req && !(e3_req && e3_access.read);
  assign sq_search_word = park_search ? park_search_word : pipe_search_word;
  assign sq_search_mask = park_search ? park_search_mask : pipe_search_mask;
  assign sq_search_limit = park_search ? park_search_limit : pipe_search_limit;
  assign sq_forward_index = (lookup.client == ClientPark) ? park_forward_index : pipe_forward_index;

  mln_lsu_park u_park (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enter_i           (park_enter),
      .release_i         (park_release_i),
      .flush_i           (flush_i),
      .spec_ctl_i        (spec_ctl_i),
      .park_o            (park_o),
      .stalled_o         (park_stalled),
      .req_o             (park_req),
      .access_o          (park_access),
      .grant_i           (park_grant),
      .lookup_i          (lookup),
      .lookup_line_o     (park_lookup_line),
      .search_word_o     (park_search_word),
      .search_mask_o     (park_search_mask),
      .search_limit_o    (park_search_limit),
      .search_i          (sq_search),
      .forward_index_o   (park_forward_index),
      .forward_data_i    (sq_forward_data),
      .sq_entry_valid_i  (sq_entry_valid),
      .sq_wanted_o       (park_sq_wanted),
      .mshr_alloc_o      (park_alloc),
      .mshr_join_o       (park_join),
      .mshr_free_i       (mshr_free),
      .mshr_alloc_index_i(mshr_alloc_index),
      .mshr_match_i      (mshr_match),
      .mshr_match_index_i(mshr_match_index),
      .mshr_done_i       (mshr_done),
      .guard_o           (guards[3]),
      .mark_o            (park_mark),
      .mark_candidate_o  (park_mark_candidate),
      .fail_o            (park_fail),
      .probe_valid_o     (park_probe_valid),
      .probe_line_o      (park_probe_line)
  );

  // Late read marks of loads caught in flight by a take
  spec_fail_req_t late_fail;

  mln_lsu_late u_late (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .spec_ctl_i         (spec_ctl_i),
      .flush_i            (flush_i),
      .pipe_marked_i      (pipe_mark.valid),
      .pipe_candidate_i   (pipe_mark_candidate),
      .park_marked_i      (park_mark.valid),
      .park_candidate_i   (park_mark_candidate),
      .park_release_i     (park_release_i),
      .e3_leave_i         (e3_leave),
      .lookup_line_i      (lookup_line),
      .line_removed_i     (line_removed),
      .line_removed_line_i(line_removed_line),
      .removed_cause_i    (seq_fail.cause),
      .late_mark_o        (late_mark),
      .fail_o             (late_fail)
  );

  // The lookup owner and the late mark each have a port
  assign mark = park_mark.valid ? park_mark : pipe_mark;

  mln_lsu_marks #(
      .Cfg(Cfg)
  ) u_marks (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_mark_i (mark),
      .late_mark_i   (late_mark),
      .clear_line_i  (seq_update.set_valid || seq_update.clear_valid),
      .clear_set_i   (seq_update.set),
      .clear_way_i   (seq_update.way),
      .commit_i      (spec_ctl_i.commit),
      .commit_epoch_i(spec_ctl_i.commit_epoch),
      .fail_i        (spec_ctl_i.fail),
      .fail_epochs_i (spec_ctl_i.fail_epochs),
      .seq_set_i     (seq_set),
      .seq_marks_o   (seq_marks),
      .probe_set_i   (alias_probe_set),
      .probe_epochs_i(alias_probe_epochs),
      .probe_alias_o (alias_probe)
  );

  mln_lsu_drain #(
      .Cfg(Cfg)
  ) u_drain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_valid_i      (sq_head_valid),
      .head_i            (sq_head),
      .head_virtual_bit_i(sq_head_virtual_bit),
      .pop_o             (sq_pop),
      .head_index_i      (sq_head_index),
      .ahead_index_o     (sq_ahead_index),
      .ahead_valid_i     (sq_ahead_valid),
      .ahead_i           (sq_ahead),
      .ahead_virtual_bit_i(sq_ahead_virtual_bit),
      .urgent_i          (sq_urgent || pipe_sq_wanted || ptw_sq_wanted || park_sq_wanted),
      .req_o             (drain_req),
      .lock_o            (drain_lock),
      .urgent_o          (drain_urgent),
      .access_o          (drain_access),
      .grant_i           (drain_grant),
      .lookup_i          (lookup),
      .lookup_line_o     (drain_lookup_line),
      .mshr_alloc_o      (drain_alloc),
      .mshr_free_i       (mshr_free),
      .mshr_alloc_index_i(mshr_alloc_index),
      .mshr_match_i      (mshr_match),
      .mshr_match_index_i(mshr_match_index),
      .mshr_done_i       (mshr_done),
      .guard_o           (guards[1]),
      .fill_store_error_o(fill_store_error),
      .drain_o           (sq_drain)
  );

  mln_lsu_ptw #(
      .Cfg(Cfg)
  ) u_ptw (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ptw_req_valid_i   (ptw_req_valid_i),
      .ptw_req_ready_o   (ptw_req_ready_o),
      .ptw_req_i         (ptw_req_i),
      .ptw_rsp_valid_o   (ptw_rsp_valid_o),
      .ptw_rsp_o         (ptw_rsp_o),
      .sq_empty_i        (sq_empty),
      .sq_wanted_o       (ptw_sq_wanted),
      .req_o             (ptw_req),
      .lock_o            (ptw_lock),
      .access_o          (ptw_access),
      .grant_i           (ptw_grant),
      .lookup_i          (lookup),
      .lookup_line_o     (ptw_lookup_line),
      .mshr_alloc_o      (ptw_alloc),
      .mshr_free_i       (mshr_free),
      .mshr_alloc_index_i(mshr_alloc_index),
      .mshr_match_i      (mshr_match),
      .mshr_match_index_i(mshr_match_index),
      .mshr_done_i       (mshr_done),
      .guard_o           (guards[2]),
      .irrevocable_o     (ptw_irrevocable),
      .drain_o           (ptw_drain)
  );

  // Only the owner of this cycle's lookup can miss
  always_comb begin
    unique case (lookup.client)
      ClientDrain: lookup_line = drain_lookup_line;
      ClientPtw: lookup_line = ptw_lookup_line;
      ClientPark: lookup_line = park_lookup_line;
      default: lookup_line = pipe_lookup_line;
    endcase
  end

  always_comb begin
    mshr_alloc = '0;
    if (pipe_alloc.valid) begin
      mshr_alloc = pipe_alloc;
    end else if (drain_alloc.valid) begin
      mshr_alloc = drain_alloc;
    end else if (ptw_alloc.valid) begin
      mshr_alloc = ptw_alloc;
    end else if (park_alloc.valid) begin
      mshr_alloc = park_alloc;
    end
  end

  assign mshr_join = park_join.valid ? park_join : pipe_join;

  mln_lsu_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_i             (mshr_alloc),
      .free_available_o    (mshr_free),
      .alloc_index_o       (mshr_alloc_index),
      .lookup_line_i       (lookup_line),
      .lookup_match_o      (mshr_match),
      .lookup_match_index_o(mshr_match_index),
      .join_i              (mshr_join.valid),
      .join_index_i        (mshr_join.index),
      .join_speculative_i  (mshr_join.speculative),
      .spec_ctl_i          (spec_ctl_i),
      .pending_o           (mshr_pending_o),
      .snoop_line_i        (snoop_query_line),
      .snoop_no_data_o     (snoop_no_data),
      .snoop_busy_o        (snoop_busy),
      .fill_req_valid_o    (fill_req_valid_o),
      .fill_req_ready_i    (fill_req_ready_i),
      .fill_req_o          (fill_req_o),
      .fill_beat_valid_i   (fill_beat_valid_i),
      .fill_beat_i         (fill_beat_i),
      .evict_valid_i       (evict_valid),
      .evict_line_i        (evict_line),
      .probe_valid_o       (probe_valid),
      .probe_index_o       (probe_index),
      .probe_line_o        (probe_line),
      .probe_set_o         (probe_set),
      .probe_done_i        (probe_done),
      .probe_done_index_i  (probe_done_index),
      .full_valid_o        (full_valid),
      .full_index_o        (full_index),
      .full_line_o         (full_line),
      .full_set_o          (full_set),
      .full_prefetch_o     (full_prefetch),
      .alloc_done_i        (alloc_done),
      .alloc_done_index_i  (alloc_done_index),
      .buffer_read_i       (buffer_read),
      .buffer_index_i      (buffer_index),
      .buffer_half_i       (buffer_half),
      .buffer_data_o       (buffer_data),
      .done_o              (mshr_done),
      .busy_count_o        (mshr_busy_count),
      .miss_o              (mshr_miss)
  );

  mln_lsu_seq #(
      .Cfg      (Cfg),
      .NumGuards(NumGuards)
  ) u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .high_req_o         (seq_high_req),
      .low_req_o          (seq_low_req),
      .lock_o             (seq_lock),
      .cmd_o              (seq_cmd),
      .update_o           (seq_update),
      .grant_i            (seq_grant),
      .set_o              (seq_set),
      .tag_row_i          (tag_row),
      .data_rows_i        (data_rows),
      .valid_i            (seq_valid),
      .dirty_i            (seq_dirty),
      .plru_i             (seq_plru),
      .probe_valid_i      (probe_valid),
      .probe_index_i      (probe_index),
      .probe_line_i       (probe_line),
      .probe_set_i        (probe_set),
      .probe_done_o       (probe_done),
      .probe_done_index_o (probe_done_index),
      .full_valid_i       (full_valid),
      .full_index_i       (full_index),
      .full_line_i        (full_line),
      .full_set_i         (full_set),
      .full_prefetch_i    (full_prefetch),
      .alloc_done_o       (alloc_done),
      .alloc_done_index_o (alloc_done_index),
      .buffer_read_o      (buffer_read),
      .buffer_index_o     (buffer_index),
      .buffer_half_o      (buffer_half),
      .buffer_data_i      (buffer_data),
      .snoop_query_line_o (snoop_query_line),
      .snoop_no_data_i    (snoop_no_data),
      .snoop_busy_i       (snoop_busy),
      .marks_i            (seq_marks),
      .oldest_epoch_i     (spec_ctl_i.oldest_epoch),
      .fail_o             (seq_fail),
      .guards_i           (guards),
      .reservation_hold_i (reservation_hold),
      .reservation_line_i (reservation_line),
      .line_removed_o     (line_removed),
      .line_removed_line_o(line_removed_line),
      .writeback_valid_o  (writeback_valid_o),
      .writeback_ready_i  (writeback_ready_i),
      .writeback_o        (writeback_o),
      .evict_valid_o      (evict_valid),
      .evict_line_o       (evict_line),
      .snoop_valid_i      (snoop_valid_i),
      .snoop_ready_o      (snoop_ready_o),
      .snoop_line_i       (snoop_line_i),
      .snoop_done_o       (snoop_done_o)
  );

  mln_lsu_dcache #(
      .Cfg(Cfg)
  ) u_dcache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .seq_high_req_i(seq_high_req),
      .seq_low_req_i (seq_low_req),
      .seq_lock_i    (seq_lock),
      .seq_cmd_i     (seq_cmd),
      .seq_update_i  (seq_update),
      .seq_grant_o   (seq_grant),
      .e3_req_i      (e3_req),
      .e3_lock_i     (e3_lock),
      .e3_access_i   (e3_access),
      .e3_grant_o    (e3_grant),
      .ptw_req_i     (ptw_req),
      .ptw_lock_i    (ptw_lock),
      .ptw_access_i  (ptw_access),
      .ptw_grant_o   (ptw_grant),
      .drain_req_i   (drain_req),
      .drain_urgent_i(drain_urgent),
      .drain_lock_i  (drain_lock),
      .drain_access_i(drain_access),
      .drain_grant_o (drain_grant),
      .park_req_i    (park_req),
      .park_access_i (park_access),
      .park_grant_o  (park_grant),
      .e2_req_i      (e2_req),
      .e2_access_i   (e2_access),
      .e2_grant_o    (e2_grant),
      .drop_i        (flush_i),
      .drop_e2_i     (flush_i || kill_e2_i),
      .lookup_o      (lookup),
      .seq_set_i     (seq_set),
      .tag_row_o     (tag_row),
      .data_rows_o   (data_rows),
      .seq_valid_o   (seq_valid),
      .seq_dirty_o   (seq_dirty),
      .seq_plru_o    (seq_plru)
  );

  // Translation state is the MMU's own business
  logic unused_context;

  assign unused_context = ^{csr_ctx_i.priv, csr_ctx_i.satp, csr_ctx_i.sum, csr_ctx_i.mxr,
                            csr_ctx_i.tvm, csr_ctx_i.tw, csr_ctx_i.tsr, csr_ctx_i.fs,
                            csr_ctx_i.policy, csr_ctx_i.single_issue};

  mln_lsu_fail_merge u_fail_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .seq_fail_i (seq_fail),
      .pipe_fail_i(pipe_fail),
      .park_fail_i(park_fail),
      .late_fail_i(late_fail),
      .spec_ctl_i (spec_ctl_i),
      .spec_fail_o(spec_fail_o)
  );

  // Outputs
  assign lsu_irrevocable_o = pipe_irrevocable || ptw_irrevocable;

  always_comb begin
    drain_o = '0;
    if (sq_drain.valid) begin
      drain_o = sq_drain;
    end else if (pipe_drain.valid) begin
      drain_o = pipe_drain;
    end else if (ptw_drain.valid) begin
      drain_o = ptw_drain;
    end
  end

  always_comb begin
    hpm_d = '0;
    hpm_d[HpmL1dMiss] = HpmIncrementWidth'(mshr_miss);
    hpm_d[HpmMshrOccupancy] = HpmIncrementWidth'(mshr_busy_count);
    hpm_d[HpmMissOutstanding] = HpmIncrementWidth'(mshr_busy_count != '0);
    hpm_d[HpmStoreDrain] = HpmIncrementWidth'(sq_drain.valid);
  end

  // The events and the bus error of a dropped store leave from flops, so
  // they reach the counters and the bus-error interrupt one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hpm_o <= '0;
      fill_store_error_o <= 1'b0;
    end else begin
      hpm_o <= hpm_d;
      fill_store_error_o <= fill_store_error;
    end
  end

  // Assertions
  `MLN_ASSERT_ONEHOT0(single_miss, {pipe_alloc.valid, drain_alloc.valid, ptw_alloc.valid,
                                    park_alloc.valid}, clk_i, rst_ni)
  `MLN_ASSERT_ONEHOT0(single_join, {pipe_join.valid, park_join.valid}, clk_i, rst_ni)
  `MLN_ASSERT_ONEHOT0(single_mark, {pipe_mark.valid, park_mark.valid}, clk_i, rst_ni)
  `MLN_ASSERT(park_searches_when_granted, park_grant |-> park_search, clk_i, rst_ni)
  `MLN_ASSERT(pipe_searches_when_granted, (e2_grant || (e3_grant && e3_access.read)) |-> !park_search,
              clk_i, rst_ni)
  `MLN_ASSERT_ONEHOT0(single_drain_record, {sq_drain.valid, pipe_drain.valid, ptw_drain.valid},
                      clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(walker_request, ptw_req_valid_i, ptw_req_ready_o, ptw_req_i, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(snoop_request, snoop_valid_i, snoop_ready_o, snoop_line_i, clk_i, rst_ni)
  // Shadow cycle of a flush: no slot changes anything
  `MLN_ASSERT(fail_comes_with_flush, spec_ctl_i.fail |-> flush_i, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_queue_change, flush_i |-> !(sq_write || sq_update || sq_retire_i.valid),
              clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_mark, flush_i |-> !(mark.valid || pipe_mark_candidate.valid ||
              park_mark_candidate.valid), clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_miss_request, flush_i |-> !(pipe_alloc.valid || park_alloc.valid ||
              pipe_join.valid || park_join.valid), clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_translation, flush_i |-> !dtlb_req_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_uncached_request, flush_i |-> !uncached_req_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_slot_result, flush_i |-> !(lsu_rsp_o.valid || park_enter.valid ||
              pipe_drain.valid || pipe_fail.valid || park_fail.valid), clk_i, rst_ni)

  `MLN_COVER(cover_shadow_snoop, flush_i && snoop_valid_i && snoop_ready_o, clk_i, rst_ni)
  `MLN_COVER(cover_shadow_fill, flush_i && seq_update.set_valid, clk_i, rst_ni)

  `MLN_ASSERT_KNOWN(outputs_known, {lsu_stall_o, fill_req_valid_o, writeback_valid_o,
                                    uncached_req_valid_o, snoop_ready_o, snoop_done_o,
                                    ptw_rsp_valid_o, spec_fail_o.valid, mshr_pending_o}, clk_i,
                    rst_ni)

endmodule
