rtl/issue/mln_pipe_pkg.sv
rtl/spec/mln_spec_pkg.sv
rtl/regstate/mln_regstate_control.sv
rtl/regstate/mln_regstate_slice.sv
rtl/regstate/mln_regstate.sv
rtl/regstate/mln_regstate_int.sv
rtl/exu/mln_exu.sv
rtl/issue/mln_issue_bypass.sv
rtl/issue/mln_issue_operands.sv
rtl/issue/mln_issue_pairing.sv
rtl/issue/mln_issue_scoreboard.sv
rtl/issue/mln_issue_retire.sv
rtl/issue/mln_issue_restart.sv
rtl/issue/mln_issue_stages.sv
rtl/issue/mln_issue_flush.sv
rtl/issue/mln_issue_entry.sv
rtl/issue/mln_issue_writeback.sv
rtl/issue/mln_issue_select.sv
rtl/issue/mln_issue_trace.sv
rtl/issue/mln_issue_fp.sv
rtl/issue/mln_issue.sv
