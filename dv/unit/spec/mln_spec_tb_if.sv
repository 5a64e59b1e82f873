// Ports of speculation control, seen by the testbench classes

interface mln_spec_tb_if (
    input logic clk_i
);

  import mln_pkg::*;

  logic rst_ni;

  spec_policy_e policy;

  // Outputs
  spec_ctl_t       spec_ctl;
  logic            spec_allowed;
  logic            ahead_stop;
  logic            cpf_free;
  logic      [1:0] dq_room;
  logic            dq_half;
  logic            dq_three_quarter;
  na_tag_t   [1:0] append_tag;
  logic            replay_valid;
  dq_entry_t       replay_entry;
  na_tag_t         replay_tag;
  logic            restore_arf;
  logic            restore_cpf;
  logic            commit_copy;
  logic            fail_external;
  logic            fail;
  epoch_t          new_epoch;
  redirect_t       fail_redirect;
  seq_t            restart_seq;
  mln_priv_pkg::instret_t commit_instret;
  trace_event_t    trace_event;
  hpm_increments_t hpm;

  // Inputs from W and the rest of the core
  logic                         take_arf;
  logic                         take_cpf;
  mln_spec_pkg::epoch_start_t   start;
  logic            [1:0]        append_valid;
  logic            [1:0]        append_new;
  dq_entry_t       [1:0]        append_entry;
  logic                         scout;
  logic            [1:0]        ahead_retire;
  logic            [1:0]        behind_retire;
  logic            [1:0]        record_valid;
  seq_t            [1:0]        record_seq;
  logic                         inflight_na;
  logic                         replay_take;
  logic            [MaxMshrs-1:0] mshr_pending;
  mln_spec_pkg::branch_fail_t    branch_fail;
  mln_spec_pkg::branch_resolve_t branch_resolve;
  logic                         replay_fault;
  seq_t                         replay_fault_seq;
  logic                         squash;
  logic                         flush;
  spec_fail_req_t               lsu_fail;
  logic                         irq_pending;

endinterface
