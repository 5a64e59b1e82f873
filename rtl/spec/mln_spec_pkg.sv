// Speculation control types shared with issue

package mln_spec_pkg;

  // Where an epoch starts, saved when its checkpoint is taken. A checkpoint
  // taken just after a deferred branch remembers the branch, so that the
  // branch's mispredict can fail the younger epoch alone.
  typedef struct packed {
    mln_pkg::pc_t                                pc;
    mln_pkg::seq_t                               seq;
    mln_pkg::ghist_t                             history;
    logic [mln_pkg::RasPointerWidth-1:0]         ras_pointer;
    logic                                        after_branch;
    mln_pkg::seq_t                               branch_seq;
  } epoch_start_t;

  // A replayed branch or indirect jump that resolved mispredicted, seen at W
  typedef struct packed {
    logic                                valid;
    mln_pkg::seq_t                       seq;
    mln_pkg::pc_t                        target;
    mln_pkg::ghist_t                     history;
    logic [mln_pkg::RasPointerWidth-1:0] ras_pointer;
  } branch_fail_t;

  // A replayed branch that resolved mispredicted in E1
  typedef struct packed {
    logic          valid;
    mln_pkg::seq_t seq;
  } branch_resolve_t;


endpackage
